// Limit check and failure state of one meter in sys_clk.
`include "shp_assert.svh"

module shp_clkmon_eval
  import shp_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   result_toggle_i,  // ref_clk flop
    input  logic [METER_CNT_W-1:0] result_count_i,   // held by the meter
    input  logic                   result_masked_i,  // held by the meter
    input  logic                   enable_i,
    input  logic [METER_CNT_W-1:0] lo_i,
    input  logic [METER_CNT_W-1:0] hi_i,
    input  logic [      DIV_W-1:0] scale_i,          // divider, or 1
    input  logic                   fail_clr_i,
    output logic                   fail_o,
    output logic                   fail_evt_o,
    output logic                   lost_o,
    output logic [METER_CNT_W-1:0] count_o
);

  localparam int unsigned ProductW = METER_CNT_W + DIV_W;
  localparam int unsigned LowScaleW = 4;

  logic                   toggle_sync;
  logic                   toggle_q;
  logic                   new_result;

  logic                   valid1_q;
  logic [METER_CNT_W-1:0] count1_q;
  logic                   masked1_q;
  logic [METER_CNT_W-1:0] lo1_q;
  logic [METER_CNT_W-1:0] hi1_q;
  logic [      DIV_W-1:0] scale1_q;

  logic                   valid2_q;
  logic                   masked2_q;
  logic                   zero2_q;
  logic                   full2_q;
  logic [   ProductW-1:0] part_low2_q;
  logic [   ProductW-1:0] part_high2_q;
  logic [METER_CNT_W-1:0] lo2_q;
  logic [METER_CNT_W-1:0] hi2_q;

  logic                   valid3_q;
  logic                   masked3_q;
  logic                   zero3_q;
  logic                   full3_q;
  logic [   ProductW-1:0] product3_q;
  logic [METER_CNT_W-1:0] lo3_q;
  logic [METER_CNT_W-1:0] hi3_q;

  logic                   checked;
  logic                   out_of_range;
  logic                   set_lost;
  logic                   set_range;
  logic                   set_fail;

  logic                   range_prev_q;
  logic                   fail_q;
  logic                   fail_evt_q;
  logic                   lost_q;

  // RESULT ARRIVAL
  shp_sync_2ff u_toggle_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (result_toggle_i),
      .q_o   (toggle_sync)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      toggle_q <= 1'b0;
    end else begin
      toggle_q <= toggle_sync;
    end
  end

  assign new_result = toggle_sync ^ toggle_q;

  // STAGE 1: CAPTURE COUNT AND LIMITS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q  <= 1'b0;
      count1_q  <= '0;
      masked1_q <= 1'b0;
      lo1_q     <= '0;
      hi1_q     <= '0;
      scale1_q  <= '0;
    end else begin
      valid1_q <= new_result;
      if (new_result) begin
        count1_q  <= result_count_i;
        masked1_q <= result_masked_i;
        lo1_q     <= lo_i;
        hi1_q     <= hi_i;
        scale1_q  <= scale_i;
      end
    end
  end

  // STAGE 2: PARTIAL PRODUCTS
  // The scale by the divider is split over two stages to meet 450 MHz.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q     <= 1'b0;
      masked2_q    <= 1'b0;
      zero2_q      <= 1'b0;
      full2_q      <= 1'b0;
      part_low2_q  <= '0;
      part_high2_q <= '0;
      lo2_q        <= '0;
      hi2_q        <= '0;
    end else begin
      valid2_q <= valid1_q;
      if (valid1_q) begin
        masked2_q    <= masked1_q;
        zero2_q      <= (count1_q == '0);
        full2_q      <= (count1_q == '1);
        part_low2_q  <= ProductW'(count1_q) * ProductW'(scale1_q[LowScaleW-1:0]);
        part_high2_q <= ProductW'(count1_q) * ProductW'(scale1_q[DIV_W-1:LowScaleW]);
        lo2_q        <= lo1_q;
        hi2_q        <= hi1_q;
      end
    end
  end

  // STAGE 3: SCALED COUNT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid3_q   <= 1'b0;
      masked3_q  <= 1'b0;
      zero3_q    <= 1'b0;
      full3_q    <= 1'b0;
      product3_q <= '0;
      lo3_q      <= '0;
      hi3_q      <= '0;
    end else begin
      valid3_q <= valid2_q;
      if (valid2_q) begin
        masked3_q  <= masked2_q;
        zero3_q    <= zero2_q;
        full3_q    <= full2_q;
        product3_q <= part_low2_q + (part_high2_q << LowScaleW);
        lo3_q      <= lo2_q;
        hi3_q      <= hi2_q;
      end
    end
  end

  // STAGE 4: CHECK AND FAILURE STATE
  assign checked = valid3_q && enable_i && !masked3_q;
  // A saturated count is above every limit, whatever HI says
  assign out_of_range = (product3_q < ProductW'(lo3_q)) || (product3_q > ProductW'(hi3_q)) || full3_q;
  assign set_lost = checked && zero3_q;
  assign set_range = checked && !zero3_q && out_of_range && range_prev_q;
  assign set_fail = set_lost || set_range;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_prev_q <= 1'b0;
    end else if (!enable_i || (valid3_q && masked3_q)) begin
      range_prev_q <= 1'b0;
    end else if (checked) begin
      range_prev_q <= !zero3_q && out_of_range;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_q     <= 1'b0;
      fail_evt_q <= 1'b0;
      lost_q     <= 1'b0;
    end else begin
      fail_q     <= (fail_q && !fail_clr_i) || set_fail;
      fail_evt_q <= set_fail && (!fail_q || fail_clr_i);
      lost_q     <= (lost_q && !fail_clr_i) || set_lost;
    end
  end

  assign fail_o     = fail_q;
  assign fail_evt_o = fail_evt_q;
  assign lost_o     = lost_q;
  assign count_o    = count1_q;

  // ASSERTIONS
  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_ASSERT(LostImpliesFail_A, lost_q |-> fail_q, clk_i, rst_ni)
  `SHP_ASSERT(EventSetsFail_A, fail_evt_q |-> fail_q, clk_i, rst_ni)
  `SHP_ASSERT(NoFailWhenDisabled_A, !enable_i |-> !set_fail, clk_i, rst_ni)
  `SHP_ASSERT(FailHeldUntilClear_A, (fail_q && !fail_clr_i) |=> fail_q, clk_i, rst_ni)
  `SHP_ASSERT(OneResultInFlight_A, new_result |-> !valid1_q && !valid2_q && !valid3_q, clk_i,
              rst_ni)
  `SHP_ASSERT_KNOWN(OutputsKnown_A, {fail_q, fail_evt_q, lost_q}, clk_i, rst_ni)

endmodule
