// Reset contents of the DVFS operating-point tables.
package shp_dvfs_pkg;

  import shp_pkg::*;

  // All entries use refdiv 1 and postdiv 2, so the PLL runs at fbdiv * 50 MHz.
  localparam logic [5:0] OPP_REFDIV = 6'd1;
  localparam logic [2:0] OPP_POSTDIV = 3'd2;

  // Meter limits are 5 % either side of the count for a 2000-cycle reference window.
  localparam int unsigned MON_COUNTS_PER_50MHZ = 1000;

  // COMPUTE and NOC ladder, 100 MHz to 450 MHz in 50 MHz steps
  function automatic opp_entry_t ladder_entry(int unsigned opp);
    opp_entry_t  entry;
    int unsigned fbdiv;
    int unsigned count;
    fbdiv             = opp + 2;
    count             = fbdiv * MON_COUNTS_PER_50MHZ;
    entry.vcode       = VCODE_W'(30 + 5 * opp);
    entry.pll.refdiv  = OPP_REFDIV;
    entry.pll.fbdiv   = 12'(fbdiv);
    entry.pll.postdiv = OPP_POSTDIV;
    entry.mon_lo      = METER_CNT_W'(count - count / 20);
    entry.mon_hi      = METER_CNT_W'(count + count / 20);
    return entry;
  endfunction

  // SOC keeps PLL3 at 450 MHz, only the voltage steps
  function automatic opp_entry_t soc_entry(int unsigned opp);
    opp_entry_t  entry;
    int unsigned step;
    entry       = ladder_entry(NUM_OPPS - 1);
    step        = (opp > 5) ? 5 : opp;
    entry.vcode = VCODE_W'(40 + 5 * step);
    return entry;
  endfunction

  function automatic opp_entry_t [NUM_RAILS-1:0][NUM_OPPS-1:0] opp_table_reset();
    opp_entry_t [NUM_RAILS-1:0][NUM_OPPS-1:0] t;
    for (int unsigned opp = 0; opp < NUM_OPPS; opp++) begin
      t[RAIL_COMPUTE][opp] = ladder_entry(opp);
      t[RAIL_NOC][opp]     = ladder_entry(opp);
      t[RAIL_SOC][opp]     = soc_entry(opp);
    end
    return t;
  endfunction

  localparam opp_entry_t [NUM_RAILS-1:0][NUM_OPPS-1:0] OPP_TABLE_RESET = opp_table_reset();

  // Lock must hold this many sys_clk cycles before the clocks move onto the PLL
  localparam int unsigned LOCK_SETTLE_CYCLES = 16;

  // Microsecond ticks the slices get to report a park, a move or a return
  localparam logic [CNT_W-1:0] SWITCH_TIMEOUT_US = 16'd10;

  // States of a rail controller, shared with the parts that hold its registers. The encodings
  // are read by the AVS proof harness, so new states go at the end.
  typedef enum logic [4:0] {
    DvfsIdle,
    DvfsStart,
    DvfsVregCode,
    DvfsVregReq,
    DvfsPark,
    DvfsPllOff,
    DvfsPllCfg,
    DvfsPllLock,
    DvfsPllSettle,
    DvfsSwitch,
    DvfsMove,
    DvfsOldOff,
    DvfsReturn,
    DvfsDone,
    DvfsOffPark,
    DvfsOffPll,
    DvfsOff,
    DvfsTrimCode,
    DvfsTrimReq
  } rail_state_e;

  // Code with a trim added, clamped to the regulator range
  function automatic logic [VCODE_W-1:0] trimmed_code(logic [VCODE_W-1:0] code, trim_t trim);
    logic signed [VCODE_W+1:0] sum;
    sum = $signed({2'b00, code}) + $signed({{(VCODE_W + 2 - TRIM_W) {trim[TRIM_W-1]}}, trim});
    if (sum < 0) return '0;
    if (sum > $signed({2'b00, {VCODE_W{1'b1}}})) return '1;
    return sum[VCODE_W-1:0];
  endfunction

  function automatic trim_t positive_part(trim_t trim);
    return trim[TRIM_W-1] ? '0 : trim;
  endfunction

endpackage
