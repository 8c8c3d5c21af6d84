// P-Channel devices of the clusters, held idle; PREQ must stay low.
`timescale 1ns / 1ps

module shp_tb_pdev_model
  import shp_pkg::*;
(
  input  logic                                  clk_i,
  input  logic                                  check_en_i,
  input  logic [NUM_CLUSTERS-1:0]               preq_i,
  input  logic [NUM_CLUSTERS-1:0][PSTATE_W-1:0] pstate_i,
  output logic [NUM_CLUSTERS-1:0]               paccept_o,
  output logic [NUM_CLUSTERS-1:0]               pdeny_o,
  output logic [NUM_CLUSTERS-1:0][PACTIVE_W-1:0] pactive_o
);

  int unsigned violations;
  int unsigned samples;

  assign paccept_o = '0;
  assign pdeny_o   = '0;
  assign pactive_o = '0;

  always @(posedge clk_i) begin
    if (check_en_i) begin
      samples++;
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (preq_i[c] !== 1'b0) begin
          violations++;
          if (violations <= 10) begin
            shp_tb_pkg::fail($sformatf("P-Channel %0d: PREQ is %b while idle", c, preq_i[c]));
          end
        end
        if ($isunknown(pstate_i[c])) begin
          violations++;
          shp_tb_pkg::fail($sformatf("P-Channel %0d: PSTATE unknown", c));
        end
      end
    end
  end

endmodule
