// Reset synchronizer with a release enable: asynchronous assert, release only on an enabled edge.
`include "shp_assert.svh"

module shp_rst_sync_en #(
    parameter int unsigned Stages = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic en_i,    // release allowed at the next edge, a flop on clk_i
    output logic rst_no
);

  // The output flop only ever rises at a clock edge, so the reset it drives
  // falls only through rst_ni.
  logic [Stages-2:0] sync_q;
  logic [Stages-1:0] sync_shifted;
  logic              out_q;

  assign sync_shifted = {sync_q, 1'b1};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
      out_q  <= 1'b0;
    end else begin
      sync_q <= sync_shifted[Stages-2:0];
      out_q  <= out_q | (sync_shifted[Stages-1] & en_i);
    end
  end

  assign rst_no = out_q;

`ifndef SYNTHESIS
  // Silicon holds these flops at 0 while rst_ni is low. A simulation that starts with rst_ni
  // already at 0 has no edge to clear them, so they are cleared once at the start instead.
  initial begin
    if (rst_ni === 1'b0) begin
      force sync_q = '0;
      force out_q = 1'b0;
      release sync_q;
      release out_q;
    end
  end
`endif

  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_ASSERT_KNOWN(SyncStagesKnown_A, sync_q, clk_i, rst_ni)
  `SHP_ASSERT(ReleaseOnEnable_A, $rose(out_q) |-> $past(en_i), clk_i, rst_ni)

endmodule
