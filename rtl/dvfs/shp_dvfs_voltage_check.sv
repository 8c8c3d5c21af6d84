// Check of one DVFS rail that its voltage never falls below what its running clock needs.
`include "shp_assert.svh"

module shp_dvfs_voltage_check
  import shp_pkg::*;
  import shp_dvfs_pkg::*;
#(
    parameter bit Pair = 1'b0,
    localparam int unsigned NumPlls = Pair ? 2 : 1
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input rail_state_e                state_i,
    input rail_state_e                state_d_i,
    input opp_entry_t  [NUM_OPPS-1:0] table_i,
    input opp_idx_t                   eff_i,
    input opp_idx_t                   cur_i,
    input logic        [ VCODE_W-1:0] vreg_code_i,
    input logic                       vreg_req_i,
    input logic                       vreg_ack_i,
    input logic        [ VCODE_W-1:0] step_code_i,
    input pll_cfg_t                   target_cfg_i,
    input logic                       pll_sel_i,
    input logic        [ NumPlls-1:0] pll_en_i,
    input pll_cfg_t    [ NumPlls-1:0] pll_cfg_i,
    input logic                       lock_abort_i,
    input logic                       move_back_i,
    input logic                       raise_i,
    input logic                       restoring_i,
    input logic                       off_exit_i,
    input logic                       trim_begin_i,
    input logic                       trim_step_i,
    input trim_t                      wanted_i,
    input trim_t                      applied_i,
    input logic                       step_end_i
);

`ifndef SYNTHESIS
  function automatic logic [VCODE_W-1:0] lower_code(logic [VCODE_W-1:0] a, logic [VCODE_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  // Lowest code the regulator may be settling towards, and the untrimmed code the running clock
  // needs
  logic [VCODE_W-1:0] floor_code_q;
  logic [VCODE_W-1:0] run_code_q;
  logic               active_pll;
  logic               freq_switch;

  assign active_pll  = Pair ? pll_sel_i : 1'b0;
  assign freq_switch = (state_i == DvfsSwitch) & ~lock_abort_i;

  // Untrimmed codes taken from the table and from the record itself, never from the step codes
  logic [VCODE_W-1:0] dst_base_q;  // entry the transition goes to
  logic [VCODE_W-1:0] old_run_code_q;  // clock that ran when the transition started
  logic [VCODE_W-1:0] off_run_code_q;  // clock that ran when the OFF entry started
  logic [VCODE_W-1:0] switch_base;

  assign switch_base = off_exit_i ? off_run_code_q : restoring_i ? old_run_code_q : dst_base_q;

  // Entries that share the running PLL configuration each give a code for the same clock, so a
  // transition to one of them may lower the voltage to its code without a relock
  logic same_clock;
  assign same_clock = pll_en_i[active_pll] && pll_cfg_i[active_pll] == target_cfg_i;

  // A negative trim that a trim step carries was measured by the monitors at the running clock,
  // so it lowers the need of that clock until the clock changes. A step up keeps the lower need
  // until it ends, because a timed-out step leaves the lower applied trim. A trim step also takes
  // a lower code that firmware wrote into the running entry, as a transition on the same clock
  // does.
  trim_t               measured_trim_q;
  logic  [VCODE_W-1:0] need_code;

  assign need_code = trimmed_code(run_code_q, measured_trim_q);

  // A raise and an OFF exit need the new code before the clock, a lower only what either the old
  // or the new clock needs
  logic switch_covered;

  always_comb begin
    if (raise_i || off_exit_i) begin
      switch_covered = floor_code_q >= step_code_i && floor_code_q >= switch_base;
    end else begin
      switch_covered = floor_code_q >= lower_code(switch_base, need_code);
    end
  end

  // Steps of the rail since the last trim step
  logic after_step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      floor_code_q    <= '0;
      run_code_q      <= '0;
      dst_base_q      <= '0;
      old_run_code_q  <= '0;
      off_run_code_q  <= '0;
      measured_trim_q <= '0;
      after_step_q    <= 1'b0;
    end else begin
      if (vreg_req_i && vreg_ack_i) floor_code_q <= vreg_code_i;
      else if (vreg_req_i && vreg_code_i < floor_code_q) floor_code_q <= vreg_code_i;

      if (state_i == DvfsIdle && state_d_i == DvfsStart) begin
        dst_base_q     <= table_i[eff_i].vcode;
        old_run_code_q <= run_code_q;
      end
      if (state_i == DvfsOffPll) off_run_code_q <= run_code_q;

      if (freq_switch) run_code_q <= switch_base;
      else if (move_back_i) run_code_q <= old_run_code_q;
      else if (state_i == DvfsOffPll) run_code_q <= '0;
      else if (state_i == DvfsStart && same_clock && dst_base_q < run_code_q)
        run_code_q <= dst_base_q;
      else if (trim_begin_i && table_i[cur_i].vcode < run_code_q)
        run_code_q <= table_i[cur_i].vcode;

      if (freq_switch || move_back_i || state_i == DvfsOffPll) measured_trim_q <= '0;
      else if (trim_begin_i && wanted_i[TRIM_W-1] && wanted_i < measured_trim_q)
        measured_trim_q <= wanted_i;
      else if (step_end_i) measured_trim_q <= applied_i[TRIM_W-1] ? applied_i : '0;

      if (trim_begin_i) after_step_q <= 1'b0;
      else if ($rose(vreg_req_i) && !trim_step_i) after_step_q <= 1'b1;
    end
  end

  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_ASSERT(VregNeverBelowClock_A, $rose(vreg_req_i) |-> vreg_code_i >= need_code, clk_i, rst_ni)
  `SHP_ASSERT(ClockNeedsVoltage_A, freq_switch |-> switch_covered, clk_i, rst_ni)
  `SHP_ASSERT(NoNegativeTrimAfterStep_A, after_step_q |-> vreg_code_i >= run_code_q, clk_i, rst_ni)
`endif

endmodule
