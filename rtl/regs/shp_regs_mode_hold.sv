// Hold of firmware power requests from an accepted system mode entry until the mode FSM is busy.
`include "shp_assert.svh"

module shp_regs_mode_hold (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic entry_accepted_i,  // one cycle, acknowledge of a SYS_MODE write leaving ACTIVE
    input  logic mode_busy_i,       // crossed busy level of the mode FSM
    input  logic mode_evt_i,        // one cycle, crossed SYS_MODE event
    output logic mode_busy_o
);

  // An accepted SYS_MODE write of IDLE, SLEEP or OFF refuses firmware power requests from its
  // acknowledge on. The hold covers the crossing of the busy level and ends once that level is
  // seen. It also ends on a SYS_MODE event, because an entry aborted in its first cycles can
  // raise the busy level for too short a time to be seen on a slow sys_clk. The event of an
  // earlier transition can cross after the acknowledge, so an event ends the hold only once the
  // busy level of the new entry has had MODE_HOLD_MIN cycles to cross.
  localparam int unsigned MODE_HOLD_MIN = 8;
  localparam int unsigned MODE_AGE_W = $clog2(MODE_HOLD_MIN + 1);

  logic                  mode_hold_q;
  logic                  mode_evt_seen_q;
  logic [MODE_AGE_W-1:0] mode_hold_age_q;
  logic                  mode_hold_ripe;

  assign mode_hold_ripe = mode_hold_age_q == MODE_AGE_W'(MODE_HOLD_MIN);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_hold_q     <= 1'b0;
      mode_evt_seen_q <= 1'b0;
      mode_hold_age_q <= '0;
    end else if (entry_accepted_i) begin
      mode_hold_q     <= 1'b1;
      mode_evt_seen_q <= 1'b0;
      mode_hold_age_q <= '0;
    end else if (mode_hold_q) begin
      if (mode_busy_i || (mode_hold_ripe && (mode_evt_seen_q || mode_evt_i))) begin
        mode_hold_q <= 1'b0;
      end
      if (mode_evt_i) mode_evt_seen_q <= 1'b1;
      if (!mode_hold_ripe) mode_hold_age_q <= mode_hold_age_q + 1'b1;
    end
  end

  assign mode_busy_o = mode_busy_i || mode_hold_q;

  // ASSERTIONS
  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_ASSERT(EntryRefusesRequests_A, entry_accepted_i |=> mode_busy_o, clk_i, rst_ni)
  `SHP_ASSERT(HoldOutlastsCrossing_A,
              mode_hold_q && !mode_hold_ripe && !mode_busy_i |=> mode_hold_q, clk_i, rst_ni)

endmodule
