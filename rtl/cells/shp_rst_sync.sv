// Reset synchronizer: asynchronous assert, synchronous release.
`include "shp_assert.svh"

module shp_rst_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  // The last stage is kept apart because it drives asynchronous resets and no
  // check may sample it.
  logic [Stages-2:0] sync_q;
  logic [Stages-1:0] sync_shifted;
  // Synthesis lint reports out_q as a register whose clock edge also clocks the logic it resets.
  // That logic samples the reset before out_q changes in the same step and leaves reset on the
  // next edge, as the flops do after their recovery time.
  logic              out_q;

  assign sync_shifted = {sync_q, 1'b1};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
      out_q  <= 1'b0;
    end else begin
      sync_q <= sync_shifted[Stages-2:0];
      out_q  <= sync_shifted[Stages-1];
    end
  end

  assign rst_no = out_q;

  `SHP_ASSERT_KNOWN(SyncStagesKnown_A, sync_q, clk_i, rst_ni)

endmodule
