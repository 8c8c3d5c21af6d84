// PLL enables, configurations and meter limits of one DVFS rail, with the COMPUTE pair select.
`include "shp_assert.svh"

module shp_dvfs_pll
  import shp_pkg::*;
  import shp_dvfs_pkg::*;
#(
    parameter bit Pair = 1'b0,
    localparam int unsigned NumPlls = Pair ? 2 : 1
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  rail_state_e                                    state_i,
    input  logic                                           move_back_i,
    input  logic                                           in_place_i,
    input  logic                                           off_exit_i,
    input  pll_cfg_t                                       start_cfg_i,
    input  logic        [METER_CNT_W-1:0]                  start_lo_i,
    input  logic        [METER_CNT_W-1:0]                  start_hi_i,
    input  logic                                           step_begin_i,
    input  logic                                           off_begin_i,
    input  logic                                           restore_i,
    input  logic        [    NumPlls-1:0]                  pll_lock_i,
    output logic                                           lock_o,
    output logic                                           lock_seen_o,
    output logic                                           lock_abort_o,
    output logic                                           settled_o,
    output logic                                           active_down_o,
    output logic                                           relock_needed_o,
    output pll_cfg_t                                       target_cfg_o,
    output logic                                           pll_sel_o,
    output logic        [    NumPlls-1:0]                  pll_en_o,
    output pll_cfg_t    [    NumPlls-1:0]                  pll_cfg_o,
    output logic        [    NumPlls-1:0]                  pll_mask_o,
    output logic        [    NumPlls-1:0][METER_CNT_W-1:0] pll_lo_o,
    output logic        [    NumPlls-1:0][METER_CNT_W-1:0] pll_hi_o
);

  localparam int unsigned SettleW = $clog2(LOCK_SETTLE_CYCLES + 1);
  localparam logic [SettleW-1:0] SettleLast = SettleW'(LOCK_SETTLE_CYCLES - 1);

  // SETTINGS OF THE TRANSITION
  pll_cfg_t                                    target_cfg_q;
  logic     [METER_CNT_W-1:0]                  target_lo_q;
  logic     [METER_CNT_W-1:0]                  target_hi_q;
  pll_cfg_t                                    old_cfg_q;  // what ran before the transition
  logic     [METER_CNT_W-1:0]                  old_lo_q;
  logic     [METER_CNT_W-1:0]                  old_hi_q;

  // PLL STATE
  logic                                        sel_q;
  logic                                        target_pll_q;
  logic     [            1:0]                  en_q;
  pll_cfg_t [            1:0]                  cfg_q;
  logic     [            1:0]                  relocking_q;
  logic     [            1:0][METER_CNT_W-1:0] lo_q;
  logic     [            1:0][METER_CNT_W-1:0] hi_q;
  logic     [    SettleW-1:0]                  settle_q;
  logic                                        lock_good_q;  // lock held through the settle count
  logic                                        lock_seen_q;
  logic                                        active_pll;
  logic                                        lock;
  logic                                        lock_abort;

  assign active_pll = Pair ? sel_q : 1'b0;
  assign lock_abort = ~lock_good_q | ~lock_seen_q;

  if (Pair) begin : g_pair_lock
    assign lock = pll_lock_i[target_pll_q];
  end else begin : g_single_lock
    logic unused_pair;
    assign lock        = pll_lock_i[0];
    assign unused_pair = relocking_q[1];
  end

  function automatic logic pll_index();
    if (!Pair) return 1'b0;
    return in_place_i ? sel_q : ~sel_q;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_cfg_q <= '0;
      target_lo_q  <= '0;
      target_hi_q  <= '0;
      old_cfg_q    <= '0;
      old_lo_q     <= '0;
      old_hi_q     <= '0;
    end else begin
      if (step_begin_i) begin
        target_cfg_q <= start_cfg_i;
        target_lo_q  <= start_lo_i;
        target_hi_q  <= start_hi_i;
      end
      if (step_begin_i || off_begin_i) begin
        old_cfg_q <= cfg_q[active_pll];
        old_lo_q  <= lo_q[active_pll];
        old_hi_q  <= hi_q[active_pll];
      end
      if (restore_i) begin
        target_cfg_q <= old_cfg_q;
        target_lo_q  <= old_lo_q;
        target_hi_q  <= old_hi_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q        <= 1'b0;
      target_pll_q <= 1'b0;
      en_q         <= '0;
      cfg_q        <= '0;
      relocking_q  <= '0;
      lo_q         <= '0;
      hi_q         <= '0;
      settle_q     <= '0;
      lock_good_q  <= 1'b0;
      lock_seen_q  <= 1'b0;
    end else begin
      unique case (state_i)
        DvfsPllOff: begin
          en_q[0] <= 1'b0;
        end

        DvfsPllCfg: begin
          target_pll_q             <= pll_index();
          cfg_q[pll_index()]       <= target_cfg_q;
          lo_q[pll_index()]        <= target_lo_q;
          hi_q[pll_index()]        <= target_hi_q;
          relocking_q[pll_index()] <= 1'b1;
          lock_seen_q              <= 1'b0;
          lock_good_q              <= 1'b0;
        end

        DvfsPllLock: begin
          en_q[target_pll_q] <= 1'b1;
          settle_q           <= '0;
          if (lock) lock_seen_q <= 1'b1;
        end

        DvfsPllSettle: begin
          settle_q    <= settle_q + 1'b1;
          lock_good_q <= lock;
        end

        // A failed lock drops the new PLL, and a relock in place leaves the select as it is
        DvfsSwitch: begin
          relocking_q[target_pll_q] <= 1'b0;
          if (lock_abort) en_q[target_pll_q] <= 1'b0;
          else if (!off_exit_i && Pair && !in_place_i) sel_q <= ~sel_q;
        end

        DvfsMove: begin
          if (move_back_i) sel_q <= ~sel_q;
        end

        DvfsOldOff: begin
          en_q[~sel_q] <= 1'b0;
        end

        DvfsOffPll: begin
          en_q        <= '0;
          relocking_q <= '0;
        end

        default: ;
      endcase
    end
  end

  // OUTPUTS
  assign lock_o          = lock;
  assign lock_seen_o     = lock_seen_q;
  assign lock_abort_o    = lock_abort;
  assign settled_o       = settle_q == SettleLast;
  assign active_down_o   = ~en_q[active_pll];
  assign relock_needed_o = ~en_q[active_pll] | (target_cfg_q != cfg_q[active_pll]);
  assign target_cfg_o    = target_cfg_q;
  assign pll_sel_o       = sel_q;

  for (genvar p = 0; p < NumPlls; p++) begin : g_pll
    assign pll_en_o[p]   = en_q[p];
    assign pll_cfg_o[p]  = cfg_q[p];
    assign pll_mask_o[p] = ~en_q[p] | relocking_q[p];
    assign pll_lo_o[p]   = lo_q[p];
    assign pll_hi_o[p]   = hi_q[p];
  end

  // ASSERTIONS
  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_ASSERT(Pll0CfgHeld_A, pll_en_o[0] |-> $stable(pll_cfg_o[0]), clk_i, rst_ni)
  `SHP_ASSERT(Pll0CfgBeforeEnable_A, $rose(pll_en_o[0]) |-> $stable(pll_cfg_o[0]), clk_i, rst_ni)
  `SHP_ASSERT(GoodLockWasSeen_A, lock_good_q |-> lock_seen_q, clk_i, rst_ni)
  `SHP_ASSERT(EnableOnlyRelocking_A, state_i == DvfsPllLock |-> relocking_q[target_pll_q], clk_i,
              rst_ni)
  `SHP_ASSERT(OneRecordEvent_A, $onehot0({step_begin_i, off_begin_i, restore_i}), clk_i, rst_ni)
  `SHP_ASSERT(OffPllsDisabled_A, state_i == DvfsOff |-> pll_en_o == '0, clk_i, rst_ni)
  `SHP_ASSERT_KNOWN(PllKnown_A, {pll_en_o, pll_cfg_o, pll_sel_o}, clk_i, rst_ni)

  if (Pair) begin : g_pair_assert
    `SHP_ASSERT(Pll1CfgHeld_A, pll_en_o[1] |-> $stable(pll_cfg_o[1]), clk_i, rst_ni)
    `SHP_ASSERT(Pll1CfgBeforeEnable_A, $rose(pll_en_o[1]) |-> $stable(pll_cfg_o[1]), clk_i, rst_ni)
    `SHP_ASSERT(FlipOntoLockedPll_A,
                $changed(pll_sel_o) |-> pll_en_o[pll_sel_o] && pll_lock_i[pll_sel_o], clk_i, rst_ni)
    `SHP_COVER(Flip_C, $changed(pll_sel_o), clk_i, rst_ni)
  end

endmodule
