// Stopped-source watch: a probe that the watched clock must echo within a set number of cycles.
`include "shp_assert.svh"

module shp_clk_watch #(
  parameter int unsigned Limit = 32
) (
  input  logic clk_i,           // counting clock
  input  logic rst_ni,
  input  logic watched_clk_i,
  input  logic watched_rst_ni,  // aon reset released in watched_clk_i
  output logic stale_o          // counting clock
);

  localparam int unsigned CntW = $clog2(Limit + 1);

  logic            probe_q;
  logic            echo;
  logic            echo_sync;
  logic [CntW-1:0] cnt_q;
  logic            stale_q;

  // ECHO
  // A probe that must travel through the watched clock and back cannot alias with any ratio of
  // the two frequencies, as a sampled toggle of the watched clock would.
  shp_sync_2ff u_echo (
    .clk_i (watched_clk_i),
    .rst_ni(watched_rst_ni),
    .d_i   (probe_q),
    .q_o   (echo)
  );

  shp_sync_2ff u_back (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (echo),
    .q_o   (echo_sync)
  );

  // ROUND-TRIP COUNT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_q <= 1'b0;
      cnt_q   <= '0;
      stale_q <= 1'b0;
    end else if (echo_sync == probe_q) begin
      probe_q <= ~probe_q;
      cnt_q   <= '0;
      stale_q <= 1'b0;
    end else if (cnt_q != CntW'(Limit)) begin
      cnt_q <= cnt_q + CntW'(1);
    end else begin
      stale_q <= 1'b1;
    end
  end

  assign stale_o = stale_q;

  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_ASSERT(CountInRange_A, cnt_q <= CntW'(Limit), clk_i, rst_ni)

endmodule
