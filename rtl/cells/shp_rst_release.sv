// Local reset release: asynchronous assert, release one edge after a reset that is already synchronous.
`include "shp_assert.svh"

module shp_rst_release (
    input  logic clk_i,
    input  logic rst_ni,  // released on a clk_i edge
    output logic rst_no
);

  // The wrapper holds one flop, so that the copies that share one reset out among groups of flops
  // stay apart in synthesis. Copies fed from one synchronized reset all leave reset on the same
  // edge, because their input is timed as a recovery path in clk_i.
  logic out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= 1'b0;
    end else begin
      out_q <= 1'b1;
    end
  end

`ifdef SYNTHESIS
  assign rst_no = out_q;
`else
  // A simulation resets the flops behind rst_no only on a falling edge, so rst_no pulses high for
  // one time step whenever rst_ni falls or starts at 0, as in shp_rst_sync.
  bit restart;

  initial begin
    restart = 1'b0;
    if (rst_ni === 1'b0) begin
      force out_q = 1'b0;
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
  `SHP_ASSERT(ReleaseAfterInput_A, $rose(out_q) |-> $past(rst_ni), clk_i, rst_ni)

endmodule
