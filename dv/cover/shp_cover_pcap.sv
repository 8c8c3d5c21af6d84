// Cover points of power capping, taken at the ports of shp_pcap: levels, releases, errors and unjudged windows.
`include "shp_assert.svh"

module shp_cover_pcap
  import shp_pkg::*;
(
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input pcap_cfg_t                             cfg_i,
    input pcap_stat_t                            stat_i,
    input pd_state_e [NUM_DOMAINS-1:0]           pd_state_i,
    input dom_vec_t                              clk_running_i,
    input cl_vec_t                               rst_released_i,
    input logic                                  compute_busy_i,
    input logic                                  throttle_i,
    input cl_vec_t                               stretch_i,
    input cl_vec_t                               act_req_i,
    input cl_vec_t                               act_ack_i,
    input cap_level_vec_t                        cap_level_i
);

  // The ack is synchronized here as in the unit, so an answer is seen where it is captured
  cl_vec_t        ack_meta_q;
  cl_vec_t        ack_sync_q;
  cl_vec_t        ack_seen_q;
  cl_vec_t        req_q;
  cap_level_vec_t level_q;
  cl_vec_t        en_q;

  // WINDOW FLAGS
  // Accumulated from one request edge to the next, and kept for the answer of the later one
  cl_vec_t        not_normal_q;
  cl_vec_t        stopped_q;
  cl_vec_t        busy_q;
  cl_vec_t        moved_q;
  cl_vec_t        tainted_q;
  cl_vec_t        skipped_q;
  cl_vec_t        en_off_q;
  logic [NUM_CLUSTERS-1:0][1:0] rises_q;   // request edges since EN was set, up to 2
  cl_vec_t        win_not_normal_q;
  cl_vec_t        win_stopped_q;
  cl_vec_t        win_busy_q;
  cl_vec_t        win_moved_q;
  cl_vec_t        win_tainted_q;
  cl_vec_t        win_skipped_q;
  cl_vec_t        win_first_q;

  cl_vec_t        req_rise;
  cl_vec_t        answer;
  cl_vec_t        normal;
  cl_vec_t        running;
  cl_vec_t        overrun;
  cl_vec_t        timeout;
  cl_vec_t        ceiling;

  always_comb begin
    for (int n = 0; n < NUM_CLUSTERS; n++) begin
      req_rise[n] = act_req_i[n] && !req_q[n];
      answer[n]   = ack_sync_q[n] && !ack_seen_q[n];
      normal[n]   = pd_state_i[D_CL0 + n] == PD_NORMAL;
      running[n]  = clk_running_i[D_CL0 + n] && rst_released_i[n];
      overrun[n]  = stat_i.err_evt[n].overrun;
      timeout[n]  = stat_i.err_evt[n].timeout;
      ceiling[n]  = stat_i.err_evt[n].ceiling;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_meta_q       <= '0;
      ack_sync_q       <= '0;
      ack_seen_q       <= '0;
      req_q            <= '0;
      level_q          <= '0;
      en_q             <= '0;
      not_normal_q     <= '0;
      stopped_q        <= '0;
      busy_q           <= '0;
      moved_q          <= '0;
      tainted_q        <= '0;
      skipped_q        <= '0;
      en_off_q         <= '0;
      rises_q          <= '0;
      win_not_normal_q <= '0;
      win_stopped_q    <= '0;
      win_busy_q       <= '0;
      win_moved_q      <= '0;
      win_tainted_q    <= '0;
      win_skipped_q    <= '0;
      win_first_q      <= '0;
    end else begin
      ack_meta_q <= act_ack_i;
      ack_sync_q <= ack_meta_q;
      ack_seen_q <= ack_sync_q;
      req_q      <= act_req_i;
      level_q    <= cap_level_i;
      en_q       <= cfg_i.en;
      for (int n = 0; n < NUM_CLUSTERS; n++) begin
        if (req_rise[n]) begin
          win_not_normal_q[n] <= not_normal_q[n];
          win_stopped_q[n]    <= stopped_q[n];
          win_busy_q[n]       <= busy_q[n];
          win_moved_q[n]      <= moved_q[n];
          win_tainted_q[n]    <= tainted_q[n];
          win_skipped_q[n]    <= skipped_q[n];
          win_first_q[n]      <= rises_q[n] == 2'd0;
          not_normal_q[n]     <= 1'b0;
          stopped_q[n]        <= 1'b0;
          busy_q[n]           <= compute_busy_i;
          moved_q[n]          <= 1'b0;
          tainted_q[n]        <= throttle_i || stretch_i[n];
          skipped_q[n]        <= 1'b0;
          if (rises_q[n] != 2'd2) rises_q[n] <= rises_q[n] + 2'd1;
        end else begin
          not_normal_q[n] <= not_normal_q[n] || !normal[n];
          stopped_q[n]    <= stopped_q[n] || !running[n];
          busy_q[n]       <= busy_q[n] || compute_busy_i;
          moved_q[n]      <= moved_q[n] || cap_level_i[n] != level_q[n];
          tainted_q[n]    <= tainted_q[n] || throttle_i || stretch_i[n];
          skipped_q[n]    <= skipped_q[n] || overrun[n];
        end
        if (!cfg_i.en[n] || !normal[n] || !running[n]) rises_q[n] <= 2'd0;
        en_off_q[n] <= !cfg_i.en[n];
      end
    end
  end

  // Level steps of any cluster
  logic [7:0] entered;
  logic [7:0] left;
  logic       released;
  logic       ramped;
  logic       dropped;

  always_comb begin
    entered  = '0;
    left     = '0;
    released = 1'b0;
    ramped   = 1'b0;
    dropped  = 1'b0;
    for (int n = 0; n < NUM_CLUSTERS; n++) begin
      if (cap_level_i[n] != level_q[n]) begin
        entered[cap_level_i[n]] = 1'b1;
        left[level_q[n]]        = 1'b1;
        if (cap_level_i[n] + 1 == level_q[n] && en_q[n]) released = 1'b1;
        if (cap_level_i[n] + 1 == level_q[n] && !en_q[n]) ramped = 1'b1;
        if (cap_level_i[n] == '0 && level_q[n] > 1) dropped = 1'b1;
      end
    end
  end

  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)

  // LEVELS
  `SHP_COVER(Level0Entered_C, entered[0], clk_i, rst_ni)
  `SHP_COVER(Level1Entered_C, entered[1], clk_i, rst_ni)
  `SHP_COVER(Level2Entered_C, entered[2], clk_i, rst_ni)
  `SHP_COVER(Level3Entered_C, entered[3], clk_i, rst_ni)
  `SHP_COVER(Level4Entered_C, entered[4], clk_i, rst_ni)
  `SHP_COVER(Level5Entered_C, entered[5], clk_i, rst_ni)
  `SHP_COVER(Level6Entered_C, entered[6], clk_i, rst_ni)
  `SHP_COVER(Level7Entered_C, entered[7], clk_i, rst_ni)
  `SHP_COVER(Level0Left_C, left[0], clk_i, rst_ni)
  `SHP_COVER(Level1Left_C, left[1], clk_i, rst_ni)
  `SHP_COVER(Level2Left_C, left[2], clk_i, rst_ni)
  `SHP_COVER(Level3Left_C, left[3], clk_i, rst_ni)
  `SHP_COVER(Level4Left_C, left[4], clk_i, rst_ni)
  `SHP_COVER(Level5Left_C, left[5], clk_i, rst_ni)
  `SHP_COVER(Level6Left_C, left[6], clk_i, rst_ni)
  `SHP_COVER(Level7Left_C, left[7], clk_i, rst_ni)
  `SHP_COVER(Release_C, released, clk_i, rst_ni)
  `SHP_COVER(EnClearStep_C, ramped, clk_i, rst_ni)
  `SHP_COVER(DropToZero_C, dropped, clk_i, rst_ni)

  // ERRORS
  `SHP_COVER(Ceiling_C, |ceiling, clk_i, rst_ni)
  `SHP_COVER(Overrun_C, |overrun, clk_i, rst_ni)
  `SHP_COVER(Timeout_C, |timeout, clk_i, rst_ni)

  // ANSWERS NOT JUDGED, BY REASON
  `SHP_COVER(NotJudgedFirst_C, |(answer & win_first_q), clk_i, rst_ni)
  `SHP_COVER(NotJudgedSkipped_C, |(answer & win_skipped_q), clk_i, rst_ni)
  `SHP_COVER(NotJudgedNotNormal_C, |(answer & (win_not_normal_q | not_normal_q)), clk_i, rst_ni)
  `SHP_COVER(NotJudgedStopped_C, |(answer & (win_stopped_q | stopped_q)), clk_i, rst_ni)
  `SHP_COVER(NotJudgedComputeBusy_C, |(answer & (win_busy_q | busy_q)), clk_i, rst_ni)
  `SHP_COVER(NotJudgedLevelMoved_C, |(answer & (win_moved_q | moved_q)), clk_i, rst_ni)
  `SHP_COVER(NotJudgedEnClear_C, |(answer & en_off_q), clk_i, rst_ni)
  `SHP_COVER(TaintedWindow_C, |(answer & (win_tainted_q | tainted_q)), clk_i, rst_ni)

endmodule
