// Check counting, reporting and pin-model settings shared by the PRCM testbench.
`timescale 1ns / 1ps

package shp_tb_pkg;

  import shp_pkg::*;

  // RESULT COUNTERS
  int unsigned error_count = 0;
  int unsigned check_count = 0;
  int unsigned figure_count = 0;
  bit          verbose = 1'b0;

  // Every failure is counted; only the first ones are printed to keep logs readable
  localparam int unsigned PRINTED_ERRORS = 50;

  function automatic void check(bit condition, string message);
    check_count++;
    if (!condition) begin
      error_count++;
      if (error_count <= PRINTED_ERRORS) $display("%t ERROR: %s", $realtime, message);
      if (error_count == PRINTED_ERRORS) $display("%t ERROR: further errors are counted only", $realtime);
    end
  endfunction

  function automatic void check_eq(longint seen, longint expected, string message);
    check(seen == expected, $sformatf("%s: seen 'h%0h, expected 'h%0h", message, seen, expected));
  endfunction

  function automatic void fail(string message);
    check(1'b0, message);
  endfunction

  function automatic void note(string message);
    if (verbose) $display("%t NOTE: %s", $realtime, message);
  endfunction

  function automatic void info(string message);
    $display("%t INFO: %s", $realtime, message);
  endfunction

  // A target figure is a check of its own; a miss fails the test
  function automatic void figure(string name, longint value, longint limit);
    figure_count++;
    $display("FIGURE %s %0d %0d", name, value, limit);
    check(value <= limit, $sformatf("figure %s = %0d over its limit %0d", name, value, limit));
  endfunction

  // Pin models check protocol only once the reset values have settled
  bit models_armed = 1'b0;

  // CAP LEVEL TRANSITIONS
  // From may the pins show the old or the new level of a range, from must only the new one.
  // A slice adds four undivided periods to must_slice.
  typedef struct {
    realtime may;
    realtime must_stat;
    realtime must_slice;
    int      lo;
    int      hi;
  } cap_window_t;

  // SWITCH CHAIN SETTINGS (per domain)
  int unsigned sw_trickle_delay_ns[NUM_DOMAINS];
  int unsigned sw_main_delay_ns[NUM_DOMAINS];
  bit          sw_trickle_no_ack[NUM_DOMAINS];
  bit          sw_main_no_ack[NUM_DOMAINS];
  int          sw_open_delay_ns[NUM_DOMAINS];   // ack fall of both stages, or -1 to follow the rise

  function automatic void switch_defaults();
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      sw_trickle_delay_ns[d] = 200;
      sw_main_delay_ns[d]    = 300;
      sw_trickle_no_ack[d]   = 1'b0;
      sw_main_no_ack[d]      = 1'b0;
      sw_open_delay_ns[d]    = -1;
    end
  endfunction

  // OTP SETTINGS
  localparam int unsigned OTP_WORDS = 16;
  logic [31:0] otp_word[OTP_WORDS];
  bit          otp_read_err[OTP_WORDS];
  bit          otp_no_ack[OTP_WORDS];
  int unsigned otp_delay_cycles = 3;
  int unsigned otp_reads[OTP_WORDS] = '{default: 0};

  function automatic void otp_blank();
    for (int w = 0; w < OTP_WORDS; w++) begin
      otp_word[w]     = '0;
      otp_read_err[w] = 1'b0;
      otp_no_ack[w]   = 1'b0;
    end
    otp_delay_cycles = 3;
  endfunction

  // Programmed part: trim, boot divider and power-down list
  function automatic void otp_program(logic [7:0] trim, logic [6:0] boot_div, dom_vec_t pd_list);
    otp_blank();
    otp_word[OTP_WORD_CLOCK]  = (32'd1 << OTP_PROGRAMMED_BIT) | (32'(boot_div) << 8) | 32'(trim);
    otp_word[OTP_WORD_PDLIST] = 32'(pd_list);
  endfunction

  // Q-CHANNEL DEVICE SETTINGS (per domain)
  typedef enum int {
    QDEV_ACCEPT,
    QDEV_DENY,
    QDEV_STALL
  } qdev_mode_e;

  qdev_mode_e  qdev_mode[NUM_DOMAINS];
  int unsigned qdev_delay_cycles[NUM_DOMAINS];   // device clock cycles before the answer
  int          qdev_deny_budget[NUM_DOMAINS];    // denies left before accepting, or -1 for ever
  bit          qdev_qactive[NUM_DOMAINS];
  bit          qdev_traffic_en[NUM_DOMAINS];
  bit          qdev_allow_forced[NUM_DOMAINS];   // isolation or reset without an accept is expected
  int unsigned qdev_traffic[NUM_DOMAINS] = '{default: 0};  // transfers made
  int unsigned qdev_accepts[NUM_DOMAINS] = '{default: 0};
  int unsigned qdev_denies[NUM_DOMAINS] = '{default: 0};
  int unsigned qdev_first_access[NUM_DOMAINS] = '{default: 0};  // accesses in the first cycle after reset

  function automatic void qdev_defaults();
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      qdev_mode[d]         = QDEV_ACCEPT;
      qdev_delay_cycles[d] = 2;
      qdev_deny_budget[d]  = -1;
      qdev_qactive[d]      = 1'b0;
      qdev_traffic_en[d]   = 1'b1;
      qdev_allow_forced[d] = 1'b0;
    end
  endfunction

  // Wake source index of the wake pin, shared by the mode and robustness tests
  localparam int unsigned MD_WAKE_PIN = 0;

  // PIN EVENT LOG
  typedef enum int {
    EV_QREQ_LO,
    EV_QACCEPT,
    EV_ISO_ON,
    EV_SAVE,
    EV_MAIN_OFF,
    EV_TRICKLE_OFF,
    EV_TRICKLE_ON,
    EV_TRICKLE_ACK,
    EV_MAIN_ON,
    EV_MAIN_ACK,
    EV_ISO_OFF,
    EV_CLK_ON,
    EV_RST_OFF,
    EV_RESTORE,
    EV_QREQ_HI,
    EV_RST_ON,
    EV_PSTATE_OFF,   // cluster P-Channel pins from here on
    EV_PSTATE_RET,
    EV_PSTATE_ON,
    EV_PREQ_HI,
    EV_PACCEPT,
    EV_PDENY,
    EV_PREQ_LO
  } pin_event_e;

  function automatic bit p_event(pin_event_e kind);
    return kind >= EV_PSTATE_OFF;
  endfunction

  // PSTATE pins that hold no cluster state are logged as OFF and fail the comparison there
  function automatic pin_event_e pstate_event(logic [PSTATE_W-1:0] value);
    case (value)
      PST_ON:  return EV_PSTATE_ON;
      PST_RET: return EV_PSTATE_RET;
      default: return EV_PSTATE_OFF;
    endcase
  endfunction

  typedef struct {
    pin_event_e kind;
    realtime    time_ns;
    longint     sys_cycle;
  } pin_event_t;

  pin_event_t event_log[NUM_DOMAINS][$];
  longint     sys_cycles = 0;   // sys_clk edges since time zero

  function automatic void log_event(int d, pin_event_e kind);
    pin_event_t entry;
    entry.kind      = kind;
    entry.time_ns   = $realtime;
    entry.sys_cycle = sys_cycles;
    event_log[d].push_back(entry);
    if (verbose) note($sformatf("domain %0d event %s", d, kind.name()));
  endfunction

  function automatic void clear_log(int d);
    event_log[d].delete();
  endfunction

  function automatic void clear_all_logs();
    for (int d = 0; d < NUM_DOMAINS; d++) event_log[d].delete();
  endfunction

  // Time of the last logged event of a kind, or -1
  function automatic realtime event_time(int d, pin_event_e kind);
    realtime found;
    found = -1.0;
    for (int i = 0; i < event_log[d].size(); i++) begin
      if (event_log[d][i].kind == kind) found = event_log[d][i].time_ns;
    end
    return found;
  endfunction

  function automatic longint event_cycle(int d, pin_event_e kind);
    longint found;
    found = -1;
    for (int i = 0; i < event_log[d].size(); i++) begin
      if (event_log[d][i].kind == kind) found = event_log[d][i].sys_cycle;
    end
    return found;
  endfunction

  function automatic string log_string(int d);
    string text;
    text = "";
    for (int i = 0; i < event_log[d].size(); i++) text = {text, " ", event_log[d][i].kind.name()};
    return text;
  endfunction

  // RAMP ACCOUNTING
  int unsigned max_ramping = 0;
  int unsigned ramp_waves = 0;
  int unsigned ramp_starts = 0;

  function automatic void clear_ramp_stats();
    max_ramping = 0;
    ramp_waves  = 0;
    ramp_starts = 0;
  endfunction

  // DOMAIN NAMES
  function automatic string dom_name(int d);
    if (d < 8) return $sformatf("CL%0d", d);
    if (d < 16) return $sformatf("CL%0d_MEM", d - 8);
    case (d)
      D_NOC:     return "NOC";
      D_MEMCTL:  return "MEMCTL";
      D_L2:      return "L2";
      D_HOST:    return "HOST";
      D_MGMT:    return "MGMT";
      D_BOOTROM: return "BOOTROM";
      D_DMA:     return "DMA";
      default:   return "PERIPH";
    endcase
  endfunction

  // CRITICAL-PATH SILICON MODEL
  // The voltage a path needs rises linearly with the frequency, a little faster than the OPP
  // table's codes (500 mV plus 0.5 mV per MHz), and falls with the part's speed and as the die
  // cools. The table covers the slowest part at the hottest die with CPM_GUARD_TAPS to spare at
  // 100 MHz and none at 450 MHz, so a trim measured at a low OPP can be too low at a high one.
  // One tap is one millivolt.
  localparam int  CPM_GUARD_TAPS   = 24;
  localparam real CPM_GUARD_LOW    = 100.0;  // MHz
  localparam real CPM_GUARD_HIGH   = 450.0;
  localparam int  CPM_HOT_CODE     = 'hC00;  // sensor code of the hottest die the table covers
  localparam int  CPM_CODES_PER_MV = 256;    // sensor codes per millivolt of need below it

  function automatic int vreg_mv(int code);
    return 400 + 5 * code;
  endfunction

  function automatic real nominal_mv(real mhz);
    return 500.0 + mhz / 2.0;
  endfunction

  function automatic real guard_mv(real mhz);
    return real'(CPM_GUARD_TAPS) * (CPM_GUARD_HIGH - mhz) / (CPM_GUARD_HIGH - CPM_GUARD_LOW);
  endfunction

  function automatic int cool_taps(int sensor_code);
    return sensor_code >= CPM_HOT_CODE ? 0 : (CPM_HOT_CODE - sensor_code) / CPM_CODES_PER_MV;
  endfunction

  // Slack of the critical path in taps, negative when it fails
  function automatic int path_slack_taps(int code, real mhz, int offset_taps, int sensor_code);
    real slack;
    slack = real'(vreg_mv(code)) - nominal_mv(mhz) + guard_mv(mhz);
    return int'($floor(slack + 0.001)) + offset_taps + cool_taps(sensor_code);
  endfunction

  // DROOP SILICON MODEL
  // A COMPUTE path carries supply noise up to DROOP_GUARD_MV below the rail at full rate, so
  // a droop shallower than that needs no stretching. The reset margin of 8 codes (40 mV) sits
  // inside it, which leaves the attack 20 mV of fall or more.
  localparam real DROOP_GUARD_MV = 60.0;

  // Slack of a period in mV at the lowest supply it saw, negative when the path fails
  function automatic real period_slack_mv(real supply_mv, real mhz, int offset_taps, int sensor_code);
    return supply_mv - nominal_mv(mhz) + guard_mv(mhz) + real'(offset_taps) + real'(cool_taps(sensor_code))
           + DROOP_GUARD_MV;
  endfunction

  function automatic logic [7:0] cpm_code_of(int code, real mhz, int offset_taps, int sensor_code);
    int taps;
    taps = path_slack_taps(code, mhz, offset_taps, sensor_code);
    if (taps < 0) return 8'd0;
    if (taps > 255) return 8'd255;
    return 8'(taps);
  endfunction

endpackage
