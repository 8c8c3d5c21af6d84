// Clock-domain resets in mid-traffic and the first access after each, at the PRCM top level.

localparam logic [31:0] RT_BACKOFF_RESET   = 32'h100;
localparam int unsigned RT_PIN_REF_CYCLES  = 20;       // POR and brownout pulse width
localparam int unsigned RT_WDOG_REF_CYCLES = 4;
localparam realtime     RT_DONE_LIMIT      = 200us;    // a held transfer must end by then
localparam int unsigned RT_EDGES           = 256;
localparam int unsigned RT_ATTEMPTS        = 4;
localparam realtime     RT_WARM_PULSE      = 20ns;     // watchdog and debug pulse of a warm reset
localparam realtime     RT_RESET_LIMIT     = 100us;    // request to MGMT reset, and on to its release

// The cold sequence holds the core for the 8 cycles of cold_rst_o and then for the 8-cycle
// first extender. After POR or brownout at least the extender and the two release flops run.
localparam int unsigned RT_COLD_HELD_REF = 16;
localparam int unsigned RT_AON_HELD_REF  = 10;

localparam logic [APB_ADDR_W-1:0] RT_WINDOW[13] = '{
  REG_RST_REQ, REG_RST_CAUSE, REG_RST_CFG, REG_RST_STAGE_CYCLES, REG_SYS_MODE, REG_SYS_STAT,
  REG_IDLE_MASK, REG_SLEEP_MASK, REG_WAKE_EN, REG_OTP_STAT, REG_OTP_PDLIST, REG_RO_TRIM, REG_RO_DIV
};

typedef enum int {
  RT_IDLE,    // the transfer had not started
  RT_SETUP,
  RT_WAIT,
  RT_READY,   // PREADY high, not yet sampled by the master
  RT_DONE     // completed before the reset
} rt_phase_e;

typedef struct {
  bit                    write;
  logic [APB_ADDR_W-1:0] addr;
  logic [31:0]           data;
  rt_phase_e             phase;
  int                    cycle;   // sys cycle of the transfer for the reset, from the end if negative
} rt_point_t;

// ALWAYS-ON WINDOW MODEL
// The mode model holds the masks, WAKE_EN, SYS_STAT and the cause. The other window registers
// are kept here.
class rt_window_model;
  shp_ref_model::shp_power_model power;
  shp_ref_modes::shp_mode_model  mode;
  logic [1:0]  rst_cfg;
  logic [7:0]  stage_cycles;
  logic [31:0] timer;
  realtime     timer_loaded;
  logic [7:0]  ro_trim;
  logic [6:0]  ro_div;

  function new();
    power = new();
    mode  = new(power);
    reset_always_on(CAUSE_POR);
  endfunction

  // POR or brownout, then a boot from a blank OTP
  function void reset_always_on(rst_cause_e cause);
    mode.reset_always_on();
    reset_cold(cause);
    rst_cfg      = '0;
    stage_cycles = 8'h8;
    timer        = '0;
    timer_loaded = $realtime;
    ro_trim      = RO_TRIM_DEFAULT;
    ro_div       = RO_DIV_DEFAULT;
  endfunction

  function void reset_cold(rst_cause_e cause);
    mode.reset_cold();
    mode.cause = cause;
  endfunction

  // A warm reset keeps every window register and writes the cause
  function void reset_warm(rst_cause_e cause);
    mode.cause = cause;
  endfunction

  function void booted();
    power.reset_cold();
    void'(power.boot('0));
    mode.booted();
  endfunction

  // A write that passed the bus checks; 0 when the always-on side refuses it
  function bit write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
    case (addr)
      REG_RST_CFG:          rst_cfg = data[1:0];
      REG_RST_STAGE_CYCLES: stage_cycles = data[7:0];
      REG_IDLE_MASK:        mode.idle_mask = data[NUM_DOMAINS-1:0];
      REG_SLEEP_MASK:       mode.sleep_mask = data[NUM_DOMAINS-1:0];
      REG_WAKE_EN: begin
        mode.wake_en    = data[3:0];
        mode.wake_cause = mode.wake_cause & ~data[11:8];
      end
      REG_AON_TIMER: begin
        timer        = data;
        timer_loaded = $realtime;
      end
      REG_RO_TRIM:          ro_trim = data[7:0];
      REG_RO_DIV: begin
        if (data[6:0] < 7'd4 || data[6:0] > 7'd64) return 1'b0;
        ro_div = data[6:0];
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // Expected read word and the bits that hold a defined value
  function logic [31:0] expected(logic [APB_ADDR_W-1:0] addr, output logic [31:0] mask);
    mask = '1;
    case (addr)
      REG_RST_CAUSE:        return 32'(mode.cause);
      REG_RST_CFG:          return 32'(rst_cfg);
      REG_RST_STAGE_CYCLES: return 32'(stage_cycles);
      REG_SYS_MODE:         return 32'(mode.requested);
      REG_SYS_STAT: begin
        mask = mode.sys_stat_mask();
        return mode.sys_stat();
      end
      REG_IDLE_MASK:        return 32'(mode.idle_mask);
      REG_SLEEP_MASK:       return 32'(mode.sleep_mask);
      REG_WAKE_EN:          return mode.wake_en_word();
      REG_OTP_STAT:         return OTP_STAT_DONE | OTP_STAT_BLANK;
      REG_RO_TRIM:          return 32'(ro_trim);
      REG_RO_DIV:           return 32'(ro_div);
      default:              return '0;   // RST_REQ is write-only, OTP_PDLIST empty
    endcase
  endfunction
endclass

rt_window_model rt_window = new();

// BUS AND PIN RECORDS
bit          rt_busy = 1'b0;
bit          rt_err;
logic [31:0] rt_rdata;
realtime     rt_launch_time;
realtime     rt_done_time;
realtime     rt_duration;    // longest undisturbed window write, setup edge to completion
int unsigned rt_window_cycles;

realtime     rt_edge_time[RT_EDGES];
longint      rt_edge_count = 0;

always @(posedge sys_clk) begin
  rt_edge_time[rt_edge_count % RT_EDGES] = $realtime;
  rt_edge_count++;
end

typedef struct {
  realtime at;
  logic    level;
} rt_level_t;

rt_level_t  rt_pready_log[$];
logic       rt_pready_start;
logic [7:0] rt_trim_seen[$];

always @(pready) rt_pready_log.push_back('{$realtime, pready});
always @(ro_trim) rt_trim_seen.push_back(ro_trim);

// MGMT and HOST reset pins
realtime     rt_mgmt_fall  = 0;
realtime     rt_mgmt_rise  = 0;
int unsigned rt_host_falls = 0;

always @(negedge rst_n[R_MGMT]) rt_mgmt_fall = $realtime;
always @(posedge rst_n[R_MGMT]) rt_mgmt_rise = $realtime;
always @(negedge rst_n[R_HOST]) rt_host_falls++;

// Reset timing learned from earlier cold resets of the same test
realtime rt_cold_latency = 0;   // watchdog pulse to the core reset
realtime rt_hold_after   = 0;   // core reset to the ref edge at which the core hold drops

// SHARED STEPS
class rt_steps;

  // CLOCK RECORD
  static function realtime last_edge();
    return rt_edge_time[(rt_edge_count - 1) % RT_EDGES];
  endfunction

  static function realtime period();
    return (last_edge() - rt_edge_time[(rt_edge_count - 17) % RT_EDGES]) / 16.0;
  endfunction

  // sys edges after the first time up to and including the second
  static function int edges_between(realtime first, realtime second);
    int count;
    count = 0;
    for (int i = 0; i < RT_EDGES && i < rt_edge_count; i++) begin
      realtime stamp;
      stamp = rt_edge_time[(rt_edge_count - 1 - i) % RT_EDGES];
      if (stamp > first && stamp <= second) count++;
    end
    return count;
  endfunction

  // The sys edge a given number of edges before the one at the given time
  static function realtime edge_before(realtime at, int edges);
    for (int i = 0; i < RT_EDGES && i < rt_edge_count; i++) begin
      if (rt_edge_time[(rt_edge_count - 1 - i) % RT_EDGES] == at) begin
        return rt_edge_time[(rt_edge_count - 1 - i - edges) % RT_EDGES];
      end
    end
    return -1.0;
  endfunction

  static function logic pready_before(realtime at);
    logic level;
    level = rt_pready_start;
    foreach (rt_pready_log[i]) if (rt_pready_log[i].at < at) level = rt_pready_log[i].level;
    return level;
  endfunction

  // SETUP
  // Boot from POR with short switch ramps, and every device may see its reset without a
  // quiesce, because each reset here cuts the chip off in mid-operation
  static task boot();
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      sw_trickle_delay_ns[d] = 20;
      sw_main_delay_ns[d]    = 20;
      qdev_allow_forced[d]   = 1'b1;
    end
    otp_blank();
    tb_steps::power_on_reset();
    power_steps::wait_boot_done();
    rt_window.reset_always_on(CAUSE_POR);
    rt_window.booted();
  endtask

  static task window_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
    check(rt_window.write(addr, data), $sformatf("window write 'h%03h = 'h%08h refused by the model", addr, data));
    tb_steps::reg_write(addr, data);
    if (u_apb.last_done_time - u_apb.last_setup_time > rt_duration) begin
      rt_duration = u_apb.last_done_time - u_apb.last_setup_time;
    end
  endtask

  // Values that differ from the reset values and from every value the points write
  static function logic [31:0] old_value(logic [APB_ADDR_W-1:0] addr);
    case (addr)
      REG_RST_CFG:          return 32'h1;   // watchdog cold
      REG_RST_STAGE_CYCLES: return 32'hC;
      REG_IDLE_MASK:        return 32'h3C_0F0F;
      REG_SLEEP_MASK:       return 32'h00_F0F0;
      REG_WAKE_EN:          return 32'h3;
      REG_AON_TIMER:        return 32'h10_0000;
      default:              return 32'h82;  // RO_TRIM
    endcase
  endfunction

  static task write_old();
    logic [APB_ADDR_W-1:0] registers[7] = '{REG_RST_CFG, REG_RST_STAGE_CYCLES, REG_IDLE_MASK,
                                            REG_SLEEP_MASK, REG_WAKE_EN, REG_AON_TIMER, REG_RO_TRIM};
    foreach (registers[i]) window_write(registers[i], old_value(registers[i]));
    rt_window_cycles = $rtoi(rt_duration / period() + 0.5);
  endtask

  // Only the register a point writes needs its old value back after a cold reset
  static task restore(rt_point_t point);
    if (point.write && point.addr != REG_DENY_BACKOFF) window_write(point.addr, old_value(point.addr));
  endtask

  // CHECKS
  // Every window register against the model, the timer within a tick either side of its
  // count from the load, and each value the trim pins took since the last clear. The reads
  // run while the boot powers the domains up, and SYS_STAT is read once BOOT_DONE is set.
  static task settle(string what, bit aon_reset, logic [7:0] trim_new);
    logic [31:0] data;
    logic [31:0] expected;
    logic [31:0] mask;
    realtime     start;
    longint      low;
    longint      high;
    for (int i = 0; i < $size(RT_WINDOW); i++) begin
      if (RT_WINDOW[i] == REG_SYS_STAT) continue;
      expected = rt_window.expected(RT_WINDOW[i], mask);
      tb_steps::reg_read(RT_WINDOW[i], data);
      check((data & mask) === (expected & mask),
            $sformatf("%s: window 'h%03h reads 'h%08h, model 'h%08h under 'h%08h", what, RT_WINDOW[i],
                      data, expected, mask));
    end

    start = $realtime;
    tb_steps::reg_read(REG_AON_TIMER, data);
    high = longint'(rt_window.timer) - longint'($rtoi((start - rt_window.timer_loaded) / 1us)) + 1;
    low  = longint'(rt_window.timer) - longint'($rtoi(($realtime - rt_window.timer_loaded) / 1us)) - 2;
    if (high > longint'(rt_window.timer)) high = longint'(rt_window.timer);
    if (high < 0) high = 0;
    if (low < 0) low = 0;
    check(longint'(data) >= low && longint'(data) <= high,
          $sformatf("%s: AON_TIMER reads 'h%08h, model 'h%08h to 'h%08h", what, data, low, high));

    foreach (rt_trim_seen[i]) begin
      check(rt_trim_seen[i] === 8'h82 || rt_trim_seen[i] === trim_new
            || (aon_reset && rt_trim_seen[i] === RO_TRIM_DEFAULT),
            $sformatf("%s: ro_trim_o took 'h%02h", what, rt_trim_seen[i]));
    end

    power_steps::wait_boot_done();
    rt_window.booted();
    expected = rt_window.expected(REG_SYS_STAT, mask);
    tb_steps::reg_read(REG_SYS_STAT, data);
    check((data & mask) === (expected & mask),
          $sformatf("%s: SYS_STAT reads 'h%08h, model 'h%08h under 'h%08h", what, data, expected, mask));
  endtask

  // TRANSFER IN FLIGHT
  static task launch(bit write, logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
    rt_busy         = 1'b1;
    rt_launch_time  = $realtime;
    rt_pready_start = pready;
    rt_pready_log.delete();
    fork
      begin
        logic [31:0] rdata;
        bit          err;
        u_apb.transfer(write, addr, data, write ? 4'hF : 4'h0, 0, rdata, err);
        rt_rdata     = rdata;
        rt_err       = err;
        rt_done_time = u_apb.last_done_time;
        rt_busy      = 1'b0;
      end
    join_none
  endtask

  // Post the transfer so that its setup edge is the last sys edge at or before the given time
  static task launch_by(realtime latest, bit write, logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
    do @(posedge sys_clk); while ($realtime + 2.0 * period() <= latest);
    launch(write, addr, data);
  endtask

  static task wait_done(string what);
    realtime deadline;
    deadline = $realtime + RT_DONE_LIMIT;
    while (rt_busy && $realtime < deadline) @(posedge ref_clk);
    check(!rt_busy, $sformatf("%s: transfer still waiting %0t after the reset", what, RT_DONE_LIMIT));
    // nothing more can run on a bus that hangs
    if (rt_busy) tb_steps::report();
  endtask

  static function rt_phase_e phase_at(realtime at);
    realtime setup;
    setup = u_apb.last_setup_time;
    if (setup < rt_launch_time || setup >= at) return RT_IDLE;
    if (u_apb.last_done_time > setup && u_apb.last_done_time < at) return RT_DONE;
    if (edges_between(setup, at) == 0) return RT_SETUP;
    if (pready_before(at) === 1'b1) return RT_READY;
    return RT_WAIT;
  endfunction

  // Outcome of a transfer cut by a reset, checked against the model, which has taken the
  // reset already. An abandoned transfer is performed once after the release, and one that
  // completed before the reset was performed before it (a read returns the word given).
  static task outcome(rt_point_t point, rt_phase_e phase, realtime reset_at, realtime held_from,
                      int unsigned held_ref, bit register_file, logic [31:0] read_before,
                      string what);
    logic [31:0] mask;
    logic [31:0] expected;
    mask = '1;
    wait_done(what);
    check(!rt_err, $sformatf("%s: %s 'h%03h ended with PSLVERR", what, point.write ? "write" : "read",
                             point.addr));
    if (phase != RT_DONE) begin
      check(rt_done_time >= held_from + held_ref * 10ns,
            $sformatf("%s: transfer completed %0t after the reset, before the core can leave it", what,
                      rt_done_time - reset_at));
    end
    if (point.write && !register_file && phase != RT_DONE) begin
      check(rt_window.write(point.addr, point.data), $sformatf("%s: model refused the write", what));
    end
    if (!point.write && !register_file) begin
      expected = phase == RT_DONE ? read_before : rt_window.expected(point.addr, mask);
      check((rt_rdata & mask) === (expected & mask),
            $sformatf("%s: read 'h%03h returned 'h%08h, model 'h%08h", what, point.addr, rt_rdata,
                      expected));
    end
  endtask

  static function logic [7:0] trim_written(rt_point_t point);
    return point.write && point.addr == REG_RO_TRIM ? point.data[7:0] : 8'h82;
  endfunction

  // POR OR BROWNOUT IN A WINDOW ACCESS
  // The reset falls half a sys cycle into the given cycle of the transfer, counted from its
  // setup edge, or into the cycle in which PREADY is high
  static task aon_point(bit brownout_reset, rt_point_t point, string what);
    realtime     reset_at;
    realtime     released;
    rt_phase_e   phase;
    rst_cause_e  cause;
    logic [31:0] prior_word;
    logic [31:0] mask;

    cause = brownout_reset ? CAUSE_BROWNOUT : CAUSE_POR;
    write_old();
    rt_trim_seen.delete();
    clear_all_logs();

    launch(point.write, point.addr, point.data);
    @(posedge psel);
    if (point.phase == RT_READY) @(posedge pready);
    else #((real'(point.cycle) * period()));
    #(0.5 * period());
    reset_at = $realtime;
    if (brownout_reset) brownout = 1'b1;
    else por_n = 1'b0;
    phase  = phase_at(reset_at);
    prior_word = rt_window.expected(point.addr, mask);
    if (point.write && phase == RT_DONE) void'(rt_window.write(point.addr, point.data));
    rt_window.reset_always_on(cause);

    tb_steps::wait_ref(RT_PIN_REF_CYCLES);
    #2ns;
    brownout = 1'b0;
    por_n    = 1'b1;
    released = $realtime;
    info($sformatf("%s: %s at sys cycle %0d of about %0d, transfer in %s", what, cause.name(),
                   edges_between(u_apb.last_setup_time, reset_at), rt_window_cycles, phase.name()));
    check(phase == point.phase, $sformatf("%s: reset fell in %s, wanted %s", what, phase.name(),
                                          point.phase.name()));
    outcome(point, phase, reset_at, released, RT_AON_HELD_REF, 1'b0, prior_word, what);
    settle(what, 1'b1, trim_written(point));
  endtask

  // COLD RESET IN A TRANSFER
  // A watchdog request, cold through RST_CFG, at a ref edge. Returns when the core reset falls.
  static task cold_request(output realtime pulse_at, output realtime reset_at);
    @(posedge ref_clk);
    #1ns;
    wdog_req = 1'b1;
    pulse_at = $realtime;
    fork
      begin
        tb_steps::wait_ref(RT_WDOG_REF_CYCLES);
        wdog_req = 1'b0;
      end
    join_none
    wait_core_reset(pulse_at + 20us, reset_at);
  endtask

  static task wait_core_reset(realtime deadline, output realtime reset_at);
    while (rst_n[R_MGMT] === 1'b1 && $realtime < deadline) @(posedge sys_clk or negedge rst_n[R_MGMT]);
    check(rst_n[R_MGMT] !== 1'b1, "cold reset request did not reset the core");
    if (rst_n[R_MGMT] === 1'b1) tb_steps::report();
    reset_at = $realtime;
  endtask

  // One cold reset with the bus idle, which gives the latency from the request to the core
  // reset
  static task cold_idle();
    realtime pulse_at;
    realtime reset_at;
    rt_trim_seen.delete();
    cold_request(pulse_at, reset_at);
    rt_cold_latency = reset_at - pulse_at;
    rt_window.reset_cold(CAUSE_WDOG);
    settle("idle cold reset", 1'b0, 8'h82);
  endtask

  // A register-file or window access cut by a cold reset in the wanted phase. The request is
  // timed from the latency of the last cold reset, so a phase missed by a reference cycle is
  // tried again with the new latency.
  static task core_point(rt_point_t point, bit register_file, string what);
    realtime     pulse_at;
    realtime     reset_at;
    realtime     predicted;
    realtime     latest;
    rt_phase_e   phase;
    int          cycle;
    int unsigned length;
    logic [31:0] data;
    logic [31:0] prior_word;
    logic [31:0] mask;

    length = register_file ? 5 : rt_window_cycles;
    cycle  = point.cycle < 0 ? int'(length) + point.cycle : point.cycle;
    for (int attempt = 0; attempt < RT_ATTEMPTS; attempt++) begin
      string label;
      label = $sformatf("%s, attempt %0d", what, attempt);
      restore(point);
      rt_trim_seen.delete();
      clear_all_logs();

      @(posedge ref_clk);
      #1ns;
      pulse_at  = $realtime;
      predicted = pulse_at + rt_cold_latency;
      latest    = predicted - real'(cycle) * period() - 0.1ns;
      fork
        begin
          wdog_req = 1'b1;
          tb_steps::wait_ref(RT_WDOG_REF_CYCLES);
          wdog_req = 1'b0;
        end
      join_none
      launch_by(latest, point.write, point.addr, point.data);
      wait_core_reset(pulse_at + 20us, reset_at);
      rt_cold_latency = reset_at - pulse_at;
      phase      = phase_at(reset_at);
      prior_word = rt_window.expected(point.addr, mask);
      if (point.write && phase == RT_DONE && !register_file) void'(rt_window.write(point.addr, point.data));
      rt_window.reset_cold(CAUSE_WDOG);
      info($sformatf("%s: cold reset at sys cycle %0d, transfer in %s (wanted %s)", label,
                     edges_between(u_apb.last_setup_time, reset_at), phase.name(), point.phase.name()));

      // The next attempt aims at the cycle before the end of a transfer that completed, and one
      // cycle later or earlier otherwise. A window transfer varies in length with the phase of
      // sys_clk to the reference.
      if (phase == RT_DONE) cycle = edges_between(u_apb.last_setup_time, u_apb.last_done_time) - 1;
      else if (phase == RT_SETUP || phase == RT_WAIT) cycle += point.phase > phase ? 1 : -1;
      else if (phase == RT_IDLE) cycle += 1;
      else cycle -= 1;

      outcome(point, phase, reset_at, reset_at, RT_COLD_HELD_REF, register_file, prior_word, label);
      if (register_file) begin
        tb_steps::reg_read(REG_DENY_BACKOFF, data);
        check(data === (phase == RT_DONE ? RT_BACKOFF_RESET : point.data),
              $sformatf("%s: DENY_BACKOFF 'h%08h after a write %s the reset", label, data,
                        phase == RT_DONE ? "completed before" : "held across"));
      end
      settle(label, 1'b0, trim_written(point));
      if (phase == point.phase) break;
      check(attempt < RT_ATTEMPTS - 1,
            $sformatf("%s: the reset never fell in %s (last in %s)", what, point.phase.name(), phase.name()));
    end
  endtask

  // FIRST ACCESS AFTER A RESET
  // A window access posted at the ref edge at which the always-on reset ends, the second edge
  // after the reset pin is released. The core is still held, so the access waits.
  static task aon_first(bit brownout_reset, rt_point_t point, string what);
    realtime    aon_released;
    rst_cause_e cause;
    cause = brownout_reset ? CAUSE_BROWNOUT : CAUSE_POR;
    write_old();
    rt_trim_seen.delete();
    clear_all_logs();

    @(posedge ref_clk);
    #2ns;
    if (brownout_reset) brownout = 1'b1;
    else por_n = 1'b0;
    rt_window.reset_always_on(cause);
    tb_steps::wait_ref(RT_PIN_REF_CYCLES);
    #2ns;
    brownout = 1'b0;
    por_n    = 1'b1;
    tb_steps::wait_ref(2);
    aon_released = $realtime;
    launch(point.write, point.addr, point.data);
    @(posedge psel);
    info($sformatf("%s: setup %0t after the always-on reset ends", what, $realtime - aon_released));
    check(edges_between(aon_released, $realtime) == 1,
          $sformatf("%s: setup on sys edge %0d after the release", what, edges_between(aon_released, $realtime)));
    outcome(point, RT_WAIT, aon_released, aon_released, RT_AON_HELD_REF - 2, 1'b0, '0, what);
    settle(what, 1'b1, trim_written(point));
  endtask

  // Release edge of the core after a cold reset, from a register-file read held across it.
  // The held read completes as a transfer set up at the release edge would, five edges on.
  static task core_calibrate(string what);
    realtime     pulse_at;
    realtime     reset_at;
    realtime     released;
    realtime     hold_drop;
    rt_point_t   point;
    point = '{1'b0, REG_DENY_BACKOFF, 32'h0, RT_SETUP, 0};
    clear_all_logs();
    rt_trim_seen.delete();
    cold_request(pulse_at, reset_at);
    rt_window.reset_cold(CAUSE_WDOG);
    launch(1'b0, REG_DENY_BACKOFF, 32'h0);
    outcome(point, RT_WAIT, reset_at, reset_at, RT_COLD_HELD_REF, 1'b1, '0, what);
    check(rt_rdata === RT_BACKOFF_RESET,
          $sformatf("%s: DENY_BACKOFF read across the reset returned 'h%08h", what, rt_rdata));
    released  = edge_before(rt_done_time, 5);
    check(released > reset_at, $sformatf("%s: sys edges of the held read not recorded", what));
    // the hold is a ref flop that drops two sys edges ahead of the release
    hold_drop = released - 2.0 * period();
    rt_hold_after = $ceil((hold_drop - reset_at) / 10ns) * 10ns;
    info($sformatf("%s: core released %0t after the reset, hold taken to drop at %0t", what,
                   released - reset_at, rt_hold_after));
    settle(what, 1'b0, 8'h82);
  endtask

  // A window access set up the given number of sys edges after the predicted release edge
  static task core_first(rt_point_t point, int offset, string what);
    realtime pulse_at;
    realtime reset_at;
    realtime hold_drop;
    realtime release_edge;
    int      edges;
    restore(point);
    rt_trim_seen.delete();
    clear_all_logs();
    cold_request(pulse_at, reset_at);
    rt_window.reset_cold(CAUSE_WDOG);
    hold_drop    = reset_at + rt_hold_after;
    edges        = int'($floor((hold_drop - last_edge()) / period())) + 2;
    release_edge = last_edge() + real'(edges) * period();
    launch_by(release_edge + (real'(offset) + 0.25) * period(), point.write, point.addr, point.data);
    @(posedge psel);
    info($sformatf("%s: setup %0.2f sys cycles from the predicted release", what,
                   ($realtime - release_edge) / period()));
    outcome(point, RT_WAIT, reset_at, reset_at, RT_COLD_HELD_REF, 1'b0, '0, what);
    settle(what, 1'b0, trim_written(point));
  endtask

  // BROWNOUT AFTER A WARM RESET
  // The window holds values that differ from its reset values, and RST_CFG is 0, so the
  // watchdog and debug pins ask for a warm reset
  static task write_kept();
    logic [APB_ADDR_W-1:0] registers[6] = '{REG_RST_STAGE_CYCLES, REG_IDLE_MASK, REG_SLEEP_MASK,
                                            REG_WAKE_EN, REG_AON_TIMER, REG_RO_TRIM};
    window_write(REG_RST_CFG, 32'h0);
    foreach (registers[i]) window_write(registers[i], old_value(registers[i]));
  endtask

  static task wait_mgmt(logic level, string what);
    realtime deadline;
    deadline = $realtime + RT_RESET_LIMIT;
    while (rst_n[R_MGMT] !== level && $realtime < deadline) @(posedge ref_clk or rst_n[R_MGMT]);
    check(rst_n[R_MGMT] === level, $sformatf("%s: MGMT reset not %s within %0t", what,
                                             level ? "released" : "asserted", RT_RESET_LIMIT));
    if (rst_n[R_MGMT] !== level) tb_steps::report();
  endtask

  static task wait_all_released(string what);
    realtime deadline;
    deadline = $realtime + RT_RESET_LIMIT;
    while (rst_n !== '1 && $realtime < deadline) @(posedge ref_clk);
    check(rst_n === '1, $sformatf("%s: resets 'h%08h still asserted", what, rst_n));
  endtask

  // RST_CAUSE read set up on the first sys edge after the MGMT reset is released
  static task first_cause(rst_cause_e cause, string what);
    logic [31:0] data;
    bit          err;
    u_apb.read_now(REG_RST_CAUSE, data, err);
    check(edges_between(rt_mgmt_rise, u_apb.last_setup_time) == 1,
          $sformatf("%s: RST_CAUSE read set up on sys edge %0d after the MGMT release", what,
                    edges_between(rt_mgmt_rise, u_apb.last_setup_time)));
    check(!err && data === 32'(cause),
          $sformatf("%s: RST_CAUSE reads 'h%0h in the first cycle after the MGMT release, expected %0d (%s)",
                    what, data, cause, cause.name()));
  endtask

  // A warm reset from the watchdog or debug pin, or from RST_REQ
  static task warm_reset(rst_cause_e source, string what);
    int unsigned host_falls;
    int unsigned otp_before;
    host_falls = rt_host_falls;
    otp_before = otp_reads[OTP_WORD_CLOCK];
    rt_trim_seen.delete();
    if (source == CAUSE_SW) begin
      tb_steps::reg_write(REG_RST_REQ, 32'(RST_REQ_WARM));
    end else begin
      @(posedge ref_clk);
      #3ns;
      if (source == CAUSE_WDOG) wdog_req = 1'b1;
      else dbg_req = 1'b1;
      #(RT_WARM_PULSE);
      wdog_req = 1'b0;
      dbg_req  = 1'b0;
    end
    wait_mgmt(1'b0, what);
    wait_mgmt(1'b1, what);
    rt_window.reset_warm(source);
    first_cause(source, what);
    check(rt_host_falls == host_falls, $sformatf("%s: HOST reset asserted, the reset was not warm", what));
    check(otp_reads[OTP_WORD_CLOCK] == otp_before, $sformatf("%s: OTP read in a warm reset", what));
    settle(what, 1'b0, 8'h82);
    wait_all_released(what);
  endtask

  // A brownout that rises the given time after a ref edge. The chip resets and boots again
  // from the OTP, and the cause reads brownout in a window read set up on the first sys edge
  // after the always-on reset ends, in the first cycle after the MGMT release and in the
  // settle reads.
  static task brownout_after(rst_cause_e source, realtime rise, realtime width, string what);
    rt_point_t       point;
    realtime         rise_at;
    realtime         aon_released;
    longint unsigned edges_before;
    longint unsigned edges_seen;
    int unsigned     otp_before;
    bit              narrow;
    point  = '{1'b0, REG_RST_CAUSE, 32'h0, RT_WAIT, 0};
    narrow = rise + width < 10ns;
    write_kept();
    warm_reset(source, $sformatf("%s, %s warm reset", what, source.name()));

    otp_before = otp_reads[OTP_WORD_CLOCK];
    rt_trim_seen.delete();
    clear_all_logs();
    @(posedge ref_clk);
    #(rise);
    edges_before = ref_cycles;
    rise_at      = $realtime;
    brownout     = 1'b1;
    #(width);
    brownout   = 1'b0;
    edges_seen = ref_cycles - edges_before;
    rt_window.reset_always_on(CAUSE_BROWNOUT);
    info($sformatf("%s: brownout high for %0t from %0t after a ref edge, %0d ref edges inside", what,
                   width, rise, edges_seen));
    check(narrow ? edges_seen == 0 : edges_seen > 1,
          $sformatf("%s: %0d ref edges inside the brownout", what, edges_seen));
    check(rt_mgmt_fall >= rise_at && rst_n === '0,
          $sformatf("%s: resets 'h%08h when the brownout falls", what, rst_n));

    // the always-on reset ends at the second ref edge after the pin falls
    tb_steps::wait_ref(2);
    aon_released = $realtime;
    launch(1'b0, REG_RST_CAUSE, 32'h0);
    @(posedge psel);
    check(edges_between(aon_released, $realtime) == 1,
          $sformatf("%s: setup on sys edge %0d after the always-on reset", what,
                    edges_between(aon_released, $realtime)));
    outcome(point, RT_WAIT, aon_released, aon_released, RT_AON_HELD_REF - 2, 1'b0, '0, what);

    wait_mgmt(1'b1, what);
    first_cause(CAUSE_BROWNOUT, what);
    settle(what, 1'b1, 8'h82);
    check(otp_reads[OTP_WORD_CLOCK] == otp_before + 1,
          $sformatf("%s: OTP word 0 read %0d times after the brownout, expected once", what,
                    otp_reads[OTP_WORD_CLOCK] - otp_before));
    wait_all_released(what);
  endtask
endclass

// POR AND BROWNOUT IN A WINDOW ACCESS
// Five points over the crossing, from the setup cycle to the cycle of PREADY
task automatic test_rtr_aon_sweep(bit brownout_reset);
  rt_point_t points[5];
  set_watchdog(4_000_000);
  rt_steps::boot();
  rt_steps::write_old();
  if (brownout_reset) begin
    points = '{'{1'b1, REG_RST_STAGE_CYCLES, 32'h5, RT_SETUP, 0},
               '{1'b1, REG_WAKE_EN, 32'h9, RT_WAIT, 4},
               '{1'b0, REG_IDLE_MASK, 32'h0, RT_WAIT, 9},
               '{1'b1, REG_AON_TIMER, 32'h20_0003, RT_WAIT, 14},
               '{1'b1, REG_RO_TRIM, 32'h84, RT_READY, -1}};
  end else begin
    points = '{'{1'b1, REG_IDLE_MASK, 32'hA5_5A33, RT_SETUP, 0},
               '{1'b1, REG_AON_TIMER, 32'h20_0001, RT_WAIT, 4},
               '{1'b1, REG_RO_TRIM, 32'h84, RT_WAIT, 9},
               '{1'b0, REG_RO_TRIM, 32'h0, RT_WAIT, 14},
               '{1'b1, REG_SLEEP_MASK, 32'h5A_A5CC, RT_READY, -1}};
  end
  foreach (points[i]) begin
    rt_steps::aon_point(brownout_reset, points[i],
                        $sformatf("%s point %0d", brownout_reset ? "brownout" : "POR", i));
  end
endtask

// COLD RESET IN A TRANSFER
// A cold reset in the setup phase of a register-file and of a window access and in the cycle
// of PREADY of a register-file access, or in four wait states of window accesses, all after
// one boot. The window access varies by a few cycles with the phase of sys_clk to the
// reference, so its last point aims at a wait state a few cycles before the end rather than
// at PREADY.
task automatic test_rtr_core_sweep(bit wait_states);
  rt_point_t points[$];
  bit        register_file[$];
  set_watchdog(6_000_000);
  rt_steps::boot();
  rt_steps::write_old();
  rt_steps::cold_idle();
  if (wait_states) begin
    points = '{'{1'b1, REG_RO_TRIM, 32'h84, RT_WAIT, 2},
               '{1'b0, REG_SLEEP_MASK, 32'h0, RT_WAIT, 8},
               '{1'b1, REG_AON_TIMER, 32'h20_0002, RT_WAIT, 14},
               '{1'b1, REG_SLEEP_MASK, 32'h5A_A5CC, RT_WAIT, -4}};
    register_file = '{1'b0, 1'b0, 1'b0, 1'b0};
  end else begin
    points = '{'{1'b1, REG_DENY_BACKOFF, 32'hA5C, RT_SETUP, 0},
               '{1'b1, REG_IDLE_MASK, 32'hA5_5A33, RT_SETUP, 0},
               '{1'b1, REG_DENY_BACKOFF, 32'h5A3, RT_READY, -1}};
    register_file = '{1'b1, 1'b0, 1'b1};
  end
  foreach (points[i]) begin
    rt_steps::core_point(points[i], register_file[i],
                         $sformatf("%s point %0d", register_file[i] ? "register file" : "window", i));
  end
endtask

// FIRST ACCESS AFTER EACH RESET
// A window access set up at the end of the always-on reset, after POR and after a brownout
task automatic test_rtr_aon_first_access();
  set_watchdog(3_000_000);
  rt_steps::boot();
  rt_steps::aon_first(1'b0, '{1'b1, REG_IDLE_MASK, 32'hA5_5A33, RT_WAIT, 0}, "POR first access");
  rt_steps::aon_first(1'b1, '{1'b0, REG_RST_CAUSE, 32'h0, RT_WAIT, 0}, "brownout first access");
endtask

// Window accesses set up three edges before, one edge before, at and one edge after the
// predicted core release of a cold reset. At three edges before, the access phase waits in
// reset.
task automatic test_rtr_core_first_access();
  int offsets[4] = '{-3, -1, 0, 1};
  set_watchdog(6_000_000);
  rt_steps::boot();
  rt_steps::write_old();
  rt_steps::core_calibrate("cold reset release");
  foreach (offsets[i]) begin
    rt_steps::core_first('{1'b1, REG_SLEEP_MASK, 32'h5A_A500 + 32'(i), RT_WAIT, 0}, offsets[i],
                         $sformatf("cold reset first access at %0d", offsets[i]));
  end
endtask

// BROWNOUT AFTER A WARM RESET
// Brownouts that fall between two ref edges, each after a watchdog warm reset, on a grid of
// widths and rise times after the edge
task automatic test_rtr_brownout_narrow();
  realtime rise[3]  = '{0.5ns, 1.25ns, 2.0ns};
  realtime width[3] = '{2.0ns, 4.0ns, 6.0ns};
  set_watchdog(1_500_000);
  rt_steps::boot();
  foreach (rise[i]) begin
    foreach (width[j]) begin
      set_watchdog(1_500_000);
      rt_steps::brownout_after(CAUSE_WDOG, rise[i], width[j],
                               $sformatf("brownout of %0.2f ns at %0.2f ns", width[j] / 1ns, rise[i] / 1ns));
    end
  end
endtask

// The same after a software and a debug warm reset
task automatic test_rtr_brownout_narrow_sw_debug();
  set_watchdog(1_500_000);
  rt_steps::boot();
  set_watchdog(1_500_000);
  rt_steps::brownout_after(CAUSE_SW, 1.5ns, 3.0ns, "brownout after a software warm reset");
  set_watchdog(1_500_000);
  rt_steps::brownout_after(CAUSE_DEBUG, 0.75ns, 5.0ns, "brownout after a debug warm reset");
endtask

// Brownouts over several ref periods after a watchdog and a software warm reset
task automatic test_rtr_brownout_wide();
  set_watchdog(1_500_000);
  rt_steps::boot();
  set_watchdog(1_500_000);
  rt_steps::brownout_after(CAUSE_WDOG, 1.0ns, 35.0ns, "brownout of 35 ns after a watchdog warm reset");
  set_watchdog(1_500_000);
  rt_steps::brownout_after(CAUSE_SW, 1.5ns, 81.0ns, "brownout of 81 ns after a software warm reset");
endtask

// DISPATCH
task automatic run_reset_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "rtr_por_aon_sweep":            fork test_rtr_aon_sweep(1'b0); join
    "rtr_brownout_aon_sweep":       fork test_rtr_aon_sweep(1'b1); join
    "rtr_core_sweep_ends":          fork test_rtr_core_sweep(1'b0); join
    "rtr_core_sweep_wait":          fork test_rtr_core_sweep(1'b1); join
    "rtr_aon_first_access":         fork test_rtr_aon_first_access(); join
    "rtr_core_first_access":        fork test_rtr_core_first_access(); join
    "rtr_brownout_narrow":          fork test_rtr_brownout_narrow(); join
    "rtr_brownout_narrow_sw_debug": fork test_rtr_brownout_narrow_sw_debug(); join
    "rtr_brownout_wide":            fork test_rtr_brownout_wide(); join
    default: known = 1'b0;
  endcase
endtask
