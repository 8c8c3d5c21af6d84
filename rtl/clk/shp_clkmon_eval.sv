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
    input  logic [PCAP_LEVEL_W-1:0] level_i,         // cap level of the measured clock, or 0
    output logic                   level_change_o,   // level_i differs from the last cycle's
    input  logic                   fail_clr_i,
    output logic                   fail_o,
    output logic                   fail_evt_o,
    output logic                   lost_o,
    output logic [METER_CNT_W-1:0] count_o
);

  localparam int unsigned RateW = 4;  // passes and edges of the cap pattern, 1 to 9
  localparam int unsigned ScaleW = DIV_W + RateW;
  localparam int unsigned ProductW = METER_CNT_W + ScaleW;
  localparam int unsigned LimitW = METER_CNT_W + RateW - 1;
  localparam int unsigned SliceW = 3;  // scale bits of one partial product
  localparam int unsigned NumSlices = (ScaleW + SliceW - 1) / SliceW;
  localparam int unsigned PadW = NumSlices * SliceW;

  logic [PCAP_LEVEL_W-1:0] level_q;
  logic                    level_change;
  logic                    changed_q;
  logic [      ScaleW-1:0] rate_scale;

  logic                   toggle_sync;
  logic                   toggle_q;
  logic                   new_result;

  logic                   valid1_q;
  logic [METER_CNT_W-1:0] count1_q;
  logic                   masked1_q;
  logic [METER_CNT_W-1:0] lo1_q;
  logic [METER_CNT_W-1:0] hi1_q;
  logic [     ScaleW-1:0] scale1_q;
  logic [PCAP_LEVEL_W-1:0] level1_q;

  logic                   valid2_q;
  logic                   masked2_q;
  logic                   zero2_q;
  logic                   full2_q;
  logic [       PadW-1:0] scale_pad;
  logic [NumSlices-1:0][ProductW-1:0] part2_q;
  logic [NumSlices-1:0][ProductW-1:0] part_shifted;
  logic [   ProductW-1:0] first_sum;
  logic [   ProductW-1:0] first_carry;
  logic [   ProductW-1:0] second_sum;
  logic [   ProductW-1:0] second_carry;
  logic [            2:0] limit_rate;  // 8 - k, or 1 at level 0
  logic [   2*LimitW-1:0] lo_scaled;
  logic [   2*LimitW-1:0] hi_scaled;
  logic [     LimitW-1:0] lo_sum2_q;
  logic [     LimitW-1:0] lo_carry2_q;
  logic [     LimitW-1:0] hi_sum2_q;
  logic [     LimitW-1:0] hi_carry2_q;

  logic                   valid3_q;
  logic                   masked3_q;
  logic                   zero3_q;
  logic                   full3_q;
  logic [   ProductW-1:0] product3_q;
  logic [     LimitW-1:0] lo3_q;
  logic [     LimitW-1:0] hi3_q;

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

  // CAP LEVEL
  // The meter masks the window in which the level changes and the two after it. The first
  // result taken after a change is masked here as well, because its window may have ended
  // before the change reached the meter.
  assign level_change = level_i != level_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q   <= '0;
      changed_q <= 1'b0;
    end else begin
      level_q   <= level_i;
      changed_q <= level_change || (changed_q && !new_result);
    end
  end

  // At level k the clock passes 8 - k of every 9 - k divided edges, so the count is scaled by
  // 9 - k here and the limits by 8 - k in stages 2 and 3.
  always_comb begin
    unique case (level_i)
      3'd1:    rate_scale = ScaleW'(scale_i) * ScaleW'(8);
      3'd2:    rate_scale = ScaleW'(scale_i) * ScaleW'(7);
      3'd3:    rate_scale = ScaleW'(scale_i) * ScaleW'(6);
      3'd4:    rate_scale = ScaleW'(scale_i) * ScaleW'(5);
      3'd5:    rate_scale = ScaleW'(scale_i) * ScaleW'(4);
      3'd6:    rate_scale = ScaleW'(scale_i) * ScaleW'(3);
      3'd7:    rate_scale = ScaleW'(scale_i) * ScaleW'(2);
      default: rate_scale = ScaleW'(scale_i);
    endcase
  end

  // A limit times 8 - k as a sum and a carry. Stage 3 adds them, because the level decode and a
  // carry-propagate add behind it do not fit one cycle.
  function automatic logic [2*LimitW-1:0] scale_limit(input logic [METER_CNT_W-1:0] limit,
                                                      input logic [2:0] rate);
    logic [LimitW-1:0] one;
    logic [LimitW-1:0] two;
    logic [LimitW-1:0] four;
    one  = LimitW'(limit) & {LimitW{rate[0]}};
    two  = (LimitW'(limit) & {LimitW{rate[1]}}) << 1;
    four = (LimitW'(limit) & {LimitW{rate[2]}}) << 2;
    return {one ^ two ^ four, ((one & two) | (one & four) | (two & four)) << 1};
  endfunction

  assign limit_rate = (level1_q == '0) ? 3'd1 : 3'(4'd8 - 4'(level1_q));
  assign lo_scaled  = scale_limit(lo1_q, limit_rate);
  assign hi_scaled  = scale_limit(hi1_q, limit_rate);

  // STAGE 1: CAPTURE COUNT AND LIMITS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q  <= 1'b0;
      count1_q  <= '0;
      masked1_q <= 1'b0;
      lo1_q     <= '0;
      hi1_q     <= '0;
      scale1_q  <= '0;
      level1_q  <= '0;
    end else begin
      valid1_q <= new_result;
      if (new_result) begin
        count1_q  <= result_count_i;
        masked1_q <= result_masked_i || changed_q || level_change;
        lo1_q     <= lo_i;
        hi1_q     <= hi_i;
        scale1_q  <= rate_scale;
        level1_q  <= level_i;
      end
    end
  end

  // STAGE 2: PARTIAL PRODUCTS
  // The scale by the divider and the cap rate is split over two stages to meet 450 MHz. Each
  // partial product takes three scale bits, and stage 3 adds the four through two carry-save
  // levels and one carry-propagate add.
  assign scale_pad = PadW'(scale1_q);

  if (NumSlices != 4) begin : g_slices_check
    $error("stage 3 adds exactly four partial products");
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q     <= 1'b0;
      masked2_q    <= 1'b0;
      zero2_q      <= 1'b0;
      full2_q      <= 1'b0;
      part2_q      <= '0;
      lo_sum2_q    <= '0;
      lo_carry2_q  <= '0;
      hi_sum2_q    <= '0;
      hi_carry2_q  <= '0;
    end else begin
      valid2_q <= valid1_q;
      if (valid1_q) begin
        masked2_q    <= masked1_q;
        zero2_q      <= (count1_q == '0);
        full2_q      <= (count1_q == '1);
        for (int unsigned s = 0; s < NumSlices; s++) begin
          part2_q[s] <= ProductW'(count1_q) * ProductW'(scale_pad[s*SliceW+:SliceW]);
        end
        lo_sum2_q    <= lo_scaled[2*LimitW-1:LimitW];
        lo_carry2_q  <= lo_scaled[LimitW-1:0];
        hi_sum2_q    <= hi_scaled[2*LimitW-1:LimitW];
        hi_carry2_q  <= hi_scaled[LimitW-1:0];
      end
    end
  end

  // STAGE 3: SCALED COUNT AND LIMITS
  // The product fits ProductW bits, so carries dropped at the top of the carry-save words do
  // not change the sum.
  always_comb begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      part_shifted[s] = part2_q[s] << (s * SliceW);
    end
    first_sum    = part_shifted[0] ^ part_shifted[1] ^ part_shifted[2];
    first_carry  = ((part_shifted[0] & part_shifted[1]) | (part_shifted[0] & part_shifted[2])
                   | (part_shifted[1] & part_shifted[2])) << 1;
    second_sum   = first_sum ^ first_carry ^ part_shifted[3];
    second_carry = ((first_sum & first_carry) | (first_sum & part_shifted[3])
                   | (first_carry & part_shifted[3])) << 1;
  end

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
        product3_q <= second_sum + second_carry;
        lo3_q      <= lo_sum2_q + lo_carry2_q;
        hi3_q      <= hi_sum2_q + hi_carry2_q;
      end
    end
  end

  // STAGE 4: CHECK AND FAILURE STATE
  assign checked = valid3_q && enable_i && !masked3_q;
  // A saturated count is above every limit, whatever HI says
  assign out_of_range = (product3_q < ProductW'(lo3_q)) || (product3_q > ProductW'(hi3_q))
                     || full3_q;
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
  assign level_change_o = level_change;

  // ASSERTIONS
  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_ASSERT(LostImpliesFail_A, lost_q |-> fail_q, clk_i, rst_ni)
  `SHP_ASSERT(EventSetsFail_A, fail_evt_q |-> fail_q, clk_i, rst_ni)
  `SHP_ASSERT(NoFailWhenDisabled_A, !enable_i |-> !set_fail, clk_i, rst_ni)
  `SHP_ASSERT(FailHeldUntilClear_A, (fail_q && !fail_clr_i) |=> fail_q, clk_i, rst_ni)
  `SHP_ASSERT(ChangeMasksNextResult_A, level_change |=> changed_q, clk_i, rst_ni)
  `SHP_ASSERT(OneResultInFlight_A, new_result |-> !valid1_q && !valid2_q && !valid3_q, clk_i,
              rst_ni)
  `SHP_ASSERT_KNOWN(OutputsKnown_A, {fail_q, fail_evt_q, lost_q}, clk_i, rst_ni)

endmodule
