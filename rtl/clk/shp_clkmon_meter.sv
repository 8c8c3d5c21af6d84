// One frequency meter: edge counter in the measured clock, window on the reference.
`include "shp_assert.svh"

module shp_clkmon_meter
  import shp_pkg::*;
#(
    parameter int unsigned MinWindow = 32
) (
    input  logic                   meas_clk_i,
    input  logic                   ref_clk_i,
    input  logic                   aon_rst_ni,
    input  logic                   enable_i,         // sys_clk level
    input  logic                   mask_i,           // sys_clk flop
    input  logic [METER_CNT_W-1:0] window_i,         // static while disabled
    output logic                   result_toggle_o,
    output logic [METER_CNT_W-1:0] result_count_o,   // held until the next toggle
    output logic                   result_masked_o
);

  localparam int unsigned HoldW = 2;
  localparam logic [HoldW-1:0] HoldWindows = 2'd2;

  // Four spare bits keep the difference exact up to 16 edges per reference cycle over the
  // longest window, so a count can saturate but never wrap.
  localparam int unsigned EdgeW = METER_CNT_W + 4;
  localparam logic [METER_CNT_W-1:0] CountMax = '1;

  logic                   meas_rst_n;
  logic [      EdgeW-1:0] sample;
  logic [      EdgeW-1:0] edges;
  logic                   enable_ref;
  logic                   mask_ref;

  logic [METER_CNT_W-1:0] window_last;
  logic                   window_end;
  logic                   mask_seen;

  logic [METER_CNT_W-1:0] window_cnt_q;
  logic [      EdgeW-1:0] prev_q;
  logic                   mask_seen_q;
  logic [      HoldW-1:0] hold_q;
  logic                   toggle_q;
  logic [METER_CNT_W-1:0] count_q;
  logic                   masked_q;

  // MEASURED CLOCK COUNTER
  shp_rst_sync u_meas_rst (
      .clk_i (meas_clk_i),
      .rst_ni(aon_rst_ni),
      .rst_no(meas_rst_n)
  );

  shp_gray_sync #(
      .Width(EdgeW)
  ) u_count (
      .src_clk_i  (meas_clk_i),
      .src_rst_ni (meas_rst_n),
      .dst_clk_i  (ref_clk_i),
      .dst_rst_ni (aon_rst_ni),
      .dst_count_o(sample)
  );

  // CONTROL INTO REF_CLK
  shp_sync_2ff #(
      .Width(2)
  ) u_ctrl_sync (
      .clk_i (ref_clk_i),
      .rst_ni(aon_rst_ni),
      .d_i   ({enable_i, mask_i}),
      .q_o   ({enable_ref, mask_ref})
  );

  // WINDOW
  assign window_last = (window_i < METER_CNT_W'(MinWindow))
                     ? METER_CNT_W'(MinWindow - 1)
                     : window_i - METER_CNT_W'(1);
  assign window_end = enable_ref && (window_cnt_q >= window_last);
  assign mask_seen = mask_seen_q || mask_ref;

  always_ff @(posedge ref_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      window_cnt_q <= '0;
      prev_q       <= '0;
      mask_seen_q  <= 1'b0;
      hold_q       <= '0;
    end else if (!enable_ref) begin
      window_cnt_q <= '0;
      prev_q       <= sample;
      mask_seen_q  <= 1'b0;
      hold_q       <= '0;
    end else if (window_end) begin
      window_cnt_q <= '0;
      prev_q       <= sample;
      mask_seen_q  <= 1'b0;
      if (mask_seen) begin
        hold_q <= HoldWindows;
      end else if (hold_q != '0) begin
        hold_q <= hold_q - HoldW'(1);
      end
    end else begin
      window_cnt_q <= window_cnt_q + METER_CNT_W'(1);
      mask_seen_q  <= mask_seen;
    end
  end

  // RESULT, HELD FOR SYS_CLK
  assign edges = sample - prev_q;

  always_ff @(posedge ref_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      toggle_q <= 1'b0;
      count_q  <= '0;
      masked_q <= 1'b0;
    end else if (window_end) begin
      toggle_q <= ~toggle_q;
      count_q  <= (edges > EdgeW'(CountMax)) ? CountMax : edges[METER_CNT_W-1:0];
      masked_q <= mask_seen || (hold_q != '0);
    end
  end

  assign result_toggle_o = toggle_q;
  assign result_count_o  = count_q;
  assign result_masked_o = masked_q;

  // ASSERTIONS
  `SHP_ASSERT_DOMAIN(ref_clk_i, aon_rst_ni)
  `SHP_ASSERT(HeldWhileCounting_A, !window_end |=> $stable(count_q), ref_clk_i, aon_rst_ni)
  `SHP_ASSERT(HoldAfterMask_A, (window_end && mask_seen) |=> hold_q == HoldWindows, ref_clk_i,
              aon_rst_ni)
  `SHP_ASSERT_KNOWN(ResultKnown_A, {toggle_q, count_q, masked_q}, ref_clk_i, aon_rst_ni)

endmodule
