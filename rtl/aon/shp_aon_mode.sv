// System mode state machine: IDLE, SLEEP and OFF entry and exit, aborts and the hot-shutdown exit.
`include "shp_assert.svh"

module shp_aon_mode
  import shp_pkg::*;
(
    input logic clk_i,  // ref_clk
    input logic rst_ni,

    // FIRMWARE
    input  logic      boot_done_i,
    input  logic      write_i,       // accepted SYS_MODE write
    input  sys_mode_e write_mode_i,
    output logic      write_ok_o,    // a write of write_mode_i is accepted
    input  dom_vec_t  idle_mask_i,
    input  dom_vec_t  sleep_mask_i,

    // EVENTS, ref_clk
    input logic wake_i,
    input logic warm_rst_i,
    input logic cold_rst_i,
    input logic mgmt_released_i,

    // DOMAIN SIDE
    output logic     snap_want_o,
    input  logic     snap_launch_i,
    input  logic     snap_done_i,
    input  dom_vec_t snap_target_i,
    input  dom_vec_t snap_normal_i,
    input  dom_vec_t snap_down_i,
    input  dom_vec_t snap_up_i,
    input  dom_vec_t snap_idle_ack_i,
    input  dom_vec_t snap_clk_stopped_i,
    input  dom_vec_t snap_clk_running_i,
    input  logic     deny_valid_i,
    input  dom_vec_t deny_i,
    input  logic     parked_i,
    input  logic     hot_i,
    input  logic     hot_done_i,
    input  logic     cool_i,

    // POWER REQUEST, held until answered
    output logic    req_valid_o,
    output pd_req_t req_o,
    input  logic    req_done_i,
    input  logic    req_accepted_i,

    // MODE OUTPUTS
    output logic     idle_req_o,
    output logic     idle_clk_stop_o,
    output dom_vec_t set_o,
    output dom_vec_t sleep_ret_o,
    output logic     pll_park_o,
    output logic     therm_boot_req_o,
    output dom_vec_t device_mask_o,
    output logic     record_o,

    // STATUS
    output sys_mode_e                 mode_o,
    output sys_mode_e                 requested_o,
    output logic                      entry_o,
    output logic                      exit_o,
    output logic                      hot_o,
    output logic      [          2:0] abort_o,
    output logic      [DOM_IDX_W-1:0] abort_domain_o,
    output logic                      evt_o
);

  localparam logic [2:0] ABORT_NONE = 3'd0;
  localparam logic [2:0] ABORT_WAKE = 3'd1;
  localparam logic [2:0] ABORT_DENY = 3'd2;
  localparam logic [2:0] ABORT_REFUSED = 3'd3;
  localparam logic [2:0] ABORT_WARM = 3'd4;

  typedef enum logic [4:0] {
    ModeActive,
    ModeSnap,
    ModeIdleQuiesce,
    ModeIdleStop,
    ModeIdle,
    ModeIdleRun,
    ModeIdleExit,
    ModeSleepReq,
    ModeSleepDown,
    ModeSleep,
    ModeSleepRestore,
    ModeSleepUp,
    ModeOffReq,
    ModeOffDown,
    ModeOffPark,
    ModeOff,
    ModeOffUnpark,
    ModeOffAllOn,
    ModeOffMgmt,
    ModeOffRestore,
    ModeHotWait,
    ModeHotPark,
    ModeHotOff,
    ModeHotBoot,
    ModeHotIdle,
    ModeCold
  } mode_state_e;

  mode_state_e                 state_q;
  mode_state_e                 prev_q;
  sys_mode_e                   kind_q;
  sys_mode_e                   mode_q;
  sys_mode_e                   requested_q;
  dom_vec_t                    pre_q;
  dom_vec_t                    set_q;
  dom_vec_t                    sleep_ret_q;
  logic        [          2:0] abort_q;
  logic        [DOM_IDX_W-1:0] abort_domain_q;
  logic                        abort_pend_q;
  logic                        hot_q;
  logic                        woke_q;
  logic                        idle_req_q;
  logic                        idle_stop_q;
  logic                        park_q;
  logic                        boot_req_q;
  logic                        evt_q;
  logic                        moved_q;
  logic                        req_valid_q;
  logic                        req_sent_q;
  pd_req_t                     req_q;

  // STATE GROUPS
  logic                        entry_state;
  logic                        exit_state;
  logic                        hot_state;
  logic                        idle_down_state;
  logic                        settle_state;

  always_comb begin
    entry_state = state_q inside {ModeSnap, ModeIdleQuiesce, ModeIdleStop, ModeSleepReq,
                                  ModeSleepDown, ModeOffReq, ModeOffDown, ModeOffPark};
    exit_state = state_q inside {ModeIdleRun, ModeIdleExit, ModeSleepRestore, ModeSleepUp,
                                 ModeOffUnpark, ModeOffAllOn, ModeOffMgmt, ModeOffRestore};
    hot_state = state_q inside {ModeHotIdle, ModeHotWait, ModeHotPark, ModeHotOff, ModeHotBoot};
    idle_down_state = state_q inside {ModeIdleQuiesce, ModeIdleStop, ModeIdle};
    // States that leave for HOT_WAIT as soon as a hot shutdown is seen, holding no request.
    settle_state = state_q inside {ModeActive, ModeSnap, ModeSleepDown, ModeSleep, ModeSleepUp, ModeOffDown,
                                   ModeOffPark, ModeOff, ModeOffUnpark, ModeOffMgmt};
  end

  // CAUSES
  logic                     hot_any;
  logic                     deny_hit;
  dom_vec_t                 deny_set;
  logic     [DOM_IDX_W-1:0] deny_domain;
  logic     [          2:0] cause;
  logic     [DOM_IDX_W-1:0] cause_domain;
  logic                     exit_req;
  logic                     snap_ok;

  // Lowest set bit, isolated and then encoded.
  function automatic logic [DOM_IDX_W-1:0] lowest_index(input dom_vec_t bits);
    dom_vec_t                 onehot;
    logic     [DOM_IDX_W-1:0] index;
    onehot = bits & (~bits + dom_vec_t'(1));
    index  = '0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (onehot[d]) index = index | DOM_IDX_W'(d);
    end
    return index;
  endfunction

  always_comb begin
    hot_any     = hot_q || (hot_i && state_q != ModeCold);
    deny_set    = deny_i & set_q;
    deny_hit    = deny_valid_i && deny_set != '0 && state_q != ModeSnap;
    deny_domain = lowest_index(deny_set);
    if (wake_i) cause = ABORT_WAKE;
    else if (deny_hit) cause = ABORT_DENY;
    else if (warm_rst_i) cause = ABORT_WARM;
    else cause = ABORT_NONE;
    cause_domain = cause == ABORT_DENY ? deny_domain : '0;
    exit_req = wake_i || warm_rst_i || (write_i && write_mode_i == MODE_ACTIVE);
    snap_ok = snap_done_i && !moved_q && state_q == prev_q;
  end

  // SNAPSHOT CONDITIONS
  logic idle_acked;
  logic idle_released;
  logic idle_stopped;
  logic idle_running;
  logic idle_handed;
  logic set_down;
  logic set_up;
  logic all_down;
  logic mgmt_ready;

  always_comb begin
    idle_acked    = &(snap_idle_ack_i | ~set_q);
    idle_released = (snap_idle_ack_i & set_q) == '0;
    // A domain of the set that has left NORMAL keeps its clocks stopped, so it counts as done.
    idle_stopped  = &(snap_clk_stopped_i | ~set_q | ~snap_normal_i);
    idle_running  = &(snap_clk_running_i | ~set_q | ~snap_normal_i);
    idle_handed   = (snap_normal_i & set_q) == '0;
    set_down      = &(snap_down_i | ~set_q);
    set_up        = &(snap_up_i | ~set_q);
    all_down      = &snap_down_i;
    mgmt_ready    = snap_normal_i[D_MGMT] ? mgmt_released_i : snap_up_i[D_MGMT];
  end

  // REQUEST HELPERS
  function automatic pd_req_t exact_req(input dom_vec_t mask);
    pd_req_t r;
    r.valid     = 1'b1;
    r.power_off = 1'b0;
    r.exact     = 1'b1;
    r.mask      = mask;
    return r;
  endfunction

  function automatic pd_req_t down_req(input dom_vec_t mask);
    pd_req_t r;
    r.valid     = 1'b1;
    r.power_off = 1'b1;
    r.exact     = 1'b0;
    r.mask      = mask;
    return r;
  endfunction

  // SEQUENCE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= ModeActive;
      prev_q         <= ModeActive;
      kind_q         <= MODE_ACTIVE;
      mode_q         <= MODE_ACTIVE;
      requested_q    <= MODE_ACTIVE;
      pre_q          <= '0;
      set_q          <= '0;
      sleep_ret_q    <= '0;
      abort_q        <= ABORT_NONE;
      abort_domain_q <= '0;
      abort_pend_q   <= 1'b0;
      hot_q          <= 1'b0;
      woke_q         <= 1'b0;
      idle_req_q     <= 1'b0;
      idle_stop_q    <= 1'b0;
      boot_req_q     <= 1'b0;
      evt_q          <= 1'b0;
      req_valid_q    <= 1'b0;
      req_sent_q     <= 1'b0;
      req_q          <= '0;
    end else begin
      prev_q     <= state_q;
      evt_q      <= 1'b0;
      boot_req_q <= 1'b0;

      if (req_valid_q && req_done_i) req_valid_q <= 1'b0;

      if (cold_rst_i) begin
        // Cold reset: the mode outputs drop and the crossing is left to finish. The IDLE
        // request falls one cycle after the clock stop, so no exit is asked with clocks stopped.
        state_q      <= ModeCold;
        mode_q       <= MODE_ACTIVE;
        requested_q  <= MODE_ACTIVE;
        sleep_ret_q  <= '0;
        abort_pend_q <= 1'b0;
        hot_q        <= 1'b0;
        woke_q       <= 1'b0;
        idle_req_q   <= idle_req_q && idle_stop_q;
        idle_stop_q  <= 1'b0;
        req_sent_q   <= 1'b0;
      end else begin
        if (hot_any) hot_q <= 1'b1;

        if (hot_any && settle_state) begin
          state_q     <= ModeHotWait;
          requested_q <= MODE_OFF;
        end else if (hot_any && idle_down_state) begin
          state_q     <= ModeIdleRun;
          requested_q <= MODE_ACTIVE;
          idle_stop_q <= 1'b0;
        end else begin
          case (state_q)
            ModeActive: begin
              if (write_i && write_mode_i == MODE_ACTIVE) begin
                evt_q <= 1'b1;
              end else if (write_i) begin
                kind_q         <= write_mode_i;
                requested_q    <= write_mode_i;
                abort_q        <= ABORT_NONE;
                abort_domain_q <= '0;
                abort_pend_q   <= 1'b0;
                state_q        <= ModeSnap;
              end
            end

            // ENTRY SNAPSHOT
            ModeSnap: begin
              if (cause != ABORT_NONE) begin
                abort_q     <= cause;
                requested_q <= MODE_ACTIVE;
                evt_q       <= 1'b1;
                state_q     <= ModeActive;
              end else if (snap_ok) begin
                pre_q      <= snap_target_i;
                req_sent_q <= 1'b0;
                case (kind_q)
                  MODE_IDLE: begin
                    set_q      <= idle_mask_i & snap_normal_i & snap_target_i;
                    idle_req_q <= 1'b1;
                    state_q    <= ModeIdleQuiesce;
                  end
                  MODE_SLEEP: begin
                    set_q       <= sleep_mask_i & snap_target_i;
                    sleep_ret_q <= sleep_mask_i & snap_target_i;
                    state_q     <= ModeSleepReq;
                  end
                  default: begin
                    set_q   <= '1;
                    state_q <= ModeOffReq;
                  end
                endcase
              end
            end

            // IDLE
            ModeIdleQuiesce: begin
              if (cause != ABORT_NONE) begin
                abort_q        <= cause;
                abort_domain_q <= cause_domain;
                requested_q    <= MODE_ACTIVE;
                state_q        <= ModeIdleRun;
              end else if (snap_ok && idle_acked) begin
                idle_stop_q <= 1'b1;
                state_q     <= ModeIdleStop;
              end
            end

            ModeIdleStop: begin
              if (cause != ABORT_NONE) begin
                abort_q        <= cause;
                abort_domain_q <= cause_domain;
                requested_q    <= MODE_ACTIVE;
                idle_stop_q    <= 1'b0;
                state_q        <= ModeIdleRun;
              end else if (snap_ok && idle_stopped) begin
                mode_q  <= MODE_IDLE;
                evt_q   <= 1'b1;
                state_q <= ModeIdle;
              end
            end

            ModeIdle: begin
              if (exit_req) begin
                requested_q <= MODE_ACTIVE;
                idle_stop_q <= 1'b0;
                state_q     <= ModeIdleRun;
              end
            end

            ModeIdleRun: begin
              idle_stop_q <= 1'b0;
              if (hot_any) begin
                requested_q <= MODE_OFF;
                state_q     <= ModeHotIdle;
              end else if (snap_ok && idle_running) begin
                idle_req_q <= 1'b0;
                state_q    <= ModeIdleExit;
              end
            end

            ModeIdleExit: begin
              if (snap_ok && idle_released) begin
                if (hot_any) begin
                  requested_q <= MODE_OFF;
                  state_q     <= ModeHotWait;
                end else begin
                  mode_q  <= MODE_ACTIVE;
                  evt_q   <= 1'b1;
                  state_q <= ModeActive;
                end
              end
            end

            // SLEEP
            ModeSleepReq: begin
              if (!req_sent_q) begin
                if (hot_any) begin
                  requested_q <= MODE_OFF;
                  state_q     <= ModeHotWait;
                end else if (cause != ABORT_NONE) begin
                  abort_q        <= cause;
                  abort_domain_q <= cause_domain;
                  sleep_ret_q    <= '0;
                  requested_q    <= MODE_ACTIVE;
                  evt_q          <= 1'b1;
                  state_q        <= ModeActive;
                end else begin
                  req_valid_q <= 1'b1;
                  req_sent_q  <= 1'b1;
                  req_q       <= exact_req(pre_q & ~set_q);
                end
              end else begin
                if (cause != ABORT_NONE && !abort_pend_q) begin
                  abort_q        <= cause;
                  abort_domain_q <= cause_domain;
                  abort_pend_q   <= 1'b1;
                  requested_q    <= MODE_ACTIVE;
                end
                if (req_valid_q && req_done_i) begin
                  req_sent_q <= 1'b0;
                  if (hot_any) begin
                    requested_q <= MODE_OFF;
                    state_q     <= ModeHotWait;
                  end else if (!req_accepted_i) begin
                    if (!abort_pend_q && cause == ABORT_NONE) abort_q <= ABORT_REFUSED;
                    sleep_ret_q <= '0;
                    requested_q <= MODE_ACTIVE;
                    evt_q       <= 1'b1;
                    state_q     <= ModeActive;
                  end else if (abort_pend_q || cause != ABORT_NONE) begin
                    requested_q <= MODE_ACTIVE;
                    state_q     <= ModeSleepRestore;
                  end else begin
                    state_q <= ModeSleepDown;
                  end
                end
              end
            end

            ModeSleepDown: begin
              if (cause != ABORT_NONE) begin
                abort_q        <= cause;
                abort_domain_q <= cause_domain;
                requested_q    <= MODE_ACTIVE;
                req_sent_q     <= 1'b0;
                state_q        <= ModeSleepRestore;
              end else if (snap_ok && set_down) begin
                mode_q  <= MODE_SLEEP;
                evt_q   <= 1'b1;
                state_q <= ModeSleep;
              end
            end

            ModeSleep: begin
              if (exit_req) begin
                requested_q <= MODE_ACTIVE;
                req_sent_q  <= 1'b0;
                state_q     <= ModeSleepRestore;
              end
            end

            ModeSleepRestore: begin
              if (!req_sent_q) begin
                if (hot_any) begin
                  requested_q <= MODE_OFF;
                  state_q     <= ModeHotWait;
                end else begin
                  req_valid_q <= 1'b1;
                  req_sent_q  <= 1'b1;
                  req_q       <= exact_req(pre_q);
                end
              end else if (req_valid_q && req_done_i) begin
                req_sent_q <= 1'b0;
                if (hot_any) begin
                  requested_q <= MODE_OFF;
                  state_q     <= ModeHotWait;
                end else if (req_accepted_i) begin
                  state_q <= ModeSleepUp;
                end
              end
            end

            ModeSleepUp: begin
              if (snap_ok && set_up) begin
                sleep_ret_q <= '0;
                mode_q      <= MODE_ACTIVE;
                evt_q       <= 1'b1;
                state_q     <= ModeActive;
              end
            end

            // OFF
            ModeOffReq: begin
              if (!req_sent_q) begin
                if (hot_any) begin
                  requested_q <= MODE_OFF;
                  state_q     <= ModeHotWait;
                end else if (cause != ABORT_NONE) begin
                  abort_q        <= cause;
                  abort_domain_q <= cause_domain;
                  requested_q    <= MODE_ACTIVE;
                  evt_q          <= 1'b1;
                  state_q        <= ModeActive;
                end else begin
                  req_valid_q <= 1'b1;
                  req_sent_q  <= 1'b1;
                  req_q       <= exact_req('0);
                end
              end else begin
                if (cause != ABORT_NONE && !abort_pend_q) begin
                  abort_q        <= cause;
                  abort_domain_q <= cause_domain;
                  abort_pend_q   <= 1'b1;
                  requested_q    <= MODE_ACTIVE;
                end
                if (req_valid_q && req_done_i) begin
                  req_sent_q <= 1'b0;
                  if (hot_any) begin
                    requested_q <= MODE_OFF;
                    state_q     <= ModeHotWait;
                  end else if (abort_pend_q || cause != ABORT_NONE) begin
                    requested_q <= MODE_ACTIVE;
                    state_q     <= ModeOffAllOn;
                  end else begin
                    state_q <= ModeOffDown;
                  end
                end
              end
            end

            ModeOffDown: begin
              if (cause != ABORT_NONE) begin
                abort_q        <= cause;
                abort_domain_q <= cause_domain;
                requested_q    <= MODE_ACTIVE;
                req_sent_q     <= 1'b0;
                state_q        <= ModeOffAllOn;
              end else if (snap_ok && all_down) begin
                state_q <= ModeOffPark;
              end
            end

            // The park handshake below lowers pll_park_o only once shp_dvfs has parked.
            ModeOffPark: begin
              if (cause != ABORT_NONE) begin
                abort_q        <= cause;
                abort_domain_q <= cause_domain;
                requested_q    <= MODE_ACTIVE;
                state_q        <= ModeOffUnpark;
              end else if (park_q && parked_i) begin
                mode_q  <= MODE_OFF;
                evt_q   <= 1'b1;
                state_q <= ModeOff;
              end
            end

            ModeOff: begin
              if (exit_req) begin
                requested_q <= MODE_ACTIVE;
                state_q     <= ModeOffUnpark;
              end
            end

            ModeOffUnpark: begin
              if (!park_q && !parked_i) begin
                req_sent_q <= 1'b0;
                state_q    <= ModeOffAllOn;
              end
            end

            ModeOffAllOn: begin
              if (!req_sent_q) begin
                if (hot_any) begin
                  requested_q <= MODE_OFF;
                  state_q     <= ModeHotWait;
                end else begin
                  req_valid_q <= 1'b1;
                  req_sent_q  <= 1'b1;
                  req_q       <= exact_req('1);
                end
              end else if (req_valid_q && req_done_i) begin
                req_sent_q <= 1'b0;
                if (hot_any) begin
                  requested_q <= MODE_OFF;
                  state_q     <= ModeHotWait;
                end else if (req_accepted_i) begin
                  state_q <= ModeOffMgmt;
                end
              end
            end

            ModeOffMgmt: begin
              if (snap_ok && mgmt_ready) begin
                req_sent_q <= 1'b0;
                state_q    <= ModeOffRestore;
              end
            end

            ModeOffRestore: begin
              if (!req_sent_q) begin
                if (hot_any) begin
                  requested_q <= MODE_OFF;
                  state_q     <= ModeHotWait;
                end else if (pre_q == '1) begin
                  mode_q  <= MODE_ACTIVE;
                  evt_q   <= 1'b1;
                  state_q <= ModeActive;
                end else begin
                  req_valid_q <= 1'b1;
                  req_sent_q  <= 1'b1;
                  req_q       <= down_req(~pre_q);
                end
              end else if (req_valid_q && req_done_i) begin
                req_sent_q <= 1'b0;
                if (hot_any) begin
                  requested_q <= MODE_OFF;
                  state_q     <= ModeHotWait;
                end else begin
                  mode_q  <= MODE_ACTIVE;
                  evt_q   <= 1'b1;
                  state_q <= ModeActive;
                end
              end
            end

            // HOT SHUTDOWN EXIT
            // The IDLE request stays up until every domain of the set has left NORMAL, so a
            // channel that shp_lpi stopped by force is handed to the domain controller stopped.
            ModeHotIdle: begin
              if (snap_ok && idle_handed) begin
                idle_req_q <= 1'b0;
                state_q    <= ModeHotWait;
              end
            end

            ModeHotWait: begin
              if (hot_done_i) state_q <= ModeHotPark;
            end

            ModeHotPark: begin
              mode_q <= MODE_OFF;
              if (park_q && parked_i) state_q <= ModeHotOff;
            end

            ModeHotOff: begin
              if (wake_i) woke_q <= 1'b1;
              if (cool_i && (woke_q || wake_i)) begin
                boot_req_q <= 1'b1;
                state_q    <= ModeHotBoot;
              end
            end

            // Left only through the cold reset that shp_rst runs for the request.
            ModeHotBoot: ;

            default: begin
              idle_req_q <= 1'b0;
              if (!req_valid_q) state_q <= ModeActive;
            end
          endcase
        end
      end
    end
  end

  // PARK HANDSHAKE
  logic park_want;

  // HOT_WAIT keeps a park already raised, so a crit in OFF does not restart the PLLs.
  assign park_want = state_q inside {ModeOffPark, ModeOff, ModeHotPark, ModeHotOff, ModeHotBoot}
                     || (state_q == ModeHotWait && park_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_q <= 1'b0;
    end else if (cold_rst_i) begin
      park_q <= 1'b0;
    end else if (!park_q && park_want && !parked_i) begin
      park_q <= 1'b1;
    end else if (park_q && !park_want && parked_i) begin
      park_q <= 1'b0;
    end
  end

  // SNAPSHOT FRESHNESS
  // A snapshot counts only if it was asked for after the state was entered.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      moved_q <= 1'b1;
    end else if (state_q != prev_q) begin
      moved_q <= 1'b1;
    end else if (snap_launch_i) begin
      moved_q <= 1'b0;
    end
  end

  assign snap_want_o = state_q inside {ModeSnap, ModeIdleQuiesce, ModeIdleStop, ModeIdleRun,
                                       ModeIdleExit, ModeHotIdle, ModeSleepDown, ModeSleepUp,
                                       ModeOffDown, ModeOffMgmt};

  // OUTPUTS
  assign write_ok_o = boot_done_i && !hot_q && !hot_i && state_q != ModeCold && !entry_state
                      && !exit_state && !hot_state
                      && (state_q == ModeActive || write_mode_i == MODE_ACTIVE);
  assign idle_req_o = idle_req_q;
  assign idle_clk_stop_o = idle_stop_q;
  assign set_o = set_q;
  assign sleep_ret_o = sleep_ret_q;
  assign pll_park_o = park_q;
  assign therm_boot_req_o = boot_req_q;
  assign device_mask_o = state_q inside {ModeIdleQuiesce, ModeIdleStop, ModeIdle, ModeSleepReq,
                                         ModeSleepDown, ModeSleep} ? set_q : '0;
  assign record_o = !(state_q inside {ModeActive, ModeCold});
  assign req_valid_o = req_valid_q;
  assign req_o = req_q;
  assign mode_o = mode_q;
  assign requested_o = requested_q;
  assign entry_o = entry_state;
  assign exit_o = exit_state;
  assign hot_o = hot_q;
  assign abort_o = abort_q;
  assign abort_domain_o = abort_domain_q;
  assign evt_o = evt_q;

  // ASSERTIONS
  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  // The all-off request of an OFF entry passes every check of the scheduler, and a hot shutdown,
  // the only refusal, is seen here no later than the answer
  `SHP_ASSERT(OffRequestAccepted_A, state_q == ModeOffReq && req_valid_q && req_done_i && !hot_any
              |-> req_accepted_i, clk_i, rst_ni)
  `SHP_ASSERT(ReqHeldUntilDone_A, req_valid_o && !req_done_i |=> req_valid_o && $stable(req_o),
              clk_i, rst_ni)
  `SHP_ASSERT(ParkRisesOnlyUnparked_A, $rose(pll_park_o) |-> !$past(parked_i), clk_i, rst_ni)
  `SHP_ASSERT(ParkFallsOnlyParked_A, $fell(pll_park_o) && !$past(cold_rst_i) |-> $past(parked_i),
              clk_i, rst_ni)
  `SHP_ASSERT(ClockStopOnlyQuiesced_A, idle_clk_stop_o |-> idle_req_o, clk_i, rst_ni)
  `SHP_ASSERT(ParkOnlyAllOff_A, $rose(pll_park_o) |-> state_q inside {ModeOffPark, ModeHotPark},
              clk_i, rst_ni)
  `SHP_ASSERT(BootReqOneCycle_A, therm_boot_req_o |=> !therm_boot_req_o, clk_i, rst_ni)
  `SHP_ASSERT(BootReqOnlyCool_A, therm_boot_req_o |-> $past(cool_i), clk_i, rst_ni)
  `SHP_ASSERT(OneBusyBit_A, !(entry_o && exit_o), clk_i, rst_ni)
  `SHP_ASSERT_KNOWN(StateKnown_A, state_q, clk_i, rst_ni)
  `SHP_COVER(IdleEntered_C, state_q == ModeIdle, clk_i, rst_ni)
  `SHP_COVER(SleepEntered_C, state_q == ModeSleep, clk_i, rst_ni)
  `SHP_COVER(OffEntered_C, state_q == ModeOff, clk_i, rst_ni)
  `SHP_COVER(HotBoot_C, state_q == ModeHotBoot, clk_i, rst_ni)

endmodule
