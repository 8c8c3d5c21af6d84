// Regulator handshake of one DVFS rail and the record of its step codes and their trims.
`include "shp_assert.svh"

module shp_dvfs_vreg
  import shp_pkg::*;
  import shp_dvfs_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  rail_state_e                state_i,
    input  opp_entry_t  [NUM_OPPS-1:0] table_i,
    input  opp_idx_t                   eff_i,
    input  opp_idx_t                   cur_i,
    input  logic                       vreg_ack_i,
    input  logic                       expired_i,       // regulator timeout of the step
    input  logic                       off_entry_i,     // the step parks the rail for OFF
    input  trim_t                      wanted_i,
    input  logic                       trim_begin_i,
    input  logic                       step_begin_i,
    input  logic                       off_begin_i,
    input  logic                       restore_i,       // back to what ran before
    output logic        [ VCODE_W-1:0] vreg_code_o,
    output logic                       vreg_req_o,
    output logic        [ VCODE_W-1:0] step_code_o,
    output trim_t                      applied_o,
    output logic                       step_end_o,
    output logic                       step_timeout_o,
    output logic        [ VCODE_W-1:0] low_code_o
);

  function automatic trim_t lower_trim(trim_t a, trim_t b);
    return (a < b) ? a : b;
  endfunction

  // OFF PARK CODE
  // The parked slices run on the reference, so the rail parks at the code of the lowest entry
  // that runs at the reference rate or faster, or of the top entry if none does.
  logic [NUM_OPPS-1:0] ref_rate_q;
  logic [ VCODE_W-1:0] park_code_q;

  function automatic logic [VCODE_W-1:0] lowest_ref_code(logic [NUM_OPPS-1:0] ok);
    logic [VCODE_W-1:0] code;
    code = table_i[NUM_OPPS-1].vcode;
    for (int e = NUM_OPPS - 1; e >= 0; e--) begin
      if (ok[e]) code = table_i[e].vcode;
    end
    return code;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_rate_q  <= '0;
      park_code_q <= '0;
    end else begin
      for (int unsigned e = 0; e < NUM_OPPS; e++) begin
        ref_rate_q[e] <= table_i[e].pll.fbdiv >= 12'(table_i[e].pll.refdiv * table_i[e].pll.postdiv);
      end
      park_code_q <= lowest_ref_code(ref_rate_q);
    end
  end

  // STEP CODES AND TRIMS
  logic [VCODE_W-1:0] vcode_q;
  logic vreq_q;
  logic [VCODE_W-1:0] step_code_q;  // target of the transition step in progress
  logic [VCODE_W-1:0] old_code_q;  // code that ran before the transition
  trim_t applied_q;  // trim in the code the regulator last settled to
  trim_t step_trim_q;  // trim carried by the code of the step in progress
  trim_t old_trim_q;  // trim of the code the rail returns to after an abort or an OFF exit
  logic [VCODE_W-1:0] trim_code_q;
  logic step_end_q;
  logic step_timeout_q;
  logic [VCODE_W-1:0] trim_start_code;
  logic [VCODE_W-1:0] old_code;

  assign trim_start_code = trimmed_code(table_i[cur_i].vcode, wanted_i);

  // A negative trim was measured at the old clock only, so a step back or an OFF exit drops it
  assign old_code = applied_q[TRIM_W-1] ? table_i[cur_i].vcode : vcode_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vcode_q        <= '0;
      vreq_q         <= 1'b0;
      step_code_q    <= '0;
      old_code_q     <= '0;
      applied_q      <= '0;
      step_trim_q    <= '0;
      old_trim_q     <= '0;
      trim_code_q    <= '0;
      step_end_q     <= 1'b0;
      step_timeout_q <= 1'b0;
    end else begin
      step_end_q     <= 1'b0;
      step_timeout_q <= 1'b0;

      // Record of the step, kept from the start of a transition or an OFF entry
      if (trim_begin_i) begin
        step_trim_q <= wanted_i;
        trim_code_q <= trim_start_code;
        if (!vreg_ack_i) vcode_q <= trim_start_code;
      end
      if (step_begin_i) begin
        step_code_q <= trimmed_code(table_i[eff_i].vcode, positive_part(wanted_i));
        step_trim_q <= positive_part(wanted_i);
        old_code_q  <= old_code;
        old_trim_q  <= positive_part(applied_q);
      end
      if (off_begin_i) begin
        old_code_q <= old_code;
        old_trim_q <= positive_part(applied_q);
      end
      if (restore_i) begin
        step_code_q <= old_code_q;
        step_trim_q <= old_trim_q;
      end

      unique case (state_i)
        DvfsOffPll: begin
          step_code_q <= park_code_q;
        end

        DvfsVregCode: begin
          if (expired_i) begin
            if (!off_entry_i) applied_q <= lower_trim(applied_q, step_trim_q);
          end else if (!vreg_ack_i) begin
            vcode_q <= step_code_q;
          end
        end

        DvfsVregReq: begin
          vreq_q <= 1'b1;
          if (vreg_ack_i) begin
            vreq_q <= 1'b0;
            if (!off_entry_i) applied_q <= step_trim_q;
          end else if (expired_i) begin
            vreq_q <= 1'b0;
            if (!off_entry_i) applied_q <= lower_trim(applied_q, step_trim_q);
          end
        end

        DvfsTrimCode: begin
          if (expired_i) begin
            applied_q      <= lower_trim(applied_q, step_trim_q);
            step_end_q     <= 1'b1;
            step_timeout_q <= 1'b1;
          end else if (!vreg_ack_i) begin
            vcode_q <= trim_code_q;
          end
        end

        // A trim step that times out raises no DVFS error, the AVS loop reports it
        DvfsTrimReq: begin
          vreq_q <= 1'b1;
          if (vreg_ack_i) begin
            vreq_q     <= 1'b0;
            applied_q  <= step_trim_q;
            step_end_q <= 1'b1;
          end else if (expired_i) begin
            vreq_q         <= 1'b0;
            applied_q      <= lower_trim(applied_q, step_trim_q);
            step_end_q     <= 1'b1;
            step_timeout_q <= 1'b1;
          end
        end

        default: ;
      endcase
    end
  end

  // LOWEST CODE OF THE MOMENT
  // A lower code counts from the cycle its request rises, a higher one from the cycle the request
  // falls after the ack, and a step that times out leaves the code where it is.
  logic               request_rise;
  logic [VCODE_W-1:0] low_code_q;

  assign request_rise = (state_i inside {DvfsVregReq, DvfsTrimReq}) & ~vreq_q & ~vreg_ack_i
                      & ~expired_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_code_q <= '0;
    end else if (vreq_q && vreg_ack_i) begin
      low_code_q <= vcode_q;
    end else if (request_rise && vcode_q < low_code_q) begin
      low_code_q <= vcode_q;
    end
  end

  // OUTPUTS
  assign vreg_code_o    = vcode_q;
  assign vreg_req_o     = vreq_q;
  assign step_code_o    = step_code_q;
  assign applied_o      = applied_q;
  assign step_end_o     = step_end_q;
  assign step_timeout_o = step_timeout_q;
  assign low_code_o     = low_code_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic trim_step;
  logic trim_open_q;  // a trim step has not yet answered

  assign trim_step = state_i inside {DvfsTrimCode, DvfsTrimReq};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trim_open_q <= 1'b0;
    end else if (trim_begin_i) begin
      trim_open_q <= 1'b1;
    end else if (step_end_q) begin
      trim_open_q <= 1'b0;
    end
  end
`endif

  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_ASSERT(RegulatorOneOwner_A,
              vreg_req_o && $past(vreg_req_o) |-> trim_step == $past(trim_step), clk_i, rst_ni)
  `SHP_ASSERT(TrimStepEndsFirst_A, state_i inside {DvfsStart, DvfsOffPark} && $past
                                   (state_i == DvfsIdle) |-> !trim_open_q && !$past(vreg_req_o),
              clk_i, rst_ni)
  `SHP_ASSERT(OneTrimStep_A, trim_begin_i |-> !trim_open_q, clk_i, rst_ni)
  `SHP_ASSERT(StepEndAnswersStep_A, step_end_o |-> trim_open_q, clk_i, rst_ni)
  `SHP_ASSERT(VregCodeHeld_A, vreg_req_o |-> $stable(vreg_code_o), clk_i, rst_ni)
  `SHP_ASSERT(VregCodeChangesIdle_A, $changed(vreg_code_o) |-> $past(!vreg_req_o && !vreg_ack_i),
              clk_i, rst_ni)
  `SHP_ASSERT(RequestInRequestState_A, vreg_req_o |-> state_i inside {DvfsVregReq, DvfsTrimReq},
              clk_i, rst_ni)
  `SHP_ASSERT(StepEndFromTrimStep_A, step_end_o |-> $past
                                     (state_i inside {DvfsTrimCode, DvfsTrimReq}), clk_i, rst_ni)
  `SHP_ASSERT(NoRequestInOff_A, state_i == DvfsOff |-> !vreg_req_o, clk_i, rst_ni)
  `SHP_ASSERT(TimeoutEndsStep_A, step_timeout_o |-> step_end_o, clk_i, rst_ni)
  `SHP_ASSERT(OneRecordEvent_A, $onehot0({trim_begin_i, step_begin_i, off_begin_i, restore_i}),
              clk_i, rst_ni)
  `SHP_ASSERT(AppliedOnlyByStep_A,
              $changed(applied_o) |-> $past
              (state_i inside {DvfsVregCode, DvfsVregReq, DvfsTrimCode, DvfsTrimReq}), clk_i,
              rst_ni)
  `SHP_COVER(TrimStep_C, step_end_o && !step_timeout_o, clk_i, rst_ni)
  `SHP_COVER(TrimTimeout_C, step_end_o && step_timeout_o, clk_i, rst_ni)
  `SHP_COVER(NegativeTrimCleared_C, $fell(applied_o[TRIM_W-1]) && $past(state_i == DvfsVregReq),
             clk_i, rst_ni)
  `SHP_ASSERT(LowCodeFallsWithRequest_A, $rose(vreg_req_o) |-> low_code_o <= vreg_code_o, clk_i,
              rst_ni)
  `SHP_ASSERT_KNOWN(VregKnown_A, {vreg_req_o, vreg_code_o, low_code_o}, clk_i, rst_ni)

endmodule
