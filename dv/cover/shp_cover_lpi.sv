// Cover points of one Q-Channel or P-Channel controller: deny, wake, timeout and forced handshake.
`include "shp_assert.svh"

module shp_cover_lpi (
    input logic clk_i,
    input logic rst_ni,
    input logic p_channel_i,
    input logic denied_i,
    input logic wake_i,
    input logic timeout_evt_i,
    input logic forced_evt_i
);

  logic denied_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      denied_q <= 1'b0;
    end else begin
      denied_q <= denied_i;
    end
  end

  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_COVER(QDeny_C, !p_channel_i && denied_i && !denied_q, clk_i, rst_ni)
  `SHP_COVER(QWake_C, !p_channel_i && wake_i, clk_i, rst_ni)
  `SHP_COVER(QTimeout_C, !p_channel_i && timeout_evt_i, clk_i, rst_ni)
  `SHP_COVER(QForced_C, !p_channel_i && forced_evt_i, clk_i, rst_ni)
  `SHP_COVER(PDeny_C, p_channel_i && denied_i && !denied_q, clk_i, rst_ni)
  `SHP_COVER(PWake_C, p_channel_i && wake_i, clk_i, rst_ni)
  `SHP_COVER(PTimeout_C, p_channel_i && timeout_evt_i, clk_i, rst_ni)
  `SHP_COVER(PForced_C, p_channel_i && forced_evt_i, clk_i, rst_ni)

endmodule
