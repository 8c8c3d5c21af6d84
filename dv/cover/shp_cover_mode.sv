// Cover points of the system mode FSM: entry, exit and abort cause of each mode, and the hot shutdown.
`include "shp_assert.svh"

module shp_cover_mode
  import shp_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input sys_mode_e kind_i,
    input sys_mode_e mode_i,
    input logic [2:0] abort_i,
    input logic      hot_i,
    input logic      hot_idle_i,
    input logic      hot_off_i,
    input logic      hot_boot_i
);

  // Abort codes of SYS_STAT.ABORT
  localparam logic [2:0] AbortWake = 3'd1;
  localparam logic [2:0] AbortDeny = 3'd2;
  localparam logic [2:0] AbortRefused = 3'd3;
  localparam logic [2:0] AbortWarm = 3'd4;

  sys_mode_e  mode_q;
  logic [2:0] abort_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q     <= MODE_ACTIVE;
      abort_q    <= '0;
    end else begin
      mode_q     <= mode_i;
      abort_q    <= abort_i;
    end
  end

  logic new_abort;

  assign new_abort = abort_i != abort_q;

  // ENTRY
  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_COVER(IdleEntry_C, mode_q == MODE_ACTIVE && mode_i == MODE_IDLE, clk_i, rst_ni)
  `SHP_COVER(SleepEntry_C, mode_q == MODE_ACTIVE && mode_i == MODE_SLEEP, clk_i, rst_ni)
  `SHP_COVER(OffEntry_C, mode_q == MODE_ACTIVE && mode_i == MODE_OFF && !hot_i, clk_i, rst_ni)

  // EXIT
  `SHP_COVER(IdleExit_C, mode_q == MODE_IDLE && mode_i == MODE_ACTIVE, clk_i, rst_ni)
  `SHP_COVER(SleepExit_C, mode_q == MODE_SLEEP && mode_i == MODE_ACTIVE, clk_i, rst_ni)
  `SHP_COVER(OffExit_C, mode_q == MODE_OFF && mode_i == MODE_ACTIVE, clk_i, rst_ni)

  // ABORT CAUSES
  `SHP_COVER(IdleAbortWake_C, new_abort && kind_i == MODE_IDLE && abort_i == AbortWake, clk_i,
             rst_ni)
  `SHP_COVER(IdleAbortDeny_C, new_abort && kind_i == MODE_IDLE && abort_i == AbortDeny, clk_i,
             rst_ni)
  `SHP_COVER(IdleAbortWarm_C, new_abort && kind_i == MODE_IDLE && abort_i == AbortWarm, clk_i,
             rst_ni)
  `SHP_COVER(SleepAbortWake_C, new_abort && kind_i == MODE_SLEEP && abort_i == AbortWake, clk_i,
             rst_ni)
  `SHP_COVER(SleepAbortDeny_C, new_abort && kind_i == MODE_SLEEP && abort_i == AbortDeny, clk_i,
             rst_ni)
  `SHP_COVER(SleepAbortRefused_C, new_abort && kind_i == MODE_SLEEP && abort_i == AbortRefused,
             clk_i, rst_ni)
  `SHP_COVER(SleepAbortWarm_C, new_abort && kind_i == MODE_SLEEP && abort_i == AbortWarm, clk_i,
             rst_ni)
  `SHP_COVER(OffAbortWake_C, new_abort && kind_i == MODE_OFF && abort_i == AbortWake, clk_i,
             rst_ni)
  `SHP_COVER(OffAbortDeny_C, new_abort && kind_i == MODE_OFF && abort_i == AbortDeny, clk_i,
             rst_ni)
  `SHP_COVER(OffAbortWarm_C, new_abort && kind_i == MODE_OFF && abort_i == AbortWarm, clk_i,
             rst_ni)

  // An OFF entry asks for every domain off from the mode source. The SYSTEM_OFF row accepts that
  // and no parent check can fail, so the scheduler refuses it only under a hot shutdown, which
  // reaches the FSM no later than the answer and takes precedence there.
  `SHP_ASSERT(OffNeverRefused_A, !(new_abort && kind_i == MODE_OFF && abort_i == AbortRefused),
              clk_i, rst_ni)

  // HOT SHUTDOWN
  `SHP_COVER(HotFromIdle_C, hot_idle_i, clk_i, rst_ni)
  `SHP_COVER(HotOff_C, hot_off_i, clk_i, rst_ni)
  `SHP_COVER(HotBoot_C, hot_boot_i, clk_i, rst_ni)

endmodule
