// Self-checking testbench of the always-on controller: boot, OTP defaults, window, tick and mode.
`timescale 1ns / 1ps

module shp_aon_tb;

  import shp_pkg::*;

  int errors;
  int checks;

  task automatic check(input bit cond, input string msg);
    checks++;
    if (!cond) begin
      errors++;
      $error("check failed: %s", msg);
    end
  endtask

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
  logic                          otp_req;
  logic         [OTP_ADDR_W-1:0] otp_addr;
  logic                          otp_ack;
  logic         [          31:0] otp_rdata;
  logic                          otp_err;
  logic                          ro_en;
  logic         [ RO_TRIM_W-1:0] ro_trim;
  logic         [  RO_DIV_W-1:0] ro_div;
  logic                          ro_div_reloaded;
  logic                          us_tick_ref;
  logic                          us_tick_sys;
  logic                          bus_valid;
  aon_bus_req_t                  bus_req;
  logic                          bus_done;
  aon_bus_rsp_t                  bus_rsp;
  logic                          irq_evt;
  logic                          boot_release;
  logic                          cold_rst;
  logic                          warm_rst;
  logic                          mgmt_released;
  rst_req_e                      sw_rst_req;
  logic                          sw_rst_req_valid;
  logic                          rst_wdog_cold;
  logic                          rst_dbg_cold;
  logic         [           7:0] rst_stage_cycles;
  pd_req_t                       pd_req;
  req_src_e                      pd_src;
  pd_rsp_t                       pd_rsp;
  dom_vec_t                      idle_req;
  logic                          pll_park;

  shp_aon_ctl u_dut (
      .ref_clk_i          (ref_clk),
      .aon_por_ni         (aon_rst_n),
      .aon_rst_ni         (aon_rst_n),
      .sys_clk_i          (sys_clk),
      .core_rst_ni        (core_rst_n),
      .wake_pin_i         (1'b0),
      .host_wake_i        (1'b0),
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
      .pd_target_i        ('0),
      .pd_state_i         ('0),
      .lpi_wake_i         ('0),
      .idle_req_o         (idle_req),
      .idle_ack_i         ('0),
      .pll_park_o         (pll_park),
      .pll_parked_i       (1'b0),
      .hot_shutdown_i     (1'b0),
      .hot_shutdown_done_i(1'b0)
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
  typedef struct {
    dom_vec_t mask;
    bit       power_off;
    bit       exact;
    req_src_e src;
    time      at;
  } pd_rec_t;

  pd_rec_t pd_log      [$];
  bit      reject_list;

  initial begin
    pd_rsp = '0;
    forever begin
      @(negedge sys_clk);
      if (core_rst_n && pd_req.valid && !pd_rsp.done) begin
        pd_rec_t rec;
        rec.mask      = pd_req.mask;
        rec.power_off = pd_req.power_off;
        rec.exact     = pd_req.exact;
        rec.src       = pd_src;
        rec.at        = $time;
        pd_log.push_back(rec);
        repeat (4) @(negedge sys_clk);
        pd_rsp.done     = 1'b1;
        pd_rsp.accepted = !(reject_list && pd_req.power_off);
        @(negedge sys_clk);
        pd_rsp = '0;
      end
    end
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

  // EVENT COUNTERS
  int sw_pulses;
  int evt_pulses;
  int ref_ticks;
  int sys_ticks;

  always @(posedge ref_clk) if (aon_rst_n && sw_rst_req_valid) sw_pulses++;
  always @(posedge sys_clk) if (core_rst_n && irq_evt) evt_pulses++;
  always @(posedge ref_clk) if (aon_rst_n && us_tick_ref) ref_ticks++;
  always @(posedge sys_clk) if (core_rst_n && us_tick_sys) sys_ticks++;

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
      if (cfg.word0[14:8] == 0 || cfg.word0[14:8] > 64) e.stat[6] = 1'b1;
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

    aon_rst_n = 1'b0;
    mgmt_released = 1'b0;
    repeat (3) @(posedge ref_clk);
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

    // system mode: only ACTIVE is entered
    events = evt_pulses;
    win(1'b1, REG_SYS_MODE, 32'(MODE_SLEEP), rdata, err);
    check(!err, "SYS_MODE SLEEP accepted");
    win(1'b0, REG_SYS_MODE, '0, rdata, err);
    check(rdata == 32'(MODE_SLEEP), "SYS_MODE reads back SLEEP");
    win(1'b0, REG_SYS_STAT, '0, rdata, err);
    check(rdata == 32'h118, $sformatf("SYS_STAT ACTIVE, SLEEP requested, not entered (%h)", rdata));
    repeat (10) @(posedge ref_clk);
    check(evt_pulses == events + 1, "one SYS_MODE event");
    check(idle_req == '0 && !pll_park, "no mode actions");
    win(1'b1, REG_SYS_MODE, 32'(MODE_ACTIVE), rdata, err);
    win(1'b0, REG_SYS_STAT, '0, rdata, err);
    check(rdata == 32'h100, "ACTIVE entered");
    repeat (10) @(posedge ref_clk);
    check(evt_pulses == events + 2, "a second SYS_MODE event");

    // warm reset returns to ACTIVE
    win(1'b1, REG_SYS_MODE, 32'(MODE_OFF), rdata, err);
    @(negedge sys_clk);
    warm_rst = 1'b1;
    repeat (5) @(posedge ref_clk);
    @(negedge sys_clk);
    warm_rst = 1'b0;
    repeat (5) @(posedge ref_clk);
    win(1'b0, REG_SYS_MODE, '0, rdata, err);
    check(rdata == 32'(MODE_ACTIVE), "warm reset returns SYS_MODE to ACTIVE");
    win(1'b0, REG_SYS_STAT, '0, rdata, err);
    check(rdata == 32'h100, "warm reset clears NOT_ENTERED");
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

    run_boot("programmed", programmed(8'h5A, 7'd10, 24'h20_0088));
    test_window();
    test_tick();
    test_cold_reset();

    cfg = programmed(8'h11, 7'd32, 24'h0);
    instant_reload = 1'b1;
    run_boot("same divider, empty list", cfg);
    instant_reload = 1'b0;

    cfg = programmed(8'h33, 7'd0, 24'h00_0F00);
    run_boot("divider 0", cfg);
    cfg = programmed(8'h44, 7'd65, 24'h00_0001);
    run_boot("divider 65", cfg);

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

    if (checks == 0) errors++;
    if (errors == 0) $display("TEST PASSED aon (%0d checks)", checks);
    else $display("TEST FAILED aon (%0d errors)", errors);
    $finish;
  end

  initial begin
    #5ms;
    $display("TEST FAILED aon (watchdog)");
    $finish;
  end

endmodule
