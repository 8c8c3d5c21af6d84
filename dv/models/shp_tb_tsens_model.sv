// Behavioural temperature sensor sampled on sys_clk.
`timescale 1ns / 1ps

module shp_tb_tsens_model #(
    parameter int Index = 0
) (
  input  logic        clk_i,
  output logic [11:0] code_o,
  output logic        valid_o
);

  // STATE
  int      code = 'h200;
  int      period_cycles = 64;
  bit      stale = 1'b0;
  int      count = 0;
  int      samples = 0;
  realtime last_valid_time = 0;  // rising sys_clk edge that samples the last valid
  int      last_valid_code = 0;

  // Settings land after the sampling processes of the current time step have run
  task automatic set_code(int value);
    code <= value;
  endtask

  task automatic set_period_cycles(int value);
    period_cycles = value;
    if (count >= value) count = 0;
  endtask

  task automatic set_stale(bit value);
    stale <= value;
  endtask

  initial begin
    code_o  = 12'h200;
    valid_o = 1'b0;
  end

  // SAMPLE PACING
  always @(posedge clk_i) begin
    if (valid_o) begin
      last_valid_time = $realtime;
      last_valid_code = int'(code_o);
    end
    if (count + 1 >= period_cycles) begin
      count   <= 0;
      valid_o <= !stale;
      if (!stale) begin
        code_o <= code[11:0];
        samples++;
      end
    end else begin
      count   <= count + 1;
      valid_o <= 1'b0;
    end
  end

endmodule
