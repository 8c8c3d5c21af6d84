// Droop detector port, event counts, stuck timers and clock meter masks of the COMPUTE clusters.
`include "shp_assert.svh"

module shp_droop
  import shp_pkg::*;
(
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             us_tick_i,
    input  droop_cfg_t                                       cfg_i,
    output droop_stat_t                                      stat_o,
    input  pd_state_e        [ NUM_DOMAINS-1:0]              pd_state_i,
    input  logic             [     VCODE_W-1:0]              rail_code_i,
    input  cl_vec_t                                          droop_i,         // asynchronous
    output cl_vec_t                                          droop_en_o,
    output logic             [NUM_CLUSTERS-1:0][VCODE_W-1:0] droop_thresh_o,
    output droop_slice_cfg_t                                 slice_cfg_o,
    input  cl_vec_t                                          stretch_i,
    output clk_vec_t                                         mon_mask_o
);

  // The caught-edge mask must outlast the attack of the slowest COMPUTE slice plus its flag's
  // synchronizer. RO/64 of a 1 GHz RO at divider 64 needs 66 periods of 64 ns (1901 cycles at
  // 450 MHz) and the flag 3 more, so 2048 cycles leave 144 cycles to spare.
  localparam int unsigned MaskCycles = 2048;
  localparam int unsigned MaskW = $clog2(MaskCycles + 1);
  localparam logic [DROOP_CNT_W-1:0] CountMax = '1;
  localparam logic [CNT_W-1:0] TimerMax = '1;

  cl_vec_t                                              level;  // synchronized detector output
  cl_vec_t                                              level_q;
  cl_vec_t                                              caught;
  cl_vec_t                                              normal;
  cl_vec_t                                              counted;
  cl_vec_t                                              running;

  logic             [NUM_CLUSTERS-1:0][DROOP_CNT_W-1:0] count_d;
  logic             [NUM_CLUSTERS-1:0][DROOP_CNT_W-1:0] count_q;
  logic                                                 irq_q;

  logic             [NUM_CLUSTERS-1:0][      CNT_W-1:0] timer_d;
  logic             [NUM_CLUSTERS-1:0][      CNT_W-1:0] timer_q;
  cl_vec_t                                              fired_d;
  cl_vec_t                                              fired_q;
  cl_vec_t                                              stuck_d;
  cl_vec_t                                              stuck_q;

  logic             [NUM_CLUSTERS-1:0][      MaskW-1:0] left_d;
  logic             [NUM_CLUSTERS-1:0][      MaskW-1:0] left_q;
  cl_vec_t                                              mask_d;
  cl_vec_t                                              mask_q;

  logic             [NUM_CLUSTERS-1:0][    VCODE_W-1:0] thresh_d;
  logic             [NUM_CLUSTERS-1:0][    VCODE_W-1:0] thresh_q;
  droop_slice_cfg_t                                     slice_cfg_q;

  // DETECTOR EDGES
  for (genvar n = 0; n < NUM_CLUSTERS; n++) begin : g_catch
    shp_pulse_catch u_catch (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .req_i (droop_i[n]),
        .seen_o(level[n])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else begin
      level_q <= level;
    end
  end

  always_comb begin
    for (int n = 0; n < NUM_CLUSTERS; n++) begin
      normal[n] = pd_state_i[D_CL0+n] == PD_NORMAL;
    end
  end

  assign caught  = level & ~level_q;
  assign counted = caught & normal;
  assign running = level & normal;

  // EVENT COUNTS
  always_comb begin
    for (int n = 0; n < NUM_CLUSTERS; n++) begin
      count_d[n] = count_q[n];
      if (cfg_i.cnt_clr[n]) begin
        count_d[n] = DROOP_CNT_W'(counted[n]);
      end else if (counted[n] && count_q[n] != CountMax) begin
        count_d[n] = count_q[n] + DROOP_CNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      irq_q   <= 1'b0;
    end else begin
      count_q <= count_d;
      irq_q   <= cfg_i.evt_irq_en && (|counted);
    end
  end

  // STUCK TIMERS
  always_comb begin
    for (int n = 0; n < NUM_CLUSTERS; n++) begin
      timer_d[n] = timer_q[n];
      fired_d[n] = fired_q[n];
      stuck_d[n] = 1'b0;
      if (!running[n]) begin
        timer_d[n] = '0;
        fired_d[n] = 1'b0;
      end else if (us_tick_i) begin
        if (timer_q[n] != TimerMax) begin
          timer_d[n] = timer_q[n] + CNT_W'(1);
        end
        if (timer_q[n] >= cfg_i.limit_us && !fired_q[n]) begin
          stuck_d[n] = 1'b1;
          fired_d[n] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q <= '0;
      fired_q <= '0;
      stuck_q <= '0;
    end else begin
      timer_q <= timer_d;
      fired_q <= fired_d;
      stuck_q <= stuck_d;
    end
  end

  // METER MASKS
  // Every caught edge starts a mask, in any power state, because the slice stretches whatever
  // the state of its domain.
  always_comb begin
    for (int n = 0; n < NUM_CLUSTERS; n++) begin
      left_d[n] = left_q[n];
      if (caught[n]) begin
        left_d[n] = MaskW'(MaskCycles);
      end else if (left_q[n] != '0) begin
        left_d[n] = left_q[n] - MaskW'(1);
      end
      mask_d[n] = (left_d[n] != '0) || stretch_i[n];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q <= '0;
      mask_q <= '0;
    end else begin
      left_q <= left_d;
      mask_q <= mask_d;
    end
  end

  always_comb begin
    mon_mask_o = '0;
    for (int n = 0; n < NUM_CLUSTERS; n++) begin
      mon_mask_o[C_CL0_CORE+n] = mask_q[n];
      mon_mask_o[C_CL0_MEM+n]  = mask_q[n];
    end
  end

  // THRESHOLDS
  always_comb begin
    for (int n = 0; n < NUM_CLUSTERS; n++) begin
      automatic logic [VCODE_W:0] diff = {1'b0, rail_code_i} - {1'b0, cfg_i.margin[n]};
      thresh_d[n] = diff[VCODE_W] ? '0 : diff[VCODE_W-1:0];
    end
  end

  // DETECTOR AND SLICE CONFIGURATION
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      thresh_q    <= '0;
      slice_cfg_q <= '{en: '0, hold: DROOP_HOLD_RESET, step: DROOP_STEP_RESET};
    end else begin
      thresh_q         <= thresh_d;
      slice_cfg_q.en   <= cfg_i.en;
      slice_cfg_q.hold <= cfg_i.hold;
      slice_cfg_q.step <= cfg_i.step;
    end
  end

  // OUTPUTS
  assign droop_en_o        = slice_cfg_q.en;
  assign droop_thresh_o    = thresh_q;
  assign slice_cfg_o       = slice_cfg_q;

  assign stat_o.stretching = stretch_i;
  assign stat_o.level      = level;
  assign stat_o.count      = count_q;
  assign stat_o.stuck_evt  = stuck_q;
  assign stat_o.irq_evt    = irq_q;

  logic unused_states;
  assign unused_states = ^pd_state_i[NUM_DOMAINS-1:NUM_CLUSTERS];

  // ASSERTIONS
`ifndef SYNTHESIS
  logic        [NUM_CLUSTERS-1:0][    VCODE_W-1:0] margin_prev;
  logic        [     VCODE_W-1:0]                  rail_prev;
  logic        [NUM_CLUSTERS-1:0][DROOP_CNT_W-1:0] count_prev;
  logic        [NUM_CLUSTERS-1:0][  DROOP_CNT_W:0] count_next;
  cl_vec_t                                         clr_prev;
  cl_vec_t                                         normal_prev;
  logic                                            irq_cause_prev;
  logic        [NUM_CLUSTERS-1:0][      VCODE_W:0] thresh_sum;
  logic        [       CNT_W-1:0]                  limit_prev;
  int unsigned                                     episode_ticks  [NUM_CLUSTERS];

  always_ff @(posedge clk_i) begin
    margin_prev    <= cfg_i.margin;
    rail_prev      <= rail_code_i;
    count_prev     <= count_q;
    clr_prev       <= cfg_i.cnt_clr;
    normal_prev    <= normal;
    irq_cause_prev <= cfg_i.evt_irq_en && (|counted);
    limit_prev     <= cfg_i.limit_us;
  end

  // Ticks of the running episode, unsaturated
  always_ff @(posedge clk_i or negedge rst_ni) begin
    for (int n = 0; n < NUM_CLUSTERS; n++) begin
      if (!rst_ni || !running[n]) begin
        episode_ticks[n] <= 0;
      end else if (us_tick_i) begin
        episode_ticks[n] <= episode_ticks[n] + 1;
      end
    end
  end

  always_comb begin
    for (int n = 0; n < NUM_CLUSTERS; n++) begin
      thresh_sum[n] = {1'b0, thresh_q[n]} + {1'b0, margin_prev[n]};
      count_next[n] = {1'b0, count_prev[n]} + 1'b1;
    end
  end
`endif

  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)

  for (genvar n = 0; n < NUM_CLUSTERS; n++) begin : g_check
    `SHP_ASSERT(ThreshNotAboveRail_A, thresh_q[n] == '0 || thresh_sum[n] <= {1'b0, rail_prev},
                clk_i, rst_ni)
    `SHP_ASSERT(CountOnlyUpByOne_A,
                !clr_prev[n] |-> count_q[n] == count_prev[n] || {1'b0, count_q[n]} == count_next[n],
                clk_i, rst_ni)
    `SHP_ASSERT(NoCountOutsideNormal_A,
                !clr_prev[n] && !normal_prev[n] |-> count_q[n] == count_prev[n], clk_i, rst_ni)
    `SHP_ASSERT(ClearLeavesAtMostOne_A, clr_prev[n] |-> count_q[n] <= DROOP_CNT_W'(1), clk_i,
                rst_ni)
    `SHP_ASSERT(StuckAfterLimit_A, stuck_q[n] |-> episode_ticks[n] > limit_prev, clk_i, rst_ni)
    `SHP_ASSERT(StuckOncePerEpisode_A, fired_q[n] && running[n] |-> !stuck_d[n], clk_i, rst_ni)
    `SHP_ASSERT(NoTimerOutsideNormal_A, !running[n] |=> timer_q[n] == '0, clk_i, rst_ni)
    `SHP_ASSERT(MaskAfterEdge_A, caught[n] |=> mask_q[n], clk_i, rst_ni)
    `SHP_ASSERT(MaskWhileStretching_A, stretch_i[n] |=> mask_q[n], clk_i, rst_ni)
  end

  `SHP_ASSERT(IrqOnlyCounted_A, irq_q |-> irq_cause_prev, clk_i, rst_ni)
  `SHP_ASSERT_KNOWN(OutputsKnown_A, {count_q, irq_q, stuck_q, mask_q, thresh_q, slice_cfg_q},
                    clk_i, rst_ni)

endmodule
