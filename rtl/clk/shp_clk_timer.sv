// Dead-source timer of one slice, counted in the clock that times the lingering leg.
`include "shp_assert.svh"

module shp_clk_timer #(
  parameter int unsigned First  = 32,
  parameter int unsigned Second = 64
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic start_i,    // sequencer clock
  output logic running_o,  // start seen; first_o and second_o belong to this run
  output logic first_o,
  output logic second_o
);

  localparam int unsigned CntW = $clog2(Second + 1);

  logic            start;
  logic [CntW-1:0] cnt_q;
  logic            running_q;
  logic            first_q;
  logic            second_q;

  shp_sync_2ff u_start_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (start_i),
    .q_o   (start)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q     <= '0;
      running_q <= 1'b0;
      first_q   <= 1'b0;
      second_q  <= 1'b0;
    end else if (!start) begin
      cnt_q     <= '0;
      running_q <= 1'b0;
      first_q   <= 1'b0;
      second_q  <= 1'b0;
    end else begin
      running_q <= 1'b1;
      if (cnt_q != CntW'(Second)) begin
        cnt_q <= cnt_q + CntW'(1);
      end
      first_q  <= cnt_q >= CntW'(First);
      second_q <= cnt_q >= CntW'(Second);
    end
  end

  assign running_o = running_q;
  assign first_o   = first_q;
  assign second_o  = second_q;

  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_ASSERT(SecondAfterFirst_A, !second_q || first_q, clk_i, rst_ni)

endmodule
