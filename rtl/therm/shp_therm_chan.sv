// One temperature sensor channel: capture, range and staleness, filter, warn and crit.
`include "shp_assert.svh"

module shp_therm_chan
  import shp_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               us_tick_i,
    input  logic  [TEMP_W-1:0] code_i,
    input  logic               valid_i,
    input  trip_t              trip_i,
    input  logic  [TEMP_W-1:0] range_lo_i,
    input  logic  [TEMP_W-1:0] range_hi_i,
    input  logic  [ CNT_W-1:0] stale_us_i,
    input  logic  [       1:0] filter_shift_i,
    output logic  [TEMP_W-1:0] temp_o,
    output logic               warn_o,
    output logic               crit_o,
    output logic               crit_next_o,     // crit as registered at the next edge
    output logic               crit_raw_o,      // accepted sample at or above crit, stage 1
    output logic               cool_o,          // below the crit clear level, next edge
    output logic               fault_o,
    output logic               warn_rise_o,
    output logic               crit_rise_o,
    output logic               fault_rise_o
);

  localparam int unsigned DiffW = TEMP_W + 1;

  // Configured clear levels
  logic        [TEMP_W-1:0] warn_clr_q;
  logic        [TEMP_W-1:0] crit_clr_q;

  // Stage 0
  logic                     sample_valid_q;
  logic        [TEMP_W-1:0] sample_q;

  // Stage 1
  logic                     in_range;
  logic                     accept;
  logic signed [ DiffW-1:0] diff;
  logic signed [ DiffW-1:0] step;
  logic        [TEMP_W-1:0] filt_sum;
  logic        [TEMP_W-1:0] filt_d;
  logic                     seeded_q;
  logic        [TEMP_W-1:0] filt_q;
  logic                     valid1_q;
  logic                     in_range1_q;
  logic                     update1_q;
  logic                     raw_ge_crit_q;
  logic                     raw_lt_crit_clr_q;

  // Stage 2
  logic                     warn_d;
  logic                     crit_d;
  logic                     range_fault_d;
  logic        [ CNT_W-1:0] stale_cnt_d;
  logic                     stale_d;
  logic                     fault_d;
  logic                     cool_d;
  logic                     warn_q;
  logic                     crit_q;
  logic                     range_fault_q;
  logic        [ CNT_W-1:0] stale_cnt_q;
  logic                     fault_q;
  logic                     warn_rise_q;
  logic                     crit_rise_q;
  logic                     fault_rise_q;

  // CLEAR LEVELS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      warn_clr_q <= '0;
      crit_clr_q <= '0;
    end else begin
      warn_clr_q <= (trip_i.warn >= TEMP_W'(trip_i.hyst)) ? trip_i.warn - TEMP_W'(trip_i.hyst) : '0;
      crit_clr_q <= (trip_i.crit >= TEMP_W'(trip_i.hyst)) ? trip_i.crit - TEMP_W'(trip_i.hyst) : '0;
    end
  end

  // STAGE 0: CAPTURE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_valid_q <= 1'b0;
      sample_q       <= '0;
    end else begin
      sample_valid_q <= valid_i;
      if (valid_i) begin
        sample_q <= code_i;
      end
    end
  end

  // STAGE 1: RANGE CHECK AND FILTER UPDATE
  assign in_range = (sample_q >= range_lo_i) && (sample_q <= range_hi_i);
  assign accept   = sample_valid_q && in_range;
  assign diff     = DiffW'(sample_q) - DiffW'(filt_q);
  assign step     = diff >>> filter_shift_i;
  // The sum lies between the sample and the old value, so 12 bits hold it.
  assign filt_sum = TEMP_W'(DiffW'(filt_q) + step);
  assign filt_d   = seeded_q ? filt_sum : sample_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seeded_q          <= 1'b0;
      filt_q            <= '0;
      valid1_q          <= 1'b0;
      in_range1_q       <= 1'b0;
      update1_q         <= 1'b0;
      raw_ge_crit_q     <= 1'b0;
      raw_lt_crit_clr_q <= 1'b0;
    end else begin
      valid1_q    <= sample_valid_q;
      in_range1_q <= in_range;
      update1_q   <= accept;
      if (accept) begin
        seeded_q          <= 1'b1;
        filt_q            <= filt_d;
        raw_ge_crit_q     <= sample_q >= trip_i.crit;
        raw_lt_crit_clr_q <= sample_q < crit_clr_q;
      end
    end
  end

  // STAGE 2: TRIP COMPARE
  always_comb begin
    warn_d = warn_q;
    crit_d = crit_q;
    if (update1_q) begin
      if (filt_q >= trip_i.warn) begin
        warn_d = 1'b1;
      end else if (filt_q < warn_clr_q) begin
        warn_d = 1'b0;
      end

      if (raw_ge_crit_q || (filt_q >= trip_i.crit)) begin
        crit_d = 1'b1;
      end else if (raw_lt_crit_clr_q && (filt_q < crit_clr_q)) begin
        crit_d = 1'b0;
      end
    end
  end

  // FAULTS
  assign range_fault_d = valid1_q ? !in_range1_q : range_fault_q;

  always_comb begin
    stale_cnt_d = stale_cnt_q;
    if (valid1_q) begin
      stale_cnt_d = '0;
    end else if (us_tick_i && (stale_cnt_q != '1)) begin
      stale_cnt_d = stale_cnt_q + CNT_W'(1);
    end
  end

  assign stale_d = (stale_us_i != '0) && (stale_cnt_d >= stale_us_i);
  assign fault_d = range_fault_d || stale_d;

  // COOL
  // The last accepted sample and the filtered value both lie below the crit clear level.
  assign cool_d  = seeded_q && !fault_d && !crit_d && raw_lt_crit_clr_q && (filt_q < crit_clr_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      warn_q        <= 1'b0;
      crit_q        <= 1'b0;
      range_fault_q <= 1'b0;
      stale_cnt_q   <= '0;
      fault_q       <= 1'b0;
      warn_rise_q   <= 1'b0;
      crit_rise_q   <= 1'b0;
      fault_rise_q  <= 1'b0;
    end else begin
      warn_q        <= warn_d;
      crit_q        <= crit_d;
      range_fault_q <= range_fault_d;
      stale_cnt_q   <= stale_cnt_d;
      fault_q       <= fault_d;
      warn_rise_q   <= warn_d && !warn_q;
      crit_rise_q   <= crit_d && !crit_q;
      fault_rise_q  <= fault_d && !fault_q;
    end
  end

  assign temp_o       = filt_q;
  assign warn_o       = warn_q;
  assign crit_o       = crit_q;
  assign crit_next_o  = crit_d;
  assign crit_raw_o   = accept && (sample_q >= trip_i.crit);
  assign cool_o       = cool_d;
  assign fault_o      = fault_q;
  assign warn_rise_o  = warn_rise_q;
  assign crit_rise_o  = crit_rise_q;
  assign fault_rise_o = fault_rise_q;

  // ASSERTIONS
  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_ASSERT(CritInTwoStages_A, (accept && sample_q >= trip_i.crit) |=> crit_next_o, clk_i, rst_ni)
  `SHP_ASSERT(FilterBetween_A, (accept && seeded_q) |=> ((filt_q >= $past(sample_q)
                               ) && (filt_q <= $past(filt_q))) || ((filt_q <= $past(sample_q)
                               ) && (filt_q >= $past(filt_q))), clk_i, rst_ni)
  `SHP_ASSERT(TripOnlyOnSample_A, !update1_q |-> (warn_d == warn_q) && (crit_d == crit_q), clk_i,
              rst_ni)
  `SHP_ASSERT(StaleOffAtZero_A, (stale_us_i == '0) |-> !stale_d, clk_i, rst_ni)

endmodule
