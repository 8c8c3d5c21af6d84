// Step counter and level ages of the formal harness, on the global formal clock.
module shp_clk_fv_monitor #(
  parameter int unsigned Width = 5,
  parameter int unsigned ResetSteps = 4,
  parameter int unsigned NumSig = 5
) (
  input  logic                         gclk_i,  // replaced by the global clock
  input  logic [NumSig-1:0]            sig_i,
  output logic                         rst_no,
  output logic [NumSig-1:0]            last_o,
  output logic [NumSig-1:0][Width-1:0] age_o
);

  logic [Width-1:0] step_q;

  // Initial values are used here only: this module exists in the formal model alone.
  initial begin
    step_q = '0;
    last_o = '0;
    age_o  = '1;
  end

  always @(posedge gclk_i) begin
    if (step_q != '1) step_q <= step_q + 1'b1;
    for (int i = 0; i < int'(NumSig); i++) begin
      last_o[i] <= sig_i[i];
      if (sig_i[i] != last_o[i]) begin
        age_o[i] <= Width'(1);
      end else if (age_o[i] != '1) begin
        age_o[i] <= age_o[i] + 1'b1;
      end
    end
  end

  assign rst_no = step_q >= Width'(ResetSteps);

endmodule
