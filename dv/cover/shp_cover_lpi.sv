// Cover points of one Q-Channel or P-Channel controller, and of a denied PST_ON at the cluster pins.
`include "shp_assert.svh"

module shp_cover_lpi (
    input logic clk_i,
    input logic rst_ni,
    input logic p_channel_i,
    input logic denied_i,
    input logic wake_i,
    input logic timeout_evt_i,
    input logic forced_evt_i,
    input logic pin_preq_i = 1'b0,       // cluster pins, connected by the testbench instance only
    input logic pin_pdeny_i = 1'b0,
    input logic pin_pstate_on_i = 1'b0
);

  logic denied_q;
  logic pin_preq_q;
  logic pin_pdeny_q;
  logic on_denied_q;  // a PST_ON request was denied and not yet asked again

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      denied_q    <= 1'b0;
      pin_preq_q  <= 1'b0;
      pin_pdeny_q <= 1'b0;
      on_denied_q <= 1'b0;
    end else begin
      denied_q    <= denied_i;
      pin_preq_q  <= pin_preq_i;
      pin_pdeny_q <= pin_pdeny_i;
      if (pin_pdeny_i && !pin_pdeny_q && pin_pstate_on_i) begin
        on_denied_q <= 1'b1;
      end else if (pin_preq_i && !pin_preq_q) begin
        on_denied_q <= 1'b0;
      end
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

  // PST_ON DENIED AND RETRIED
  `SHP_COVER(POnDenied_C, pin_pdeny_i && !pin_pdeny_q && pin_pstate_on_i, clk_i, rst_ni)
  `SHP_COVER(POnRetried_C, pin_preq_i && !pin_preq_q && pin_pstate_on_i && on_denied_q, clk_i, rst_ni)

endmodule
