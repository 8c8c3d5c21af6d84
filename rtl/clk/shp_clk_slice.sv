// One generated clock: target choice, glitch-free mux, divider and gate.
`include "shp_assert.svh"

module shp_clk_slice
  import shp_pkg::*;
#(
  parameter int unsigned Index     = 0,
  parameter int unsigned RefFirst  = 32,
  parameter int unsigned RefSecond = 64,
  parameter int unsigned RoFirst   = 256,
  parameter int unsigned RoSecond  = 512,
  parameter int unsigned WatchLimit = 32   // sequencer cycles for a round trip through a source
) (
  input  logic        [    NUM_SRCS-1:0] src_clk_i,          // pre-divided RO, REF, PLL0..3
  input  logic        [    NUM_SRCS-1:0] src_rst_ni,         // aon reset released in each source
  input  logic                           aon_rst_ni,
  input  logic                           sys_clk_i,
  input  logic                           sys_rst_ni,         // aon reset released in sys_clk
  input  logic                           seq_clk_i,          // sequencer clock when self-clocked
  input  logic                           seq_rst_ni,         // aon reset released in seq_clk
  input  logic                           core_rst_ni,
  // SETTINGS AND OVERRIDES, SYS_CLK
  input  logic                           cfg_we_i,
  input  clk_src_e                       cfg_src_i,
  input  logic        [       DIV_W-1:0] cfg_div_i,
  input  logic        [       DIV_W-1:0] failover_div_i,
  input  logic                           cold_i,
  input  logic        [    NUM_SRCS-1:0] src_fail_i,
  input  logic                           gen_fail_i,
  input  logic                           park_i,
  input  logic                           compute_pll_sel_i,
  // GATE
  input  logic                           stop_req_i,
  input  logic                           stop_arm_i,
  input  logic                           qacceptn_i,
  input  logic                           throttle_i,
  // DROOP AND CAP, COMPUTE SLICES ONLY
  input  logic                           droop_i,            // asynchronous
  input  logic                           droop_en_i,         // sys_clk, static
  input  logic        [DROOP_HOLD_W-1:0] droop_hold_i,       // sys_clk, static
  input  logic        [DROOP_STEP_W-1:0] droop_step_i,       // sys_clk, static
  input  logic        [PCAP_LEVEL_W-1:0] cap_level_i,        // sys_clk, quasi-static
  output logic                           stretch_o,          // sys_clk
  // STATUS, SYS_CLK
  output slice_stat_t                    stat_o,
  output logic                           mon_mask_o,
  output logic                           gated_o,
  output logic                           at_boot_o,
  output logic                           slice_clk_o,        // mux output, before the divider
  output logic                           rst_safe_o,         // slice_clk_o domain
  output logic                           clk_o
);

  localparam bit Gateable = CLK_DOMAIN[Index] != DOM_IDX_W'(D_AON);
  localparam bit IsCompute = CLK_RAIL[Index] == RAIL_COMPUTE;
  localparam bit SelfClocked = Index == C_SYS;

  typedef logic [NUM_SRCS-1:0] src_vec_t;

  // SETTING
  clk_src_e             cfg_src_q;
  logic     [DIV_W-1:0] cfg_div_q;
  logic                 cfg_toggle_q;  // flips on every write taken

  always_ff @(posedge sys_clk_i or negedge sys_rst_ni) begin
    if (!sys_rst_ni) begin
      cfg_src_q    <= SRC_RO;
      cfg_div_q    <= DIV_W'(1);
      cfg_toggle_q <= 1'b0;
    end else if (cold_i) begin
      cfg_src_q <= SRC_RO;
      cfg_div_q <= DIV_W'(1);
    end else if (cfg_we_i && cfg_src_i <= SRC_PLL3 && cfg_div_i != '0
                 && cfg_div_i <= DIV_W'(64)) begin
      cfg_src_q    <= cfg_src_i;
      cfg_div_q    <= cfg_div_i;
      cfg_toggle_q <= ~cfg_toggle_q;
    end
  end

  // TARGET
  clk_src_e             resolved_src;
  clk_src_e             base_src;
  clk_src_e             fail_src;
  clk_src_e             tgt_src;
  logic     [DIV_W-1:0] fail_div;
  logic     [DIV_W-1:0] tgt_div;
  logic                 use_park;
  logic                 failover;
  logic     [      7:0] fail_by_code;  // every code of the source field

  always_comb begin
    resolved_src = cfg_src_q;
    if (IsCompute && (cfg_src_q == SRC_PLL0 || cfg_src_q == SRC_PLL1)) begin
      resolved_src = compute_pll_sel_i ? SRC_PLL1 : SRC_PLL0;
    end
  end

  assign use_park     = park_i && !cold_i;
  assign base_src     = use_park ? SRC_REF : resolved_src;
  assign fail_by_code = {{(8 - NUM_SRCS) {1'b0}}, src_fail_i};
  assign failover     = fail_by_code[base_src] || gen_fail_i;
  assign fail_src     = src_fail_i[SRC_RO] ? SRC_REF : SRC_RO;
  assign tgt_src      = failover ? fail_src : base_src;

  always_comb begin
    fail_div = failover_div_i;
    if (failover_div_i == '0) begin
      fail_div = DIV_W'(1);
    end else if (failover_div_i > DIV_W'(64)) begin
      fail_div = DIV_W'(64);
    end
  end

  assign tgt_div = failover ? fail_div : cfg_div_q;

  src_vec_t             tgt_leg_q;
  clk_src_e             tgt_src_q;
  logic     [DIV_W-1:0] tgt_div_q;
  logic                 tgt_fail_q;
  logic                 tgt_park_q;

  always_ff @(posedge sys_clk_i or negedge sys_rst_ni) begin
    if (!sys_rst_ni) begin
      tgt_leg_q  <= src_vec_t'(1) << SRC_RO;
      tgt_src_q  <= SRC_RO;
      tgt_div_q  <= DIV_W'(1);
      tgt_fail_q <= 1'b0;
      tgt_park_q <= 1'b0;
    end else begin
      tgt_leg_q  <= src_vec_t'(1) << tgt_src;
      tgt_src_q  <= tgt_src;
      tgt_div_q  <= tgt_div;
      tgt_fail_q <= failover;
      tgt_park_q <= use_park && !failover;
    end
  end

  // SEQUENCER CLOCK
  // SYS drives sys_clk, so its sequencer, its timer results and its stopped-source watch run
  // on a clock that does not depend on SYS's source. The target crosses to it by handshake.
  logic             ctl_clk;
  logic             ctl_rst_n;
  src_vec_t         ctl_tgt;
  src_vec_t         ctl_src_fail;
  logic [DIV_W-1:0] run_div;
  src_vec_t         req;
  logic             switch_busy;
  logic [DIV_W-1:0] send_div_q;        // held until echoed
  logic             send_tag_q;
  logic [DIV_W-1:0] echo_div;
  logic             echo_tag;
  logic [DIV_W-1:0] echo_div_prev_q;
  logic             echo_tag_prev_q;
  logic             echo_match;
  logic             div_pending;       // run_div not yet echoed
  logic [DIV_W-1:0] div_run;           // divider clock from here on
  logic             div_tag_run;
  logic             div_gated;
  src_vec_t         hold_tgt;          // the target after the switch hold
  logic             hold_busy;
  logic             hush;
  logic             hush_ack;
  logic             stretch_run;

  src_vec_t         stat_req;          // sys_clk from here on
  logic             stat_switch_busy;
  logic             stat_fail;
  logic             stat_park;
  logic [DIV_W-1:0] stat_run_div;
  logic             stat_div_busy;

  if (SelfClocked) begin : g_self
    localparam int unsigned WordW = 3 + 2 * DIV_W + 1;  // source, divider, failover divider
    localparam int unsigned BackW = NUM_SRCS + 4;

    localparam logic [WordW-1:0] BootWord = {SRC_RO, DIV_W'(1), FAILOVER_DIV_RESET, 1'b0};
    localparam logic [BackW-1:0] BootBack = {src_vec_t'(1) << SRC_RO, 4'b0000};

    logic     [WordW-1:0] tgt_word;
    logic     [WordW-1:0] sent_q;
    logic                 seq_q;
    logic                 flight_q;
    logic                 send_done;
    logic                 unused_rsp;
    logic     [  WordW:0] dst_data;
    logic                 dst_valid;

    logic     [WordW-1:0] word_q;
    logic                 word_seq_q;
    clk_src_e             word_src;
    logic     [DIV_W-1:0] word_div;
    logic     [DIV_W-1:0] word_fail_div;
    logic                 unused_word_toggle;

    src_vec_t             dead;
    logic     [      7:0] dead_by_code;  // every code of the source field
    clk_src_e             local_src;
    logic                 local_fail_q;
    logic                 fail_applied_q;
    src_vec_t             ctl_tgt_q;
    logic     [DIV_W-1:0] ctl_div_q;
    logic                 echo_q;

    logic     [BackW-1:0] back_q;
    logic     [BackW-1:0] back_sync;
    logic     [BackW-1:0] back_prev_q;
    logic     [BackW-1:0] back_stable_q;
    logic                 back_busy;
    logic                 back_div_pending;
    logic                 back_fail;
    logic                 back_echo;
    logic                 pending;

    logic unused_tgt_leg;

    assign ctl_clk        = seq_clk_i;
    assign ctl_rst_n      = seq_rst_ni;
    assign unused_tgt_leg = ^tgt_leg_q;

    // TARGET INTO THE SEQUENCER CLOCK
    assign tgt_word = {tgt_src_q, tgt_div_q, fail_div, cfg_toggle_q};

    always_ff @(posedge sys_clk_i or negedge sys_rst_ni) begin
      if (!sys_rst_ni) begin
        sent_q   <= BootWord;
        seq_q    <= 1'b0;
        flight_q <= 1'b0;
      end else if (!flight_q && tgt_word != sent_q) begin
        sent_q   <= tgt_word;
        seq_q    <= ~seq_q;
        flight_q <= 1'b1;
      end else if (send_done) begin
        flight_q <= 1'b0;
      end
    end

    shp_cdc_handshake #(
      .ReqWidth(WordW + 1),
      .RspWidth(1)
    ) u_tgt_cdc (
      .src_clk_i  (sys_clk_i),
      .src_rst_ni (sys_rst_ni),
      .src_valid_i(flight_q),
      .src_data_i ({sent_q, seq_q}),
      .src_done_o (send_done),
      .src_rsp_o  (unused_rsp),
      .dst_clk_i  (ctl_clk),
      .dst_rst_ni (ctl_rst_n),
      .dst_valid_o(dst_valid),
      .dst_data_o (dst_data),
      .dst_ready_i(dst_valid),
      .dst_rsp_i  (1'b0)
    );

    always_ff @(posedge ctl_clk or negedge ctl_rst_n) begin
      if (!ctl_rst_n) begin
        word_q     <= BootWord;
        word_seq_q <= 1'b0;
      end else if (dst_valid) begin
        word_q     <= dst_data[WordW:1];
        word_seq_q <= dst_data[0];
      end
    end

    assign {word_src, word_div, word_fail_div, unused_word_toggle} = word_q;

    // STOPPED SOURCES
    for (genvar s = 0; s < NUM_SRCS; s++) begin : g_watch
      if (rail_owns_src(rail_e'(CLK_RAIL[Index]), clk_src_e'(s))) begin : g_own
        shp_clk_watch #(
          .Limit(WatchLimit)
        ) u_watch (
          .clk_i         (ctl_clk),
          .rst_ni        (ctl_rst_n),
          .watched_clk_i (src_clk_i[s]),
          .watched_rst_ni(src_rst_ni[s]),
          .stale_o       (dead[s])
        );
      end else begin : g_other
        assign dead[s] = 1'b0;
      end
    end

    // LOCAL FAILOVER
    // Held until the next target arrives, like a failover from the monitors.
    assign dead_by_code = {{(8 - NUM_SRCS) {1'b0}}, dead};
    assign local_src    = dead[SRC_RO] ? SRC_REF : SRC_RO;

    always_ff @(posedge ctl_clk or negedge ctl_rst_n) begin
      if (!ctl_rst_n) begin
        local_fail_q <= 1'b0;
      end else if (dst_valid) begin
        local_fail_q <= 1'b0;
      end else if (dead_by_code[word_src]) begin
        local_fail_q <= 1'b1;
      end
    end

    always_ff @(posedge ctl_clk or negedge ctl_rst_n) begin
      if (!ctl_rst_n) begin
        ctl_tgt_q      <= src_vec_t'(1) << SRC_RO;
        ctl_div_q      <= DIV_W'(1);
        fail_applied_q <= 1'b0;
        echo_q         <= 1'b0;
      end else begin
        ctl_tgt_q      <= src_vec_t'(1) << (local_fail_q ? local_src : word_src);
        ctl_div_q      <= local_fail_q ? word_fail_div : word_div;
        fail_applied_q <= local_fail_q;
        echo_q         <= word_seq_q;
      end
    end

    assign ctl_tgt      = ctl_tgt_q;
    assign ctl_src_fail = dead;
    assign run_div      = ctl_div_q;

    // STATUS INTO SYS_CLK
    // The status is taken once it reads the same on two cycles, so a crossing seen half old
    // and half new is never used.
    always_ff @(posedge ctl_clk or negedge ctl_rst_n) begin
      if (!ctl_rst_n) begin
        back_q <= BootBack;
      end else begin
        back_q <= {req, switch_busy, div_pending, fail_applied_q, echo_q};
      end
    end

    shp_sync_2ff #(
      .Width     (BackW),
      .ResetValue(BootBack)
    ) u_back_sync (
      .clk_i (sys_clk_i),
      .rst_ni(sys_rst_ni),
      .d_i   (back_q),
      .q_o   (back_sync)
    );

    always_ff @(posedge sys_clk_i or negedge sys_rst_ni) begin
      if (!sys_rst_ni) begin
        back_prev_q   <= BootBack;
        back_stable_q <= BootBack;
      end else begin
        back_prev_q <= back_sync;
        if (back_sync == back_prev_q) begin
          back_stable_q <= back_sync;
        end
      end
    end

    assign {stat_req, back_busy, back_div_pending, back_fail, back_echo} = back_stable_q;

    assign pending          = flight_q || (tgt_word != sent_q) || (back_echo != seq_q);
    assign stat_switch_busy = back_busy || pending;
    assign stat_fail        = tgt_fail_q || back_fail;
    assign stat_park        = tgt_park_q && !back_fail;

    // The sequencer runs on its own clock, so the status takes the running value through a
    // synchronizer of its own and stays busy until that copy has settled on the target.
    logic [DIV_W-1:0] run_sync;
    logic [DIV_W-1:0] run_prev_q;
    logic [DIV_W-1:0] stat_div;

    shp_sync_2ff #(
      .Width     (DIV_W),
      .ResetValue(DIV_W'(1))
    ) u_run_sync (
      .clk_i (sys_clk_i),
      .rst_ni(sys_rst_ni),
      .d_i   (div_run),
      .q_o   (run_sync)
    );

    always_ff @(posedge sys_clk_i or negedge sys_rst_ni) begin
      if (!sys_rst_ni) begin
        run_prev_q <= DIV_W'(1);
      end else begin
        run_prev_q <= run_sync;
      end
    end

    assign stat_div      = back_fail ? fail_div : tgt_div_q;
    assign stat_run_div  = run_prev_q;
    assign stat_div_busy = back_div_pending || (run_sync != run_prev_q)
                         || (run_prev_q != stat_div);

  end else begin : g_sys
    logic unused_seq;

    assign ctl_clk          = sys_clk_i;
    assign ctl_rst_n        = sys_rst_ni;
    assign ctl_tgt          = tgt_leg_q;
    assign ctl_src_fail     = src_fail_i;
    assign run_div          = tgt_div_q;
    assign stat_req         = req;
    assign stat_switch_busy = switch_busy;
    assign stat_fail        = tgt_fail_q;
    assign stat_park        = tgt_park_q;
    assign stat_run_div     = echo_div_prev_q;
    assign stat_div_busy    = div_pending;
    assign unused_seq       = seq_clk_i ^ seq_rst_ni ^ cfg_toggle_q;
  end

  // SWITCH HOLD
  // A COMPUTE slice may remove edges, and a removal beside a switch would lengthen the switch
  // gap. Its new target therefore waits until the divider acknowledges that it removes none.
  if (IsCompute) begin : g_hold
    shp_clk_switch_hold #(
      .NumSrc (NUM_SRCS),
      .BootIdx(32'(SRC_RO))
    ) u_hold (
      .clk_i   (ctl_clk),
      .rst_ni  (ctl_rst_n),
      .tgt_i   (ctl_tgt),
      .urgent_i(tgt_fail_q),
      .busy_i  (switch_busy),
      .tgt_o   (hold_tgt),
      .hush_o  (hush),
      .ack_i   (hush_ack),
      .busy_o  (hold_busy)
    );
  end else begin : g_no_hold
    logic unused_hush_ack;

    assign hold_tgt        = ctl_tgt;
    assign hush            = 1'b0;
    assign hold_busy       = 1'b0;
    assign unused_hush_ack = hush_ack;
  end

  // SEQUENCER AND TIMERS
  src_vec_t       up_raw;
  src_vec_t       on_raw;
  src_vec_t       up_sync;
  src_vec_t       on_sync;
  src_vec_t       clear;
  src_vec_t       kill;
  logic           ref_start;
  logic           ro_start;
  logic     [2:0] ref_timer;
  logic     [2:0] ro_timer;
  logic     [2:0] ref_timer_sync;
  logic     [2:0] ro_timer_sync;

  shp_sync_2ff #(
    .Width(2 * NUM_SRCS)
  ) u_leg_sync (
    .clk_i (ctl_clk),
    .rst_ni(ctl_rst_n),
    .d_i   ({up_raw, on_raw}),
    .q_o   ({up_sync, on_sync})
  );

  shp_clk_timer #(
    .First (RefFirst),
    .Second(RefSecond)
  ) u_ref_timer (
    .clk_i    (src_clk_i[SRC_REF]),
    .rst_ni   (src_rst_ni[SRC_REF]),
    .start_i  (ref_start),
    .running_o(ref_timer[0]),
    .first_o  (ref_timer[1]),
    .second_o (ref_timer[2])
  );

  shp_clk_timer #(
    .First (RoFirst),
    .Second(RoSecond)
  ) u_ro_timer (
    .clk_i    (src_clk_i[SRC_RO]),
    .rst_ni   (src_rst_ni[SRC_RO]),
    .start_i  (ro_start),
    .running_o(ro_timer[0]),
    .first_o  (ro_timer[1]),
    .second_o (ro_timer[2])
  );

  shp_sync_2ff #(
    .Width(6)
  ) u_timer_sync (
    .clk_i (ctl_clk),
    .rst_ni(ctl_rst_n),
    .d_i   ({ro_timer, ref_timer}),
    .q_o   ({ro_timer_sync, ref_timer_sync})
  );

  shp_clk_switch_ctl #(
    .NumSrc (NUM_SRCS),
    .RefIdx (32'(SRC_REF)),
    .BootIdx(32'(SRC_RO))
  ) u_ctl (
    .clk_i      (ctl_clk),
    .rst_ni     (ctl_rst_n),
    .tgt_i      (hold_tgt),
    .up_i       (up_sync),
    .on_i       (on_sync),
    .src_fail_i (ctl_src_fail),
    .ref_timer_i(ref_timer_sync),
    .ro_timer_i (ro_timer_sync),
    .ref_start_o(ref_start),
    .ro_start_o (ro_start),
    .req_o      (req),
    .clear_o    (clear),
    .kill_o     (kill),
    .busy_o     (switch_busy)
  );

  // MUX
  logic mux_clk;

  shp_clk_glitchfree_mux #(
    .NumSrc(NUM_SRCS)
  ) u_mux (
    .src_clk_i (src_clk_i),
    .src_rst_ni(src_rst_ni),
    .req_i     (req),
    .clear_i   (clear),
    .kill_i    (kill),
    .up_o      (up_raw),
    .on_o      (on_raw),
    .clk_o     (mux_clk)
  );

  // DIVIDER AND GATE
  logic             mux_rst_n;

  shp_rst_sync u_mux_rst (
    .clk_i (mux_clk),
    .rst_ni(aon_rst_ni),
    .rst_no(mux_rst_n)
  );

  shp_clk_div #(
    .Gateable (Gateable),
    .Throttled(IsCompute)
  ) u_div (
    .clk_i       (mux_clk),
    .rst_ni      (mux_rst_n),
    .div_i       (send_div_q),
    .div_tag_i   (send_tag_q),
    .div_o       (div_run),
    .div_tag_o   (div_tag_run),
    .stop_req_i  (stop_req_i),
    .stop_arm_i  (stop_arm_i),
    .qacceptn_i  (qacceptn_i),
    .throttle_i  (throttle_i),
    .droop_i     (droop_i),
    .droop_en_i  (droop_en_i),
    .droop_hold_i(droop_hold_i),
    .droop_step_i(droop_step_i),
    .cap_level_i (cap_level_i),
    .hush_i      (hush),
    .hush_ack_o  (hush_ack),
    .stretch_o   (stretch_run),
    .gated_o     (div_gated),
    .rst_safe_o  (rst_safe_o),
    .clk_o       (clk_o)
  );

  assign slice_clk_o = mux_clk;

  // DIVIDER HANDSHAKE
  // A new value goes out with its tag flipped and is held until the divider echoes that tag
  // with the value it took. An echo therefore always names the newest value sent, at any ratio
  // of the two clocks, and a target that moves away and back cannot be read as settled while
  // the divider still runs the value in between.
  shp_sync_2ff #(
    .Width     (DIV_W + 1),
    .ResetValue({DIV_W'(1), 1'b0})
  ) u_echo_sync (
    .clk_i (ctl_clk),
    .rst_ni(ctl_rst_n),
    .d_i   ({div_run, div_tag_run}),
    .q_o   ({echo_div, echo_tag})
  );

  // The echo counts only once it reads the same on two cycles, so a sample that caught it half
  // old and half new is never taken for a match.
  assign echo_match  = (echo_div == echo_div_prev_q) && (echo_tag == echo_tag_prev_q)
                     && (echo_div == send_div_q) && (echo_tag == send_tag_q);
  assign div_pending = !echo_match || (run_div != send_div_q);

  always_ff @(posedge ctl_clk or negedge ctl_rst_n) begin
    if (!ctl_rst_n) begin
      echo_div_prev_q <= DIV_W'(1);
      echo_tag_prev_q <= 1'b0;
      send_div_q      <= DIV_W'(1);
      send_tag_q      <= 1'b0;
    end else begin
      echo_div_prev_q <= echo_div;
      echo_tag_prev_q <= echo_tag;
      if (echo_match && run_div != send_div_q) begin
        send_div_q <= run_div;
        send_tag_q <= ~send_tag_q;
      end
    end
  end

  // GATED FLAG INTO SYS_CLK
  logic gated_sync;

  shp_sync_2ff #(
    .ResetValue(Gateable)
  ) u_gated_sync (
    .clk_i (sys_clk_i),
    .rst_ni(sys_rst_ni),
    .d_i   (div_gated),
    .q_o   (gated_sync)
  );

  // STRETCH FLAG INTO SYS_CLK
  if (IsCompute) begin : g_stretch
    shp_sync_2ff u_stretch_sync (
      .clk_i (sys_clk_i),
      .rst_ni(sys_rst_ni),
      .d_i   (stretch_run),
      .q_o   (stretch_o)
    );
  end else begin : g_no_stretch
    logic unused_stretch;

    assign unused_stretch = stretch_run;
    assign stretch_o      = 1'b0;
  end

  // STATUS
  clk_src_e cur_src;
  logic     busy;

  always_comb begin
    cur_src = SRC_RO;
    for (int unsigned s = 0; s < NUM_SRCS; s++) begin
      if (stat_req[s]) begin
        cur_src = clk_src_e'(s);
      end
    end
  end

  assign busy = stat_switch_busy || stat_div_busy || hold_busy;

  slice_stat_t stat_q;
  logic        mon_mask_q;
  logic        at_boot_q;

  always_ff @(posedge sys_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      stat_q <= '{
        src: SRC_RO,
        div: DIV_W'(1),
        busy: 1'b0,
        failover: 1'b0,
        parked: 1'b0,
        gated: Gateable
      };
      mon_mask_q <= 1'b1;
      at_boot_q <= 1'b0;
    end else begin
      stat_q.src <= cur_src;
      stat_q.div <= stat_run_div;
      stat_q.busy <= busy;
      stat_q.failover <= stat_fail;
      stat_q.parked <= stat_park;
      stat_q.gated <= gated_sync;
      mon_mask_q <= busy || stat_fail || stat_park || gated_sync || (IsCompute && throttle_i);
      at_boot_q       <= !busy && !stat_fail && cur_src == SRC_RO && tgt_src_q == SRC_RO
                         && tgt_div_q == DIV_W'(1);
    end
  end

  // The domain handshakes take the gated flag straight from its synchronizer, a cycle ahead of
  // the status register.
  assign stat_o     = stat_q;
  assign mon_mask_o = mon_mask_q;
  assign gated_o    = gated_sync;
  assign at_boot_o  = at_boot_q;

  // ASSERTIONS
  `SHP_ASSERT_DOMAIN(sys_clk_i, sys_rst_ni)
  `SHP_ASSERT_DOMAIN(ctl_clk, ctl_rst_n)
  `SHP_ASSERT(ParkNotWithFailover_A, !(tgt_park_q && tgt_fail_q), sys_clk_i, sys_rst_ni)
  `SHP_ASSERT(TargetDivInRange_A, (tgt_div_q != '0) && (tgt_div_q <= DIV_W'(64)), sys_clk_i,
              sys_rst_ni)
  `SHP_ASSERT(DivHeldUntilEcho_A, !echo_match |=> $stable({send_div_q, send_tag_q}), ctl_clk,
              ctl_rst_n)
  `SHP_ASSERT(DivSentChanges_A, $changed(send_tag_q) |-> $changed(send_div_q), ctl_clk, ctl_rst_n)
  `SHP_ASSERT(TargetOwnRail_A, rail_owns_src(rail_e'(CLK_RAIL[Index]), tgt_src_q), sys_clk_i,
              sys_rst_ni)
  `SHP_ASSERT(StretchOnlyCompute_A, IsCompute || !stretch_o, sys_clk_i, sys_rst_ni)

endmodule
