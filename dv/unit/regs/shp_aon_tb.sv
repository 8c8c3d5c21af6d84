// Self-checking testbench of the always-on controller: boot, OTP defaults, window, tick, modes and wake.
`timescale 1ns / 1ps

module shp_aon_tb;

  import shp_pkg::*;
  import shp_unit_pkg::*;

  // CLOCKS AND RESETS
  logic ref_clk;
  logic sys_clk;
  logic aon_rst_n;
  logic core_rst_n;
  realtime sys_half;

  initial begin
    ref_clk = 1'b0;
    forever #5 ref_clk = ~ref_clk;
  end

  initial begin
    sys_half = 3.3;
    sys_clk  = 1'b0;
    forever #(sys_half) sys_clk = ~sys_clk;
  end

  // DUT
  logic                           otp_req;
  logic         [ OTP_ADDR_W-1:0] otp_addr;
  logic                           otp_ack;
  logic         [           31:0] otp_rdata;
  logic                           otp_err;
  logic                           ro_en;
  logic         [  RO_TRIM_W-1:0] ro_trim;
  logic         [   RO_DIV_W-1:0] ro_div;
  logic                           ro_div_reloaded;
  logic                           us_tick_ref;
  logic                           us_tick_sys;
  logic                           bus_valid;
  aon_bus_req_t                   bus_req;
  logic                           bus_done;
  aon_bus_rsp_t                   bus_rsp;
  logic                           irq_evt;
  logic                           boot_release;
  logic                           cold_rst;
  logic                           warm_rst;
  logic                           mgmt_released;
  rst_req_e                       sw_rst_req;
  logic                           sw_rst_req_valid;
  logic                           rst_wdog_cold;
  logic                           rst_dbg_cold;
  logic         [            7:0] rst_stage_cycles;
  pd_req_t                        pd_req;
  req_src_e                       pd_src;
  pd_rsp_t                        pd_rsp;
  dom_vec_t                       sched_target;
  pd_state_e    [NUM_DOMAINS-1:0] pd_state;
  dom_vec_t                       pd_deny_evt;
  dom_vec_t                       lpi_denied;
  dom_vec_t                       lpi_wake;
  dom_vec_t                       idle_req;
  dom_vec_t                       idle_ack;
  dom_vec_t                       idle_clk_stop;
  dom_vec_t                       clk_stopped;
  dom_vec_t                       clk_running;
  dom_vec_t                       sleep_ret;
  logic                           pll_park;
  logic                           pll_parked;
  logic                           mode_busy;
  logic                           hot_shutdown;
  logic                           hot_shutdown_done;
  logic                           therm_cool;
  logic                           therm_boot_req;
  logic                           wake_pin;
  logic                           host_wake;

  shp_aon_ctl u_dut (
      .ref_clk_i          (ref_clk),
      .aon_por_ni         (aon_rst_n),
      .aon_rst_ni         (aon_rst_n),
      .sys_clk_i          (sys_clk),
      .core_rst_ni        (core_rst_n),
      .wake_pin_i         (wake_pin),
      .host_wake_i        (host_wake),
      .otp_req_o          (otp_req),
      .otp_addr_o         (otp_addr),
      .otp_ack_i          (otp_ack),
      .otp_rdata_i        (otp_rdata),
      .otp_err_i          (otp_err),
      .ro_en_o            (ro_en),
      .ro_trim_o          (ro_trim),
      .ro_div_o           (ro_div),
      .ro_div_reloaded_i  (ro_div_reloaded),
      .us_tick_ref_o      (us_tick_ref),
      .us_tick_sys_o      (us_tick_sys),
      .bus_valid_i        (bus_valid),
      .bus_req_i          (bus_req),
      .bus_done_o         (bus_done),
      .bus_rsp_o          (bus_rsp),
      .irq_evt_o          (irq_evt),
      .boot_release_o     (boot_release),
      .cold_rst_i         (cold_rst),
      .warm_rst_i         (warm_rst),
      .mgmt_released_i    (mgmt_released),
      .rst_cause_i        (CAUSE_WDOG),
      .sw_rst_req_o       (sw_rst_req),
      .sw_rst_req_valid_o (sw_rst_req_valid),
      .rst_wdog_cold_o    (rst_wdog_cold),
      .rst_dbg_cold_o     (rst_dbg_cold),
      .rst_stage_cycles_o (rst_stage_cycles),
      .pd_req_o           (pd_req),
      .pd_src_o           (pd_src),
      .pd_rsp_i           (pd_rsp),
      .pd_target_i        (sched_target),
      .pd_state_i         (pd_state),
      .pd_deny_evt_i      (pd_deny_evt),
      .lpi_denied_i       (lpi_denied),
      .lpi_wake_i         (lpi_wake),
      .idle_req_o         (idle_req),
      .idle_ack_i         (idle_ack),
      .idle_clk_stop_o    (idle_clk_stop),
      .clk_stopped_i      (clk_stopped),
      .clk_running_i      (clk_running),
      .sleep_ret_o        (sleep_ret),
      .pll_park_o         (pll_park),
      .pll_parked_i       (pll_parked),
      .mode_busy_o        (mode_busy),
      .hot_shutdown_i     (hot_shutdown),
      .hot_shutdown_done_i(hot_shutdown_done),
      .therm_cool_i       (therm_cool),
      .therm_boot_req_o   (therm_boot_req)
  );

  // OTP MODEL
  typedef struct {
    logic [31:0] word0;
    logic [31:0] word1;
    bit          err0;
    bit          err1;
    bit          mute0;    // never acknowledges word 0
    bit          mute1;
    int          latency;
  } otp_cfg_t;

  otp_cfg_t otp_cfg;
  int       otp_reads     [2];
  int       otp_req_cycles[2];

  initial begin
    otp_ack   = 1'b0;
    otp_rdata = '0;
    otp_err   = 1'b0;
    forever begin
      @(posedge ref_clk);
      #1;
      otp_ack = 1'b0;
      otp_err = 1'b0;
      if (otp_req) begin
        int word;
        bit mute;
        word = int'(otp_addr);
        otp_reads[word]++;
        mute = word == 0 ? otp_cfg.mute0 : otp_cfg.mute1;
        otp_req_cycles[word] = 1;
        repeat (otp_cfg.latency) begin
          @(posedge ref_clk);
          #1;
          if (otp_req) otp_req_cycles[word]++;
        end
        if (!mute) begin
          otp_ack   = 1'b1;
          otp_rdata = word == 0 ? otp_cfg.word0 : otp_cfg.word1;
          otp_err   = word == 0 ? otp_cfg.err0 : otp_cfg.err1;
          @(posedge ref_clk);
          #1;
          otp_ack = 1'b0;
          otp_err = 1'b0;
          check(!otp_req, "OTP request drops after the acknowledge");
        end else begin
          while (otp_req) begin
            @(posedge ref_clk);
            #1;
            if (otp_req) otp_req_cycles[word]++;
          end
        end
      end
    end
  end

  // RO PRE-DIVIDER MODEL
  // Reports a new divider a few cycles late, as the clock generator's synchronizers would.
  bit instant_reload;

  initial begin
    logic [RO_DIV_W-1:0] running;
    ro_div_reloaded = 1'b0;
    forever begin
      @(posedge ref_clk);
      #1;
      if (!aon_rst_n) begin
        ro_div_reloaded = 1'b0;
        running         = RO_DIV_BOOT;
      end else if (!ro_div_reloaded && running == ro_div) begin
        repeat (6) @(posedge ref_clk);
        #1 ro_div_reloaded = 1'b1;
      end else if (ro_div != running) begin
        running = ro_div;
        if (!instant_reload) begin
          repeat (3) @(posedge ref_clk);
          #1 ro_div_reloaded = 1'b0;
        end
      end
    end
  end

  // SCHEDULER MODEL
  // Answers four cycles after a request and applies it to the target, with the acceptance rules
  // of the scheduler section: SYSTEM_OFF only from the mode source, nothing but hot during a
  // hot shutdown.
  typedef struct {
    dom_vec_t mask;
    bit       power_off;
    bit       exact;
    req_src_e src;
    time      at;
    dom_vec_t sleep_ret;
  } pd_rec_t;

  pd_rec_t pd_log      [$];
  bit      reject_list;
  bit      reject_mode;

  function automatic dom_vec_t candidate(input dom_vec_t target, input pd_req_t req);
    if (req.exact) return req.power_off ? ~req.mask : req.mask;
    return req.power_off ? (target & ~req.mask) : (target | req.mask);
  endfunction

  initial begin
    pd_rsp = '0;
    sched_target = '0;
    forever begin
      @(negedge sys_clk);
      if (!core_rst_n) sched_target = '0;
      if (hot_shutdown) sched_target = '0;
      if (core_rst_n && pd_req.valid && !pd_rsp.done) begin
        pd_rec_t  rec;
        dom_vec_t next;
        bit       ok;
        rec.mask      = pd_req.mask;
        rec.power_off = pd_req.power_off;
        rec.exact     = pd_req.exact;
        rec.src       = pd_src;
        rec.at        = $time;
        rec.sleep_ret = sleep_ret;
        pd_log.push_back(rec);
        repeat (4) @(negedge sys_clk);
        next = candidate(sched_target, pd_req);
        ok = !(reject_list && pd_req.power_off && pd_src == REQ_BOOT)
             && !(reject_mode && pd_src == REQ_MODE) && !hot_shutdown
             && !(next == '0 && pd_src != REQ_MODE);
        if (ok) sched_target = next;
        pd_rsp.done     = 1'b1;
        pd_rsp.accepted = ok;
        @(negedge sys_clk);
        pd_rsp = '0;
      end
    end
  end

  // DOMAIN CONTROLLER MODEL
  // Each domain moves toward its target: a power-up takes up_cycles, a power-down quiesces for
  // down_cycles + 16 d and passes POWEROFF. A power-down is cancelled back to NORMAL before
  // POWEROFF. Armed denies and faults fire once.
  int       up_cycles;
  int       down_cycles;
  int       poweroffs;
  int       state_count [NUM_DOMAINS];
  bit       deny_arm    [NUM_DOMAINS];
  bit       fault_arm   [NUM_DOMAINS];
  bit       down_in_idle[NUM_DOMAINS];  // powers down with its channel stopped for IDLE
  int       backoff     [NUM_DOMAINS];
  dom_vec_t qstop;

  function automatic bit is_down(input pd_state_e st);
    return st == PD_OFF || st == PD_FAULT;
  endfunction

  function automatic bit all_down();
    for (int d = 0; d < NUM_DOMAINS; d++) if (!is_down(pd_state[d])) return 0;
    return 1;
  endfunction

  function automatic bit all_normal(input dom_vec_t mask);
    for (int d = 0; d < NUM_DOMAINS; d++) if (mask[d] && pd_state[d] != PD_NORMAL) return 0;
    return 1;
  endfunction

  always @(posedge sys_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        pd_state[d]    <= PD_OFF;
        state_count[d] <= 0;
        backoff[d]     <= 0;
      end
      pd_deny_evt <= '0;
    end else begin
      pd_deny_evt <= '0;
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        if (backoff[d] > 0) backoff[d] <= backoff[d] - 1;
        case (pd_state[d])
          PD_OFF: begin
            if (sched_target[d]) begin
              pd_state[d]    <= PD_TRICKLE;
              state_count[d] <= up_cycles;
            end
          end
          PD_TRICKLE: begin
            if (!sched_target[d]) begin
              pd_state[d] <= PD_OFF;
            end else if (state_count[d] <= 1) begin
              pd_state[d]  <= fault_arm[d] ? PD_FAULT : PD_NORMAL;
              fault_arm[d] <= 1'b0;
            end else begin
              state_count[d] <= state_count[d] - 1;
            end
          end
          PD_NORMAL: begin
            // A power-down starts from a running channel, or under a hot shutdown from a
            // stopped one.
            if (!sched_target[d] && backoff[d] == 0
                && (q_running[d] || (hot_shutdown && qstop[d]) || down_in_idle[d])) begin
              pd_state[d]    <= PD_QUIESCE;
              state_count[d] <= down_cycles + 16 * d;
            end
          end
          PD_QUIESCE: begin
            if (deny_arm[d] && state_count[d] == down_cycles + 16 * d - 4) begin
              pd_deny_evt[d] <= 1'b1;
              deny_arm[d]    <= 1'b0;
              backoff[d]     <= 2000;
              pd_state[d]    <= PD_NORMAL;
            end else if (sched_target[d]) begin
              pd_state[d] <= PD_NORMAL;
            end else if (state_count[d] <= 1) begin
              pd_state[d] <= PD_POWEROFF;
            end else begin
              state_count[d] <= state_count[d] - 1;
            end
          end
          PD_POWEROFF: begin
            pd_state[d] <= PD_OFF;
            poweroffs++;
          end
          default: begin
            if (!sched_target[d]) pd_state[d] <= PD_OFF;
          end
        endcase
      end
    end
  end

  // Q-CHANNEL MODEL
  // A stop for IDLE is accepted after six cycles, or denied once when armed; a denied channel
  // waits for the request to drop, as the block flag of shp_lpi does.
  localparam int Q_CYCLES = 6;
  localparam int Q_FORCE_CYCLES = 300;
  int       q_count       [NUM_DOMAINS];
  int       q_force_count [NUM_DOMAINS];
  bit       q_deny_arm    [NUM_DOMAINS];
  bit       q_mute        [NUM_DOMAINS];  // the device never answers
  dom_vec_t q_stuck;  // request of a mute device, never withdrawn
  dom_vec_t q_running;
  dom_vec_t q_blocked;
  dom_vec_t device_active;

  always @(posedge sys_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      qstop      <= '0;
      q_stuck    <= '0;
      q_blocked  <= '0;
      lpi_denied <= '0;
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        q_count[d]       <= 0;
        q_force_count[d] <= 0;
      end
    end else begin
      lpi_denied <= '0;
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        // A hot shutdown forces the stop of a request that is still wanted, once the handshake
        // timeout has run out.
        if (q_mute[d] && idle_req[d] && !qstop[d]) q_stuck[d] <= 1'b1;
        if (!q_mute[d]) q_stuck[d] <= 1'b0;
        if (q_stuck[d] && idle_req[d] && hot_shutdown) begin
          q_force_count[d] <= q_force_count[d] + 1;
          if (q_force_count[d] == Q_FORCE_CYCLES) begin
            q_stuck[d] <= 1'b0;
            qstop[d]   <= 1'b1;
          end
        end else begin
          q_force_count[d] <= 0;
        end
        if (idle_req[d] && !qstop[d] && !q_blocked[d] && !q_mute[d]) begin
          q_count[d] <= q_count[d] + 1;
          if (q_count[d] == Q_CYCLES) begin
            q_count[d] <= 0;
            if (q_deny_arm[d]) begin
              lpi_denied[d] <= 1'b1;
              q_blocked[d]  <= 1'b1;
              q_deny_arm[d] <= 1'b0;
            end else begin
              qstop[d] <= 1'b1;
            end
          end
        end else if (!idle_req[d] && qstop[d]) begin
          q_count[d] <= q_count[d] + 1;
          if (q_count[d] == Q_CYCLES) begin
            q_count[d] <= 0;
            qstop[d]   <= 1'b0;
          end
        end else begin
          q_count[d] <= 0;
          if (!idle_req[d]) q_blocked[d] <= 1'b0;
        end
      end
    end
  end

  assign idle_ack = idle_req & qstop;
  assign q_running = ~qstop & ~q_stuck & ~(idle_req & ~q_blocked);
  assign lpi_wake = device_active & qstop;

  // CLOCK GENERATOR MODEL
  // Domain clocks follow the IDLE stop and the power state clk_cycles late.
  int       clk_cycles;
  int       clk_count  [NUM_DOMAINS];
  dom_vec_t gate_want;
  dom_vec_t gated;

  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      gate_want[d] = idle_clk_stop[d] || pd_state[d] inside {PD_OFF, PD_FAULT, PD_TRICKLE,
                                                             PD_POWEROFF};
    end
  end

  always @(posedge sys_clk) begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (gate_want[d] == gated[d]) begin
        clk_count[d] <= 0;
      end else if (clk_count[d] >= clk_cycles) begin
        clk_count[d] <= 0;
        gated[d]     <= gate_want[d];
      end else begin
        clk_count[d] <= clk_count[d] + 1;
      end
    end
  end

  assign clk_stopped = gated;
  assign clk_running = ~gated;

  // DVFS PARK MODEL
  int park_cycles;
  int park_count;

  always @(posedge sys_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      pll_parked <= 1'b0;
      park_count <= 0;
    end else if (pll_park != pll_parked) begin
      park_count <= park_count + 1;
      if (park_count >= park_cycles) begin
        park_count <= 0;
        pll_parked <= pll_park;
      end
    end else begin
      park_count <= 0;
    end
  end

  always @(posedge sys_clk) hot_shutdown_done <= hot_shutdown && all_down();

  // PROTOCOL MONITORS
  int monitor_errors;
  bit handover_watch;
  logic pll_park_q;
  dom_vec_t idle_req_q;

  always @(posedge sys_clk) begin
    if (core_rst_n) begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        if (idle_clk_stop[d] && !qstop[d]) begin
          monitor_errors++;
          $error("clock of domain %0d stopped while its Q-Channel runs", d);
        end
        if (idle_req_q[d] && !idle_req[d] && gated[d] && pd_state[d] == PD_NORMAL) begin
          monitor_errors++;
          $error("Q-Channel exit of domain %0d asked with its clock stopped", d);
        end
        if (handover_watch && idle_req_q[d] && !idle_req[d] && pd_state[d] == PD_NORMAL) begin
          monitor_errors++;
          $error("IDLE request of domain %0d dropped before its power-down took the channel", d);
        end
      end
      if (pll_park && !pll_park_q && !all_down()) begin
        monitor_errors++;
        $error("PLLs parked while a domain is up");
      end
      if (!pll_park && pll_park_q && !pll_parked && !cold_rst) begin
        monitor_errors++;
        $error("park withdrawn before shp_dvfs answered");
      end
    end
    pll_park_q <= pll_park;
    idle_req_q <= idle_req;
  end

  // RESET UNIT MODEL
  // Releases the core once boot_release and the reload flag are both up, like the reset unit.
  bit  cold_hold;
  time core_release_at;

  initial begin
    core_rst_n = 1'b0;
    forever begin
      @(posedge ref_clk);
      if (!aon_rst_n || cold_hold) begin
        core_rst_n = 1'b0;
      end else if (!core_rst_n && boot_release && ro_div_reloaded) begin
        repeat (4) @(posedge ref_clk);
        core_rst_n      = 1'b1;
        core_release_at = $time;
      end
    end
  end

  // SYS-SIDE BUS MASTER
  task automatic win(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata, output bit err);
    @(negedge sys_clk);
    bus_valid     = 1'b1;
    bus_req.write = write;
    bus_req.addr  = addr;
    bus_req.wdata = wdata;
    do @(negedge sys_clk); while (!bus_done);
    rdata = bus_rsp.rdata;
    err   = bus_rsp.err;
    @(posedge sys_clk);
    #0.1 bus_valid = 1'b0;
  endtask

  // MODE BUSY AGAINST SYS_MODE WRITES
  // The crossed busy level must be up by the cycle after the acknowledge of an accepted SYS_MODE
  // write of IDLE, SLEEP or OFF, so no firmware power request that follows the write is taken.
  bit entry_acked;
  int entry_writes;

  always @(posedge sys_clk) begin
    if (!core_rst_n) begin
      entry_acked <= 1'b0;
    end else begin
      if (entry_acked) begin
        check(mode_busy, "mode busy up in the cycle after an accepted entry write");
      end
      entry_acked <= bus_valid && bus_done && bus_req.write && bus_req.addr == REG_SYS_MODE
                     && bus_req.wdata[1:0] != 2'd0 && !bus_rsp.err;
      if (bus_valid && bus_done && bus_req.write && bus_req.addr == REG_SYS_MODE
          && bus_req.wdata[1:0] != 2'd0 && !bus_rsp.err) begin
        entry_writes++;
      end
    end
  end

  // EVENT COUNTERS
  int sw_pulses;
  int evt_pulses;
  int ref_ticks;
  int sys_ticks;

  always @(posedge ref_clk) if (aon_rst_n && sw_rst_req_valid) sw_pulses++;
  always @(posedge sys_clk) if (core_rst_n && irq_evt) evt_pulses++;
  always @(posedge ref_clk) if (aon_rst_n && us_tick_ref) ref_ticks++;
  always @(posedge sys_clk) if (core_rst_n && us_tick_sys) sys_ticks++;

  // MODE HELPERS
  localparam int SRC_FIRMWARE = WAKE_SRC_NUM;
  localparam logic [31:0] CAUSE_CLEAR = 32'hF00;

  bit  mgmt_auto;
  int  boot_reqs;
  time mgmt_rise_at;
  time unpark_at;

  always @(negedge ref_clk) if (mgmt_auto) mgmt_released = pd_state[D_MGMT] == PD_NORMAL;
  always @(posedge ref_clk) if (aon_rst_n && therm_boot_req) boot_reqs++;
  always @(posedge mgmt_released) mgmt_rise_at = $time;
  always @(negedge pll_parked) unpark_at = $time;

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] rdata);
    bit err;
    win(1'b0, addr, '0, rdata, err);
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] wdata, output bit err);
    logic [31:0] rdata;
    win(1'b1, addr, wdata, rdata, err);
  endtask

  task automatic mode_write(input sys_mode_e mode, input bit expect_err, input string msg);
    bit err;
    write_reg(REG_SYS_MODE, 32'(mode), err);
    check(err == expect_err, $sformatf(
          "%s: SYS_MODE %s %s", msg, mode.name(), expect_err ? "refused" : "accepted"));
  endtask

  // Polls SYS_STAT until MODE reads the mode with neither busy bit set.
  task automatic wait_settled(input sys_mode_e mode, input string msg);
    logic [31:0] stat;
    int          polls;
    polls = 0;
    do begin
      repeat (20) @(posedge ref_clk);
      read_reg(REG_SYS_STAT, stat);
      polls++;
    end while (!(stat[1:0] == mode && stat[5:4] == 2'b00) && polls < 3000);
    check(stat[1:0] == mode && stat[5:4] == 2'b00, $sformatf(
          "%s: settles in %s (SYS_STAT %h)", msg, mode.name(), stat));
  endtask

  task automatic wait_sys(input int cycles);
    repeat (cycles) @(posedge sys_clk);
  endtask

  task automatic wait_normal(input dom_vec_t mask, input string msg);
    for (int i = 0; i < 40000 && !all_normal(mask); i++) @(posedge sys_clk);
    check(all_normal(mask), {msg, ": domains NORMAL"});
  endtask

  // The shortest pulse the specification guarantees: two reference periods high.
  task automatic pulse_pin();
    @(negedge ref_clk);
    wake_pin = 1'b1;
    repeat (2) @(negedge ref_clk);
    wake_pin = 1'b0;
  endtask

  task automatic pulse_host();
    @(negedge ref_clk);
    host_wake = 1'b1;
    repeat (3) @(negedge ref_clk);
    host_wake = 1'b0;
  endtask

  function automatic logic [2:0] stat_abort(input logic [31:0] stat);
    return stat[14:12];
  endfunction

  // Every model back to its plain answers, every domain on, nothing in progress.
  task automatic mode_setup(input string name);
    logic [31:0] stat;
    bit          err;
    up_cycles     = 30;
    down_cycles   = 20;
    park_cycles   = 20;
    clk_cycles    = 3;
    reject_mode   = 1'b0;
    hot_shutdown  = 1'b0;
    therm_cool    = 1'b0;
    device_active = '0;
    wake_pin      = 1'b0;
    host_wake     = 1'b0;
    warm_rst      = 1'b0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      deny_arm[d]     = 1'b0;
      fault_arm[d]    = 1'b0;
      q_deny_arm[d]   = 1'b0;
      q_mute[d]       = 1'b0;
      down_in_idle[d] = 1'b0;
      backoff[d]      = 0;
    end
    handover_watch = 1'b0;
    mgmt_auto = 1'b1;
    @(negedge sys_clk);
    sched_target = '1;
    wait_normal('1, name);
    write_reg(REG_WAKE_EN, CAUSE_CLEAR | 32'h1, err);
    write_reg(REG_AON_TIMER, 32'h0, err);
    read_reg(REG_SYS_STAT, stat);
    check(stat[5:0] == 6'h0 && stat[9] == 1'b0, $sformatf("%s: starts in ACTIVE (%h)", name, stat));
  endtask

  // MODE TESTS
  // IDLE entered and left through one wake source; the other sources are disabled.
  task automatic test_idle(input int source, input string name);
    localparam dom_vec_t Mask = dom_vec_t'((1 << 0) | (1 << 1) | (1 << D_MGMT));
    logic [31:0] rdata;
    logic [31:0] stat;
    bit          err;
    int          events;

    mode_setup(name);
    write_reg(REG_IDLE_MASK, 32'(Mask), err);
    write_reg(REG_WAKE_EN, CAUSE_CLEAR | (source < WAKE_SRC_NUM ? 32'(1 << source) : 32'h0), err);
    // slow gates in one case, so that a step that does not wait for the clocks shows
    if (source == SRC_FIRMWARE) clk_cycles = 120;
    events = evt_pulses;
    mode_write(MODE_IDLE, 1'b0, name);
    wait_settled(MODE_IDLE, name);
    read_reg(REG_SYS_MODE, rdata);
    check(rdata == 32'(MODE_IDLE), {name, ": SYS_MODE reads IDLE"});
    check(
        idle_req == Mask && idle_clk_stop == Mask && (gated & Mask) == Mask
          && (gated & ~Mask) == '0,
        $sformatf(
        "%s: IDLE set quiesced and clocks stopped (req %h stop %h gated %h)",
        name,
        idle_req,
        idle_clk_stop,
        gated
        ));
    check(all_normal('1), {name, ": domains stay powered in IDLE"});
    repeat (10) @(posedge ref_clk);
    check(evt_pulses == events + 1, {name, ": entry event"});

    // disabled sources are ignored
    if (source != WAKE_SRC_PIN) pulse_pin();
    if (source != WAKE_SRC_HOST) pulse_host();
    repeat (60) @(posedge ref_clk);
    read_reg(REG_SYS_STAT, stat);
    read_reg(REG_WAKE_EN, rdata);
    check(stat[1:0] == MODE_IDLE && stat[5:4] == 0 && rdata[11:8] == 0, $sformatf(
          "%s: disabled sources neither wake nor record (%h %h)", name, stat, rdata));

    case (source)
      WAKE_SRC_PIN: pulse_pin();
      WAKE_SRC_HOST: pulse_host();
      WAKE_SRC_TIMER: write_reg(REG_AON_TIMER, 32'd3, err);
      WAKE_SRC_DEVICE: begin
        @(negedge sys_clk);
        device_active[1] = 1'b1;
      end
      default: mode_write(MODE_ACTIVE, 1'b0, name);
    endcase
    wait_settled(MODE_ACTIVE, name);
    device_active = '0;
    check(idle_req == '0 && idle_clk_stop == '0, {name, ": IDLE outputs dropped"});
    wait_sys(clk_cycles + 20);
    check((gated & Mask) == '0, {name, ": clocks run again"});
    read_reg(REG_WAKE_EN, rdata);
    check(rdata[11:8] == (source < WAKE_SRC_NUM ? 4'(1 << source) : 4'h0), $sformatf(
          "%s: WAKE_CAUSE %h", name, rdata[11:8]));
    read_reg(REG_SYS_STAT, stat);
    check(stat_abort(stat) == 0, {name, ": no abort"});
    write_reg(REG_WAKE_EN, CAUSE_CLEAR | 32'hF, err);
    read_reg(REG_WAKE_EN, rdata);
    check(rdata == 32'hF, $sformatf("%s: WAKE_CAUSE cleared by W1C (%h)", name, rdata));
    repeat (10) @(posedge ref_clk);
    check(evt_pulses == events + 2, {name, ": exit event"});
  endtask

  // SLEEP with a pin wake, the write rules while it runs, retention held over the whole stay.
  task automatic test_sleep();
    localparam dom_vec_t Mask = dom_vec_t'((1 << 2) | (1 << 3) | (1 << 10) | (1 << 11));
    logic [31:0] stat;
    bit          err;
    int          events;

    mode_setup("sleep");
    write_reg(REG_SLEEP_MASK, 32'(Mask), err);
    up_cycles = 400;
    pd_log.delete();
    events = evt_pulses;
    check(!mode_busy, "sleep: firmware may move targets in ACTIVE");
    mode_write(MODE_SLEEP, 1'b0, "sleep");
    read_reg(REG_SYS_STAT, stat);
    check(stat[5:0] == 6'h18, $sformatf("sleep: ACTIVE, SLEEP requested, ENTRY (%h)", stat));
    check(mode_busy, "sleep: firmware requests refused from the entry on");
    mode_write(MODE_ACTIVE, 1'b1, "sleep entry");
    mode_write(MODE_OFF, 1'b1, "sleep entry");
    wait_settled(MODE_SLEEP, "sleep");
    check(pd_log.size() == 1, "sleep: one entry request");
    if (pd_log.size() >= 1) begin
      check(
          pd_log[0].src == REQ_MODE && pd_log[0].exact && !pd_log[0].power_off
            && pd_log[0].mask == ~Mask,
          $sformatf("sleep: entry target %h", pd_log[0].mask));
      check(pd_log[0].sleep_ret == Mask, "sleep: retention forced before the request");
    end
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      check(Mask[d] ? pd_state[d] == PD_OFF : pd_state[d] == PD_NORMAL, $sformatf(
            "sleep: domain %0d state %s", d, pd_state[d].name()));
    end
    check(sleep_ret == Mask && mode_busy, "sleep: retention held in SLEEP");
    mode_write(MODE_OFF, 1'b1, "sleep");
    mode_write(MODE_SLEEP, 1'b1, "sleep");

    pulse_pin();
    repeat (40) @(posedge ref_clk);
    read_reg(REG_SYS_STAT, stat);
    check(stat[5:0] == 6'h22, $sformatf("sleep: SLEEP, ACTIVE requested, EXIT (%h)", stat));
    mode_write(MODE_ACTIVE, 1'b1, "sleep exit");
    check(sleep_ret == Mask, "sleep: retention held during the exit");
    wait_settled(MODE_ACTIVE, "sleep");
    check(!mode_busy, "sleep: firmware requests taken again in ACTIVE");
    check(pd_log.size() == 2, "sleep: one exit request");
    if (pd_log.size() >= 2) begin
      check(
          pd_log[1].src == REQ_MODE && pd_log[1].exact && !pd_log[1].power_off
            && pd_log[1].mask == '1,
          "sleep: exit restores the pre-entry targets");
    end
    check(all_normal('1), "sleep: every domain back to NORMAL before ACTIVE");
    check(sleep_ret == '0, "sleep: retention released");
    read_reg(REG_WAKE_EN, stat);
    check(stat[11:8] == 4'h1, "sleep: WAKE_CAUSE PIN");
    repeat (10) @(posedge ref_clk);
    check(evt_pulses == events + 2, "sleep: entry and exit events");
  endtask

  // OFF with a pin wake: park after every domain is off, ALL_ON after the unpark, then the
  // domains that were off go down again after MGMT is released.
  task automatic test_off(input int source);
    localparam dom_vec_t Off = dom_vec_t'((1 << 7) | (1 << 15));
    logic [31:0] stat;
    bit          err;
    int          events;

    mode_setup("off");
    write_reg(REG_WAKE_EN, CAUSE_CLEAR | 32'(1 << source), err);
    // the timer is armed before the entry and expires in OFF
    if (source == WAKE_SRC_TIMER) write_reg(REG_AON_TIMER, 32'd60, err);
    @(negedge sys_clk);
    sched_target = ~Off;
    for (int i = 0; i < 20000 && !(pd_state[7] == PD_OFF && pd_state[15] == PD_OFF); i++)
      @(posedge sys_clk);
    pd_log.delete();
    events = evt_pulses;
    mode_write(MODE_OFF, 1'b0, "off");
    wait_settled(MODE_OFF, "off");
    check(pd_log.size() == 1, "off: one entry request");
    if (pd_log.size() >= 1) begin
      check(
          pd_log[0].src == REQ_MODE && pd_log[0].exact && !pd_log[0].power_off
            && pd_log[0].mask == '0,
          "off: entry asks SYSTEM_OFF");
    end
    check(all_down() && pll_park && pll_parked, "off: every domain off and the PLLs parked");
    read_reg(REG_SYS_MODE, stat);
    check(stat == 32'(MODE_OFF), "off: SYS_MODE reads OFF");

    // a slow power-up, so that a list sent before the MGMT release would show
    up_cycles = 300;
    if (source == WAKE_SRC_PIN) pulse_pin();
    if (source == WAKE_SRC_HOST) pulse_host();
    wait_settled(MODE_ACTIVE, "off");
    check(pd_log.size() == 3, $sformatf("off: two exit requests (%0d)", pd_log.size()));
    if (pd_log.size() >= 3) begin
      check(
          pd_log[1].src == REQ_MODE && pd_log[1].exact && !pd_log[1].power_off
            && pd_log[1].mask == '1,
          "off: exit asks ALL_ON");
      check(pd_log[1].at > unpark_at, "off: ALL_ON after the PLLs are restored");
      check(
          pd_log[2].src == REQ_MODE && !pd_log[2].exact && pd_log[2].power_off
            && pd_log[2].mask == Off,
          $sformatf("off: pre-entry off list %h", pd_log[2].mask));
      check(pd_log[2].at > mgmt_rise_at && mgmt_released, "off: list after the MGMT release");
    end
    check(!pll_park && !pll_parked, "off: park released");
    check(sched_target == ~Off, "off: pre-entry targets restored");
    read_reg(REG_WAKE_EN, stat);
    check(stat[11:8] == 4'(1 << source), $sformatf("off: WAKE_CAUSE %h", stat[11:8]));
    wait_normal(~Off, "off");
    repeat (10) @(posedge ref_clk);
    check(evt_pulses == events + 2, "off: entry and exit events");
  endtask

  // Wake during the OFF entry: 0 before the first POWEROFF, 1 between, 2 during the park.
  task automatic test_off_wake(input int phase);
    string        name;
    logic  [31:0] stat;
    int           offs;
    int           events;

    name = $sformatf("off wake phase %0d", phase);
    mode_setup(name);
    down_cycles = phase == 0 ? 600 : 20;
    park_cycles = phase == 2 ? 400 : 20;
    pd_log.delete();
    poweroffs = 0;
    events = evt_pulses;
    mode_write(MODE_OFF, 1'b0, name);
    case (phase)
      0: begin
        for (int i = 0; i < 20000 && sched_target != '0; i++) @(posedge sys_clk);
        wait_sys(100);
        check(poweroffs == 0, {name, ": wake before any POWEROFF"});
      end
      1: begin
        for (int i = 0; i < 40000 && poweroffs < 3; i++) @(posedge sys_clk);
        check(poweroffs >= 3 && poweroffs < NUM_DOMAINS, {name, ": wake between POWEROFFs"});
      end
      default: begin
        for (int i = 0; i < 40000 && !pll_park; i++) @(posedge sys_clk);
        wait_sys(20);
        check(pll_park && !pll_parked, {name, ": wake while the park runs"});
      end
    endcase
    offs = poweroffs;
    pulse_pin();
    wait_settled(MODE_ACTIVE, name);
    read_reg(REG_SYS_STAT, stat);
    check(stat_abort(stat) == 3'd1 && stat[3:2] == MODE_ACTIVE, $sformatf(
          "%s: abort by wake (%h)", name, stat));
    check(
        pd_log.size() == 2 && pd_log[1].exact && pd_log[1].mask == '1 && pd_log[1].src == REQ_MODE,
        $sformatf("%s: abort asks ALL_ON (%0d requests)", name, pd_log.size()));
    if (phase == 0) check(poweroffs == 0, {name, ": the entry unwinds without a POWEROFF"});
    else check(poweroffs == offs || phase == 1, {name, ": no POWEROFF after the wake"});
    check(!pll_park && !pll_parked, {name, ": PLLs restored"});
    wait_normal('1, name);
    repeat (10) @(posedge ref_clk);
    check(evt_pulses == events + 1, {name, ": one event for the abort"});
  endtask

  // A warm reset in SLEEP starts the exit; a domain that faults on the way up still ends it.
  task automatic test_sleep_warm_fault();
    localparam dom_vec_t Mask = dom_vec_t'((1 << 4) | (1 << 12));
    logic [31:0] stat;
    bit          err;

    mode_setup("warm in SLEEP");
    write_reg(REG_SLEEP_MASK, 32'(Mask), err);
    mode_write(MODE_SLEEP, 1'b0, "warm in SLEEP");
    wait_settled(MODE_SLEEP, "warm in SLEEP");
    fault_arm[4] = 1'b1;
    @(negedge sys_clk);
    warm_rst = 1'b1;
    repeat (10) @(posedge ref_clk);
    read_reg(REG_SYS_MODE, stat);
    check(stat == 32'(MODE_ACTIVE), "warm in SLEEP: SYS_MODE reads ACTIVE");
    wait_settled(MODE_ACTIVE, "warm in SLEEP");
    @(negedge sys_clk);
    warm_rst = 1'b0;
    check(pd_state[4] == PD_FAULT && pd_state[12] == PD_NORMAL && sleep_ret == '0,
          "warm in SLEEP: exit ends with CL4 in FAULT");
    read_reg(REG_SYS_STAT, stat);
    read_reg(REG_WAKE_EN, stat);
    check(stat[11:8] == 0, "warm in SLEEP: no WAKE_CAUSE for a reset");
    @(negedge sys_clk);
    sched_target[4] = 1'b0;
    for (int i = 0; i < 1000 && pd_state[4] != PD_OFF; i++) @(posedge sys_clk);
  endtask

  task automatic test_sleep_deny();
    localparam dom_vec_t Mask = dom_vec_t'((1 << 2) | (1 << 3) | (1 << 10) | (1 << 11));
    logic [31:0] stat;
    bit          err;
    int          events;

    mode_setup("sleep deny");
    write_reg(REG_SLEEP_MASK, 32'(Mask), err);
    deny_arm[3] = 1'b1;
    down_cycles = 100;
    pd_log.delete();
    events = evt_pulses;
    mode_write(MODE_SLEEP, 1'b0, "sleep deny");
    wait_settled(MODE_ACTIVE, "sleep deny");
    read_reg(REG_SYS_STAT, stat);
    check(stat_abort(stat) == 3'd2 && stat[20:16] == 5'd3, $sformatf(
          "sleep deny: abort by a deny of CL3 (%h)", stat));
    check(pd_log.size() == 2 && pd_log[1].exact && pd_log[1].mask == '1, $sformatf(
          "sleep deny: targets restored (%0d requests)", pd_log.size()));
    check(sleep_ret == '0, "sleep deny: retention released");
    wait_normal('1, "sleep deny");
    repeat (10) @(posedge ref_clk);
    check(evt_pulses == events + 1, "sleep deny: one event");
  endtask

  task automatic test_idle_deny();
    localparam dom_vec_t Mask = dom_vec_t'((1 << 0) | (1 << 1));
    logic [31:0] stat;
    bit          err;

    mode_setup("idle deny");
    write_reg(REG_IDLE_MASK, 32'(Mask), err);
    q_deny_arm[1] = 1'b1;
    mode_write(MODE_IDLE, 1'b0, "idle deny");
    wait_settled(MODE_ACTIVE, "idle deny");
    read_reg(REG_SYS_STAT, stat);
    check(stat_abort(stat) == 3'd2 && stat[20:16] == 5'd1, $sformatf(
          "idle deny: abort by a deny of CL1 (%h)", stat));
    check(idle_req == '0 && idle_clk_stop == '0 && (gated & Mask) == '0,
          "idle deny: nothing left stopped");
  endtask

  task automatic test_refused();
    logic [31:0] stat;
    bit          err;

    mode_setup("refused");
    write_reg(REG_SLEEP_MASK, 32'(1 << D_NOC), err);
    reject_mode = 1'b1;
    mode_write(MODE_SLEEP, 1'b0, "refused");
    wait_settled(MODE_ACTIVE, "refused");
    read_reg(REG_SYS_STAT, stat);
    check(stat_abort(stat) == 3'd3, $sformatf("refused: abort REFUSED (%h)", stat));
    check(sleep_ret == '0 && sched_target == '1, "refused: nothing changed");
    reject_mode = 1'b0;
  endtask

  // The cold reset that shp_rst runs for a thermal boot request, and the boot after it.
  // The cold boot raises no SYS_MODE event, whatever the count of events before the reset.
  task automatic thermal_cold_boot(input string name);
    logic [31:0] stat;
    int          events;
    pd_log.delete();
    @(posedge ref_clk);
    cold_rst  = 1'b1;
    cold_hold = 1'b1;
    @(negedge sys_clk);
    hot_shutdown = 1'b0;
    therm_cool   = 1'b0;
    repeat (20) @(posedge ref_clk);
    #1;
    check(!pll_park && sleep_ret == '0 && idle_req == '0, {name, ": cold reset drops the outputs"});
    cold_rst  = 1'b0;
    cold_hold = 1'b0;
    events    = evt_pulses;
    wait_settled(MODE_ACTIVE, name);
    read_reg(REG_SYS_STAT, stat);
    check(stat[9] == 1'b0 && stat[3:2] == MODE_ACTIVE, $sformatf("%s: HOT clear (%h)", name, stat));
    check(
        pd_log.size() >= 1 && pd_log[0].src == REQ_BOOT && pd_log[0].exact && pd_log[0].mask == '1,
        {name, ": boot ALL_ON after the cold reset"});
    wait_normal('1, name);
    repeat (20) @(posedge ref_clk);
    check(evt_pulses == events, $sformatf("%s: %0d SYS_MODE events after the cold reset", name,
                                          evt_pulses - events));
  endtask

  // Hot shutdown: off until cool and a wake, in either order, then one thermal boot request.
  task automatic test_hot(input bit cool_first);
    string        name;
    logic  [31:0] stat;
    int           reqs;

    name = $sformatf("hot shutdown, %s first", cool_first ? "cool" : "wake");
    mode_setup(name);
    reqs = boot_reqs;
    @(negedge sys_clk);
    hot_shutdown = 1'b1;
    for (int i = 0; i < 40000 && !pll_parked; i++) @(posedge sys_clk);
    repeat (20) @(posedge ref_clk);
    read_reg(REG_SYS_STAT, stat);
    check(stat[9] == 1'b1 && stat[1:0] == MODE_OFF && all_down() && pll_park && pll_parked,
          $sformatf("%s: held off and parked (%h)", name, stat));
    mode_write(MODE_ACTIVE, 1'b1, name);
    if (cool_first) begin
      @(negedge sys_clk);
      therm_cool = 1'b1;
      repeat (100) @(posedge ref_clk);
      check(boot_reqs == reqs, {name, ": no boot while no wake has come"});
      pulse_pin();
    end else begin
      pulse_pin();
      repeat (100) @(posedge ref_clk);
      check(boot_reqs == reqs, {name, ": no boot while hot"});
      @(negedge sys_clk);
      therm_cool = 1'b1;
    end
    repeat (20) @(posedge ref_clk);
    check(boot_reqs == reqs + 1, {name, ": one thermal boot request"});
    repeat (50) @(posedge ref_clk);
    check(boot_reqs == reqs + 1, {name, ": the request is not repeated"});
    thermal_cold_boot(name);
  endtask

  task automatic test_crit_in_off_entry();
    logic [31:0] stat;
    int          reqs;

    mode_setup("crit in OFF entry");
    down_cycles = 100;
    pd_log.delete();
    reqs = boot_reqs;
    mode_write(MODE_OFF, 1'b0, "crit in OFF entry");
    for (int i = 0; i < 20000 && sched_target != '0; i++) @(posedge sys_clk);
    wait_sys(60);
    hot_shutdown = 1'b1;
    for (int i = 0; i < 40000 && !pll_parked; i++) @(posedge sys_clk);
    repeat (40) @(posedge ref_clk);
    read_reg(REG_SYS_STAT, stat);
    check(stat[9] == 1'b1 && stat[1:0] == MODE_OFF && stat[5:4] == 0, $sformatf(
          "crit in OFF entry: hot path, not OFF (%h)", stat));
    check(pd_log.size() == 1, "crit in OFF entry: no restore request");
    @(negedge sys_clk);
    therm_cool = 1'b1;
    pulse_pin();
    repeat (20) @(posedge ref_clk);
    check(boot_reqs == reqs + 1, "crit in OFF entry: thermal boot request");
    thermal_cold_boot("crit in OFF entry");
  endtask

  // A watchdog warm reset in IDLE restarts the clocks at once and returns the mode to ACTIVE.
  task automatic test_warm_in_idle();
    localparam dom_vec_t Mask = dom_vec_t'((1 << 0) | (1 << 1) | (1 << D_MGMT));
    logic [31:0] stat;
    bit          err;
    time         start;

    mode_setup("warm in IDLE");
    write_reg(REG_IDLE_MASK, 32'(Mask), err);
    mode_write(MODE_IDLE, 1'b0, "warm in IDLE");
    wait_settled(MODE_IDLE, "warm in IDLE");
    @(negedge sys_clk);
    warm_rst = 1'b1;
    start = $time;
    for (int i = 0; i < 2000 && (gated & Mask) != '0; i++) @(posedge sys_clk);
    check((gated & Mask) == '0 && $time - start < 200ns, $sformatf(
          "warm in IDLE: clocks restart within 20 reference cycles (%0t)", $time - start));
    read_reg(REG_SYS_MODE, stat);
    check(stat == 32'(MODE_ACTIVE), "warm in IDLE: SYS_MODE reads ACTIVE during the reset");
    repeat (50) @(posedge ref_clk);
    check(idle_req == '0, "warm in IDLE: Q-Channels released");
    @(negedge sys_clk);
    warm_rst = 1'b0;
    wait_settled(MODE_ACTIVE, "warm in IDLE");
    read_reg(REG_SYS_STAT, stat);
    check(stat_abort(stat) == 0, "warm in IDLE: an entered mode is left, not aborted");

    // a warm reset during the entry aborts it
    @(negedge sys_clk);
    warm_rst = 1'b1;
    mode_write(MODE_IDLE, 1'b0, "warm in IDLE entry");
    wait_settled(MODE_ACTIVE, "warm in IDLE entry");
    read_reg(REG_SYS_STAT, stat);
    check(stat_abort(stat) == 3'd4, $sformatf("warm in IDLE entry: abort WARM (%h)", stat));
    @(negedge sys_clk);
    warm_rst = 1'b0;
  endtask

  // A crit in OFF: the park stays up through the hot path, then cool and a wake boot the chip.
  int park_falls;
  always @(negedge pll_park) if (aon_rst_n && !cold_rst) park_falls++;

  task automatic test_crit_in_off();
    logic [31:0] stat;
    int          reqs;
    int          falls;

    mode_setup("crit in OFF");
    mode_write(MODE_OFF, 1'b0, "crit in OFF");
    wait_settled(MODE_OFF, "crit in OFF");
    reqs  = boot_reqs;
    falls = park_falls;
    pd_log.delete();
    @(negedge sys_clk);
    hot_shutdown = 1'b1;
    repeat (100) @(posedge ref_clk);
    read_reg(REG_SYS_STAT, stat);
    check(
        stat[9] == 1'b1 && stat[3:0] == {MODE_OFF, MODE_OFF} && pll_park && pll_parked
          && park_falls == falls && pd_log.size() == 0,
        $sformatf("crit in OFF: hot path with the PLLs kept parked (%h)", stat));
    pulse_pin();
    repeat (50) @(posedge ref_clk);
    check(boot_reqs == reqs, "crit in OFF: no boot while hot");
    @(negedge sys_clk);
    therm_cool = 1'b1;
    repeat (20) @(posedge ref_clk);
    check(boot_reqs == reqs + 1, "crit in OFF: thermal boot request once cool");
    thermal_cold_boot("crit in OFF");
  endtask

  // A crit while in IDLE: the IDLE exit runs first, so the domains can power down.
  task automatic test_crit_in_idle();
    localparam dom_vec_t Mask = dom_vec_t'((1 << 4) | (1 << 12));
    bit err;

    mode_setup("crit in IDLE");
    write_reg(REG_IDLE_MASK, 32'(Mask), err);
    mode_write(MODE_IDLE, 1'b0, "crit in IDLE");
    wait_settled(MODE_IDLE, "crit in IDLE");
    @(negedge sys_clk);
    hot_shutdown = 1'b1;
    for (int i = 0; i < 40000 && !pll_parked; i++) @(posedge sys_clk);
    check(all_down() && pll_parked && idle_req == '0, "crit in IDLE: IDLE left, all off, parked");
    @(negedge sys_clk);
    therm_cool = 1'b1;
    pulse_pin();
    repeat (20) @(posedge ref_clk);
    thermal_cold_boot("crit in IDLE");
  endtask

  // A domain of IDLE_MASK that is NORMAL with its target off stays out of the set, and a domain of
  // the set that powers down while in IDLE does not hold up the exit.
  task automatic test_idle_set_leaves();
    localparam int Periph = D_PERIPH;
    localparam dom_vec_t Mask = dom_vec_t'((1 << 0) | (1 << Periph));
    bit err;

    mode_setup("idle set leaves");
    write_reg(REG_IDLE_MASK, 32'(Mask), err);
    @(negedge sys_clk);
    backoff[Periph]      = 100000;
    sched_target[Periph] = 1'b0;
    mode_write(MODE_IDLE, 1'b0, "idle set leaves");
    wait_settled(MODE_IDLE, "idle set leaves");
    check(idle_req == dom_vec_t'(1 << 0), $sformatf(
          "idle set leaves: PERIPH, target off, is not in the set (%h)", idle_req));

    // the waiting power-down of PERIPH starts, then CL0 of the set goes down in IDLE
    @(negedge sys_clk);
    down_in_idle[Periph] = 1'b1;
    backoff[Periph]      = 0;
    for (int i = 0; i < 4000 && pd_state[Periph] != PD_OFF; i++) @(posedge sys_clk);
    @(negedge sys_clk);
    down_in_idle[0] = 1'b1;
    sched_target[0] = 1'b0;
    for (int i = 0; i < 4000 && pd_state[0] != PD_OFF; i++) @(posedge sys_clk);
    check(pd_state[Periph] == PD_OFF && pd_state[0] == PD_OFF, "idle set leaves: both off in IDLE");

    pulse_pin();
    wait_settled(MODE_ACTIVE, "idle set leaves");
    check(idle_req == '0 && idle_clk_stop == '0, "idle set leaves: IDLE outputs dropped");
    down_in_idle[0]      = 1'b0;
    down_in_idle[Periph] = 1'b0;
  endtask

  // A crit while the IDLE quiesce waits on a device that never answers: the IDLE request is held
  // until the forced power-down has taken the channel, and the hot shutdown completes.
  task automatic test_crit_in_idle_mute();
    localparam int Periph = D_PERIPH;
    localparam dom_vec_t Mask = dom_vec_t'(1 << Periph);
    logic [31:0] stat;
    bit          err;
    int          reqs;

    mode_setup("crit in IDLE quiesce");
    write_reg(REG_IDLE_MASK, 32'(Mask), err);
    q_mute[Periph] = 1'b1;
    reqs = boot_reqs;
    mode_write(MODE_IDLE, 1'b0, "crit in IDLE quiesce");
    repeat (200) @(posedge ref_clk);
    read_reg(REG_SYS_STAT, stat);
    check(stat[4] == 1'b1 && idle_req == Mask, $sformatf(
          "crit in IDLE quiesce: entry waits on the mute device (%h)", stat));
    handover_watch = 1'b1;
    @(negedge sys_clk);
    hot_shutdown = 1'b1;
    for (int i = 0; i < 40000 && !pll_parked; i++) @(posedge sys_clk);
    check(all_down() && pll_parked && idle_req == '0, "crit in IDLE quiesce: all off and parked");
    handover_watch = 1'b0;
    q_mute[Periph] = 1'b0;
    @(negedge sys_clk);
    therm_cool = 1'b1;
    pulse_pin();
    repeat (20) @(posedge ref_clk);
    check(boot_reqs == reqs + 1, "crit in IDLE quiesce: thermal boot request");
    thermal_cold_boot("crit in IDLE quiesce");
  endtask

  // A pin wake swept over the reference cycles after the SYS_MODE write: a wake that is recorded
  // always ends the transition in ACTIVE.
  task automatic test_entry_wake_sweep(input sys_mode_e mode);
    localparam dom_vec_t Mask = dom_vec_t'((1 << 5) | (1 << 13));
    string        name;
    logic  [31:0] stat;
    logic  [31:0] wake;
    bit           err;
    int           polls;

    for (int offset = 0; offset <= 30; offset++) begin
      name = $sformatf("%s entry, wake %0d cycles after the write", mode.name(), offset);
      mode_setup(name);
      write_reg(REG_SLEEP_MASK, 32'(Mask), err);
      mode_write(mode, 1'b0, name);
      repeat (offset) @(posedge ref_clk);
      pulse_pin();
      polls = 0;
      do begin
        repeat (20) @(posedge ref_clk);
        read_reg(REG_SYS_STAT, stat);
        polls++;
      end while (stat[5:4] != 2'b00 && polls < 3000);
      read_reg(REG_WAKE_EN, wake);
      check(stat[5:4] == 2'b00, {name, ": transition ends"});
      if (wake[8]) begin
        check(stat[1:0] == MODE_ACTIVE, $sformatf("%s: recorded wake ends in ACTIVE (%h)", name, stat));
      end
      if (stat[1:0] != MODE_ACTIVE) begin
        mode_write(MODE_ACTIVE, 1'b0, name);
        wait_settled(MODE_ACTIVE, name);
      end
      wait_normal('1, name);
    end
  endtask

  task automatic test_cold_in_off_entry();
    mode_setup("cold in OFF entry");
    down_cycles = 200;
    mode_write(MODE_OFF, 1'b0, "cold in OFF entry");
    for (int i = 0; i < 20000 && sched_target != '0; i++) @(posedge sys_clk);
    wait_sys(40);
    thermal_cold_boot("cold in OFF entry");
  endtask

  task automatic test_brownout_in_sleep_entry();
    localparam dom_vec_t Mask = dom_vec_t'((1 << 5) | (1 << 13));
    bit err;

    mode_setup("brownout in SLEEP entry");
    write_reg(REG_SLEEP_MASK, 32'(Mask), err);
    down_cycles = 300;
    mode_write(MODE_SLEEP, 1'b0, "brownout in SLEEP entry");
    for (int i = 0; i < 20000 && sched_target == '1; i++) @(posedge sys_clk);
    wait_sys(40);
    check(sleep_ret == Mask, "brownout in SLEEP entry: entry running");
    run_boot("brownout in SLEEP entry", programmed(8'h5A, 7'd10, 24'h0));
  endtask

  // BOOT CASES
  // Expected values follow the OTP rules of the always-on specification.
  typedef struct {
    logic [7:0] trim;
    logic [6:0] div;
    dom_vec_t   list;
    logic [7:0] stat;
    int         reads1;
  } boot_expect_t;

  function automatic boot_expect_t expect_boot(input otp_cfg_t cfg);
    boot_expect_t e;
    e.trim   = 8'h80;
    e.div    = 7'd4;
    e.list   = '0;
    e.stat   = 8'h01;
    e.reads1 = 1;
    if (cfg.mute0) begin
      e.stat[2] = 1'b1;
    end else if (cfg.err0) begin
      e.stat[1] = 1'b1;
    end else if (!cfg.word0[31]) begin
      e.stat[5] = 1'b1;
      e.reads1  = 0;
    end else begin
      e.trim = cfg.word0[7:0];
      // Boot dividers 1 to 3 would run the untrimmed RO above 375 MHz
      if (cfg.word0[14:8] < 4 || cfg.word0[14:8] > 64) e.stat[6] = 1'b1;
      else e.div = cfg.word0[14:8];
    end
    if (e.reads1 == 1) begin
      if (cfg.mute1) e.stat[4] = 1'b1;
      else if (cfg.err1) e.stat[3] = 1'b1;
      else e.list = cfg.word1[23:0];
    end
    if (e.list != 0 && reject_list) e.stat[7] = 1'b1;
    return e;
  endfunction

  task automatic run_boot(input string name, input otp_cfg_t cfg);
    boot_expect_t        e;
    logic         [31:0] rdata;
    bit                  err;
    int                  requests;
    int                  wait_cycles;

    otp_cfg      = cfg;
    otp_reads[0] = 0;
    otp_reads[1] = 0;
    pd_log.delete();
    e = expect_boot(cfg);

    mgmt_auto = 1'b0;
    aon_rst_n = 1'b0;
    mgmt_released = 1'b0;
    repeat (3) @(posedge ref_clk);
    #1;
    check(sleep_ret == '0 && !pll_park && idle_req == '0 && idle_clk_stop == '0 && !therm_boot_req,
          {name, ": mode outputs low in reset"});
    #1;
    check(ro_en && ro_trim == 8'h80 && ro_div == 7'd32 && !boot_release, {
          name, ": POR state untrimmed, RO/32, core held"});
    aon_rst_n   = 1'b1;

    wait_cycles = 0;
    while (!boot_release && wait_cycles < 2000) begin
      wait_cycles++;
      @(posedge ref_clk);
      #1;
      check(!pd_req.valid, {name, ": no request before release"});
    end
    check(boot_release, {name, ": core released"});
    check(ro_trim == e.trim && ro_div == e.div, $sformatf(
          "%s: trim %h div %0d, expected %h %0d", name, ro_trim, ro_div, e.trim, e.div));
    check(ro_div_reloaded, {name, ": released only with the divider reloaded"});
    check(otp_reads[0] == 1 && otp_reads[1] == e.reads1, $sformatf(
          "%s: OTP reads %0d %0d", name, otp_reads[0], otp_reads[1]));
    if (cfg.mute0)
      check(otp_req_cycles[0] == 64, $sformatf(
            "%s: timeout after 64 cycles (%0d)", name, otp_req_cycles[0]));
    if (cfg.mute1)
      check(otp_req_cycles[1] == 64, $sformatf(
            "%s: timeout after 64 cycles (%0d)", name, otp_req_cycles[1]));

    // ALL_ON first, list only after MGMT is out of reset
    wait_cycles = 0;
    while (pd_log.size() == 0 && wait_cycles < 2000) begin
      wait_cycles++;
      @(posedge sys_clk);
    end
    check(pd_log.size() == 1, {name, ": one boot request"});
    if (pd_log.size() >= 1) begin
      check(
          pd_log[0].mask == '1 && pd_log[0].exact && !pd_log[0].power_off && pd_log[0].src == REQ_BOOT,
          {name, ": ALL_ON exact from the boot source"});
      check(pd_log[0].at > core_release_at, {
            name, ": request reaches the scheduler after core release"});
    end
    repeat (200) @(posedge ref_clk);
    check(pd_log.size() == 1, {name, ": list waits for the MGMT release"});
    win(1'b0, REG_SYS_STAT, '0, rdata, err);
    check(!err && rdata[8] == 1'b0, {name, ": boot not done before the list"});
    win(1'b1, REG_SYS_MODE, 32'(MODE_IDLE), rdata, err);
    check(err, {name, ": SYS_MODE refused before the boot is done"});
    mgmt_released = 1'b1;
    repeat (60) @(posedge ref_clk);
    requests = e.list != 0 ? 2 : 1;
    check(pd_log.size() == requests, $sformatf(
          "%s: %0d requests, expected %0d", name, pd_log.size(), requests));
    if (requests == 2 && pd_log.size() == 2) begin
      check(
          pd_log[1].mask == e.list && !pd_log[1].exact && pd_log[1].power_off
            && pd_log[1].src == REQ_BOOT,
          {name, ": list submitted as a boot power-down"});
    end

    win(1'b0, REG_OTP_STAT, '0, rdata, err);
    check(!err && rdata == 32'(e.stat), $sformatf(
          "%s: OTP_STAT %h, expected %h", name, rdata, e.stat));
    win(1'b0, REG_OTP_PDLIST, '0, rdata, err);
    check(!err && rdata == 32'(e.list), $sformatf("%s: OTP_PDLIST %h", name, rdata));
    win(1'b0, REG_RO_DIV, '0, rdata, err);
    check(!err && rdata == 32'(e.div), $sformatf("%s: RO_DIV reads %0d", name, rdata));
    win(1'b0, REG_RO_TRIM, '0, rdata, err);
    check(!err && rdata == 32'(e.trim), $sformatf("%s: RO_TRIM reads %h", name, rdata));
    win(1'b0, REG_SYS_STAT, '0, rdata, err);
    check(!err && rdata == 32'h100, $sformatf("%s: SYS_STAT boot done, ACTIVE (%h)", name, rdata));
  endtask

  function automatic otp_cfg_t programmed(input logic [7:0] trim, input logic [6:0] div,
                                          input dom_vec_t list);
    otp_cfg_t cfg;
    cfg = '{
        word0: {1'b1, 15'h0, 1'b0, div, trim},
        word1: {8'h0, list},
        err0: 0,
        err1: 0,
        mute0: 0,
        mute1: 0,
        latency: 2
    };
    return cfg;
  endfunction

  // WINDOW AND MODE TESTS
  task automatic test_window();
    logic [31:0] rdata;
    bit          err;
    int          pulses;
    int          events;

    win(1'b0, REG_RST_STAGE_CYCLES, '0, rdata, err);
    check(!err && rdata == 8 && rst_stage_cycles == 8, "RST_STAGE_CYCLES resets to 8");
    win(1'b1, REG_RST_STAGE_CYCLES, 32'h21, rdata, err);
    repeat (2) @(posedge ref_clk);
    check(!err && rst_stage_cycles == 8'h21, "RST_STAGE_CYCLES drives the reset unit");
    win(1'b1, REG_RST_CFG, 32'h2, rdata, err);
    repeat (2) @(posedge ref_clk);
    check(!rst_wdog_cold && rst_dbg_cold, "RST_CFG drives the cold selects");
    win(1'b0, REG_RST_CAUSE, '0, rdata, err);
    check(!err && rdata == 32'(CAUSE_WDOG), "RST_CAUSE reads the cause log");
    win(1'b1, REG_RST_CAUSE, 32'h0, rdata, err);
    check(err, "RST_CAUSE is read-only");
    win(1'b0, 12'h168, '0, rdata, err);
    check(err, "unmapped window offset");
    win(1'b0, REG_WAKE_EN, '0, rdata, err);
    check(!err && rdata == 1, "WAKE_EN resets to the pin");

    // software reset request
    pulses = sw_pulses;
    win(1'b1, REG_RST_REQ, 32'h3, rdata, err);
    check(err, "RST_REQ 3 refused");
    win(1'b1, REG_RST_REQ, 32'h0, rdata, err);
    check(!err, "RST_REQ 0 accepted");
    repeat (40) @(posedge ref_clk);
    check(sw_pulses == pulses, "no reset request for 0 or 3");
    fork
      win(1'b1, REG_RST_REQ, 32'h2, rdata, err);
      begin
        int cycles;
        cycles = 0;
        while (!sw_rst_req_valid) begin
          @(posedge ref_clk);
          #1;
          cycles++;
        end
        check(sw_rst_req == RST_REQ_WARM, "warm reset requested");
        check(cycles >= 32, $sformatf("reset request delayed after the write (%0d)", cycles));
      end
    join
    repeat (4) @(posedge ref_clk);
    check(sw_pulses == pulses + 1, "one reset request pulse");
    win(1'b0, REG_RST_REQ, '0, rdata, err);
    check(!err && rdata == 0, "RST_REQ reads 0");

    // RO settings
    win(1'b1, REG_RO_DIV, 32'd0, rdata, err);
    check(err, "RO_DIV 0 refused");
    win(1'b1, REG_RO_DIV, 32'd65, rdata, err);
    check(err, "RO_DIV 65 refused");
    for (int div = 1; div <= 3; div++) begin
      win(1'b1, REG_RO_DIV, 32'(div), rdata, err);
      check(err, $sformatf("RO_DIV %0d refused", div));
      win(1'b0, REG_RO_DIV, '0, rdata, err);
      check(!err && rdata != 32'(div) && ro_div != RO_DIV_W'(div),
            $sformatf("RO_DIV %0d left the divider as it was", div));
    end
    win(1'b1, REG_RO_DIV, 32'h104, rdata, err);
    check(err, "RO_DIV with a bit set above the field refused");
    win(1'b1, REG_RO_DIV, 32'd4, rdata, err);
    repeat (2) @(posedge ref_clk);
    check(!err && ro_div == 4, "RO_DIV 4 applied");
    win(1'b1, REG_RO_DIV, 32'd64, rdata, err);
    repeat (2) @(posedge ref_clk);
    check(!err && ro_div == 64, "RO_DIV 64 applied");
    win(1'b1, REG_RO_TRIM, 32'h3C, rdata, err);
    repeat (2) @(posedge ref_clk);
    check(!err && ro_trim == 8'h3C, "RO_TRIM applied");

    // masks hold their values
    win(1'b1, REG_IDLE_MASK, 32'hFFFF_FFFF, rdata, err);
    win(1'b0, REG_IDLE_MASK, '0, rdata, err);
    check(rdata == 32'h00FF_FFFF, "IDLE_MASK holds 24 bits");
    win(1'b1, REG_SLEEP_MASK, 32'h12_3456, rdata, err);
    win(1'b0, REG_SLEEP_MASK, '0, rdata, err);
    check(rdata == 32'h12_3456, "SLEEP_MASK");

    // AON timer counts down once per microsecond
    win(1'b1, REG_AON_TIMER, 32'd5, rdata, err);
    repeat (250) @(posedge ref_clk);
    win(1'b0, REG_AON_TIMER, '0, rdata, err);
    check(rdata == 3 || rdata == 2, $sformatf("AON_TIMER after 2.5 us (%0d)", rdata));
    repeat (600) @(posedge ref_clk);
    win(1'b0, REG_AON_TIMER, '0, rdata, err);
    check(rdata == 0, "AON_TIMER stops at 0");

    // system mode: an ACTIVE write in ACTIVE starts nothing and raises one event
    events = evt_pulses;
    win(1'b1, REG_SYS_MODE, 32'(MODE_ACTIVE), rdata, err);
    check(!err, "SYS_MODE ACTIVE accepted in ACTIVE");
    win(1'b0, REG_SYS_STAT, '0, rdata, err);
    check(rdata == 32'h100, $sformatf("SYS_STAT ACTIVE, nothing in progress (%h)", rdata));
    repeat (10) @(posedge ref_clk);
    check(evt_pulses == events + 1, "one SYS_MODE event");
    check(idle_req == '0 && !pll_park && sleep_ret == '0, "no mode actions");
  endtask

  task automatic test_tick();
    int refs;
    int syss;
    int period;
    @(posedge ref_clk iff us_tick_ref);
    period = 0;
    do begin
      @(posedge ref_clk);
      period++;
    end while (!us_tick_ref);
    check(period == 100, $sformatf("tick period %0d reference cycles", period));
    refs = ref_ticks;
    syss = sys_ticks;
    repeat (1000) @(posedge ref_clk);
    check(ref_ticks - refs == 10, "ten reference ticks in 10 us");
    check(sys_ticks - syss inside {[9 : 11]}, $sformatf("sys ticks follow (%0d)", sys_ticks - syss
          ));
  endtask

  task automatic test_cold_reset();
    int reads;
    reads = otp_reads[0] + otp_reads[1];
    pd_log.delete();
    @(posedge ref_clk);
    cold_rst      = 1'b1;
    cold_hold     = 1'b1;
    mgmt_released = 1'b0;
    repeat (20) @(posedge ref_clk);
    #1;
    check(boot_release, "boot_release stays up in a cold reset");
    cold_rst  = 1'b0;
    cold_hold = 1'b0;
    repeat (100) @(posedge ref_clk);
    check(pd_log.size() == 1 && pd_log[0].mask == '1 && pd_log[0].exact,
          "cold reset requests ALL_ON again");
    mgmt_released = 1'b1;
    repeat (60) @(posedge ref_clk);
    check(pd_log.size() == 2, $sformatf("two requests after the cold reset (%0d)", pd_log.size()));
    if (pd_log.size() >= 2) begin
      check(pd_log[1].power_off && pd_log[1].mask == otp_cfg.word1[23:0], $sformatf(
            "list submitted again after the cold reset (%h)", pd_log[1].mask));
    end
    check(otp_reads[0] + otp_reads[1] == reads, "OTP not read again on a cold reset");
  endtask

  initial begin
    otp_cfg_t cfg;
    errors = 0;
    checks = 0;
    bus_valid = 1'b0;
    bus_req = '0;
    cold_rst = 1'b0;
    cold_hold = 1'b0;
    warm_rst = 1'b0;
    mgmt_released = 1'b0;
    reject_list = 1'b0;
    instant_reload = 1'b0;
    sw_pulses = 0;
    evt_pulses = 0;
    ref_ticks = 0;
    sys_ticks = 0;
    aon_rst_n = 1'b0;
    mgmt_auto = 1'b0;
    reject_mode = 1'b0;
    wake_pin = 1'b0;
    host_wake = 1'b0;
    hot_shutdown = 1'b0;
    therm_cool = 1'b0;
    device_active = '0;
    up_cycles = 30;
    down_cycles = 20;
    park_cycles = 20;
    clk_cycles = 3;
    poweroffs = 0;
    boot_reqs = 0;
    park_falls = 0;
    monitor_errors = 0;
    handover_watch = 1'b0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      deny_arm[d]     = 1'b0;
      fault_arm[d]    = 1'b0;
      q_deny_arm[d]   = 1'b0;
      q_mute[d]       = 1'b0;
      down_in_idle[d] = 1'b0;
    end

    run_boot("programmed", programmed(8'h5A, 7'd10, 24'h20_0088));
    test_window();
    test_tick();
    test_cold_reset();

    run_boot("modes", programmed(8'h5A, 7'd10, 24'h0));
    test_idle(WAKE_SRC_PIN, "idle, pin wake");
    test_idle(WAKE_SRC_HOST, "idle, host wake");
    test_idle(WAKE_SRC_TIMER, "idle, timer wake");
    test_idle(WAKE_SRC_DEVICE, "idle, device wake");
    test_idle(SRC_FIRMWARE, "idle, firmware exit");
    test_sleep();
    test_off(WAKE_SRC_PIN);
    test_off(WAKE_SRC_HOST);
    test_off(WAKE_SRC_TIMER);
    test_sleep_warm_fault();
    test_off_wake(0);
    test_off_wake(1);
    test_off_wake(2);
    test_sleep_deny();
    test_idle_deny();
    test_refused();
    test_hot(1'b0);
    test_hot(1'b1);
    test_crit_in_off_entry();
    test_crit_in_off();
    test_crit_in_idle();
    test_idle_set_leaves();
    test_crit_in_idle_mute();
    test_entry_wake_sweep(MODE_SLEEP);
    test_entry_wake_sweep(MODE_OFF);
    test_warm_in_idle();
    test_cold_in_off_entry();
    test_brownout_in_sleep_entry();

    cfg = programmed(8'h11, 7'd32, 24'h0);
    instant_reload = 1'b1;
    run_boot("same divider, empty list", cfg);
    instant_reload = 1'b0;

    cfg = programmed(8'h33, 7'd0, 24'h00_0F00);
    run_boot("divider 0", cfg);
    cfg = programmed(8'h44, 7'd65, 24'h00_0001);
    run_boot("divider 65", cfg);
    for (int div = 1; div <= 3; div++) begin
      cfg = programmed(8'h45, 7'(div), 24'h00_0001);
      run_boot($sformatf("divider %0d", div), cfg);
    end
    cfg = programmed(8'h46, 7'd4, 24'h00_0001);
    run_boot("divider 4", cfg);

    cfg = programmed(8'h55, 7'd8, 24'h10_0000);
    cfg.word0[31] = 1'b0;
    run_boot("blank", cfg);

    cfg = programmed(8'h66, 7'd8, 24'h00_00F0);
    cfg.err0 = 1'b1;
    run_boot("word 0 error", cfg);

    cfg = programmed(8'h77, 7'd8, 24'h00_00F0);
    cfg.mute0 = 1'b1;
    cfg.latency = 0;
    run_boot("word 0 timeout", cfg);

    cfg = programmed(8'h88, 7'd16, 24'h00_00F0);
    cfg.err1 = 1'b1;
    run_boot("word 1 error", cfg);

    cfg = programmed(8'h99, 7'd16, 24'h00_00F0);
    cfg.mute1 = 1'b1;
    run_boot("word 1 timeout", cfg);

    reject_list = 1'b1;
    cfg = programmed(8'hAA, 7'd2, 24'h20_0000);
    cfg.latency = 0;
    run_boot("rejected list", cfg);
    reject_list = 1'b0;

    sys_half = 16.0;
    run_boot("slow boot clock", programmed(8'hBB, 7'd6, 24'h00_8000));
    test_tick();

    errors += monitor_errors;
    check(entry_writes > 30, $sformatf("accepted entry writes seen by the busy check (%0d)",
                                       entry_writes));
    report("aon");
    $finish;
  end

  initial begin
    #60ms;
    $display("TEST FAILED aon (watchdog)");
    $finish;
  end

endmodule
