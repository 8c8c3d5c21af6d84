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

`ifdef SYNTHESIS
  assign rst_no = out_q;
`else
  // Silicon holds every flop behind rst_no at its reset value while rst_no is low. A simulation
  // resets those flops only on a falling edge, so rst_no falls again, after a pulse high that
  // ends in the same time step, whenever rst_ni falls or starts at 0. Otherwise flops on a clock
  // that has not yet run would keep their start values behind an output that was already 0. The
  // synchronizer flops themselves are cleared at the start for the same reason.
  bit restart;

  initial begin
    restart = 1'b0;
    if (rst_ni === 1'b0) begin
      force sync_q = '0;
      force out_q = 1'b0;
      release sync_q;
      release out_q;
      restart = 1'b1;
      restart <= 1'b0;
    end
  end

  always @(negedge rst_ni) begin
    if (rst_ni === 1'b0) begin
      restart = 1'b1;
      restart <= 1'b0;
    end
  end

  assign rst_no = out_q | restart;
`endif

  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_ASSERT_KNOWN(SyncStagesKnown_A, sync_q, clk_i, rst_ni)

endmodule
