// Formal harness of one two-source slice whose source clocks may stop and resume.
module shp_clk_pulse_fv
  import shp_pkg::*;
#(
  parameter int unsigned HalfA      = 2,  // shortest level of source 0 (RO leg), in steps
  parameter int unsigned HalfB      = 3,  // shortest level of source 1 (REF leg), in steps
  parameter int unsigned HalfS      = 1,  // shortest level of the sequencer clock, in steps
  parameter int unsigned ResetSteps = 2
) (
  input logic       gclk,      // only clocks the monitor, which is moved onto the global clock
  input logic       clk_a,
  input logic       clk_b,
  input logic       clk_s,
  input logic       tgt_sel,
  input logic [1:0] div_sel,
  input logic       tag_sel,
  input logic [1:0] fail_sel,
  input logic       stop_req,
  input logic       throttle
);

  localparam int unsigned NumSrc = 2;
  localparam int unsigned MinHalf = (HalfA < HalfB) ? HalfA : HalfB;
  localparam int unsigned CntW = 2;  // ages saturate at 3, enough for the longest half period

  // STEP COUNTER, RESET AND LEVEL AGES
  // Signal order: clk_a, clk_b, clk_s, mux_clk, out_clk. An age is the number of steps the
  // previous level had lasted when the signal last changed, counted up to now.
  logic                 rst_n;
  logic                 mux_clk;
  logic                 out_clk;
  logic [4:0]           last;
  logic [4:0][CntW-1:0] age;

  shp_clk_fv_monitor #(
    .Width     (CntW),
    .ResetSteps(ResetSteps),
    .NumSig    (5)
  ) u_monitor (
    .gclk_i(gclk),
    .sig_i ({out_clk, mux_clk, clk_s, clk_b, clk_a}),
    .rst_no(rst_n),
    .last_o(last),
    .age_o (age)
  );

  // ASSUMPTIONS
  // A source holds each level for at least its half period and may stay at a level for ever,
  // which is a stop, and resume later. The sources are low while the reset is asserted.
  always_comb begin
    assume (clk_a == last[0] || age[0] >= CntW'(HalfA));
    assume (clk_b == last[1] || age[1] >= CntW'(HalfB));
    assume (clk_s == last[2] || age[2] >= CntW'(HalfS));
    assume (rst_n || (!clk_a && !clk_b));
  end

  // SEQUENCER SIDE
  logic              sys_rst_n;
  logic [NumSrc-1:0] tgt_q;
  logic [ DIV_W-1:0] div_q;
  logic              tag_q;
  logic [NumSrc-1:0] fail_q;

  shp_rst_sync u_sys_rst (
    .clk_i (clk_s),
    .rst_ni(rst_n),
    .rst_no(sys_rst_n)
  );

  always_ff @(posedge clk_s or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      tgt_q  <= 2'b01;
      div_q  <= DIV_W'(1);
      tag_q  <= 1'b0;
      fail_q <= '0;
    end else begin
      tgt_q  <= tgt_sel ? 2'b10 : 2'b01;
      div_q  <= (div_sel == 2'd0) ? DIV_W'(1) : DIV_W'(div_sel);
      tag_q  <= tag_sel;
      fail_q <= fail_sel;
    end
  end

  // SLICE
  logic [NumSrc-1:0] src_clk;
  logic [NumSrc-1:0] src_rst_n;
  logic [NumSrc-1:0] up_raw;
  logic [NumSrc-1:0] on_raw;
  logic [NumSrc-1:0] up_sync;
  logic [NumSrc-1:0] on_sync;
  logic [NumSrc-1:0] req;
  logic [NumSrc-1:0] clear;
  logic [NumSrc-1:0] kill;
  logic              ref_start;
  logic              ro_start;
  logic [       2:0] ref_timer;
  logic [       2:0] ro_timer;
  logic [       2:0] ref_timer_sync;
  logic [       2:0] ro_timer_sync;
  logic              busy;

  assign src_clk = {clk_b, clk_a};

  for (genvar s = 0; s < NumSrc; s++) begin : g_src_rst
    shp_rst_sync u_rst (
      .clk_i (src_clk[s]),
      .rst_ni(rst_n),
      .rst_no(src_rst_n[s])
    );
  end

  shp_sync_2ff #(
    .Width(2 * NumSrc + 6)
  ) u_sync (
    .clk_i (clk_s),
    .rst_ni(sys_rst_n),
    .d_i   ({up_raw, on_raw, ro_timer, ref_timer}),
    .q_o   ({up_sync, on_sync, ro_timer_sync, ref_timer_sync})
  );

  shp_clk_timer #(
    .First (1),
    .Second(2)
  ) u_ref_timer (
    .clk_i    (clk_b),
    .rst_ni   (src_rst_n[1]),
    .start_i  (ref_start),
    .running_o(ref_timer[0]),
    .first_o  (ref_timer[1]),
    .second_o (ref_timer[2])
  );

  shp_clk_timer #(
    .First (1),
    .Second(2)
  ) u_ro_timer (
    .clk_i    (clk_a),
    .rst_ni   (src_rst_n[0]),
    .start_i  (ro_start),
    .running_o(ro_timer[0]),
    .first_o  (ro_timer[1]),
    .second_o (ro_timer[2])
  );

  shp_clk_switch_ctl #(
    .NumSrc (NumSrc),
    .RefIdx (1),
    .BootIdx(0)
  ) u_ctl (
    .clk_i      (clk_s),
    .rst_ni     (sys_rst_n),
    .tgt_i      (tgt_q),
    .up_i       (up_sync),
    .on_i       (on_sync),
    .src_fail_i (fail_q),
    .ref_timer_i(ref_timer_sync),
    .ro_timer_i (ro_timer_sync),
    .ref_start_o(ref_start),
    .ro_start_o (ro_start),
    .req_o      (req),
    .clear_o    (clear),
    .kill_o     (kill),
    .busy_o     (busy)
  );

  shp_clk_glitchfree_mux #(
    .NumSrc(NumSrc)
  ) u_mux (
    .src_clk_i (src_clk),
    .src_rst_ni(src_rst_n),
    .req_i     (req),
    .clear_i   (clear),
    .kill_i    (kill),
    .up_o      (up_raw),
    .on_o      (on_raw),
    .clk_o     (mux_clk)
  );

  logic             mux_rst_n;
  logic [DIV_W-1:0] div_run;
  logic             tag_run;
  logic             gated;

  shp_rst_sync u_mux_rst (
    .clk_i (mux_clk),
    .rst_ni(rst_n),
    .rst_no(mux_rst_n)
  );

  shp_clk_div #(
    .Gateable (1'b1),
    .Throttled(1'b1)
  ) u_div (
    .clk_i     (mux_clk),
    .rst_ni    (mux_rst_n),
    .div_i     (div_q),
    .div_tag_i (tag_q),
    .div_o     (div_run),
    .div_tag_o (tag_run),
    .stop_req_i(stop_req),
    .stop_arm_i(1'b0),
    .qacceptn_i(1'b1),
    .throttle_i(throttle),
    .gated_o   (gated),
    .clk_o     (out_clk)
  );

  // PROPERTIES
  // No level of the mux output or of the divided and gated output is shorter than the shorter
  // half period of the two sources.
  always_comb begin
    if (rst_n) begin
      MuxPulseWidth_A : assert (mux_clk == last[3] || age[3] >= CntW'(MinHalf));
      OutPulseWidth_A : assert (out_clk == last[4] || age[4] >= CntW'(MinHalf));
    end
  end

  // COVERS
  // The depth must reach a completed switch to REF and a divided output.
  always_comb begin
    if (rst_n) begin
      SwitchedToRef_C : cover (req == 2'b10 && up_sync == 2'b10 && !busy && out_clk);
      KilledLeg_C : cover (kill != '0);
      DividedByThree_C : cover (div_run == DIV_W'(3) && out_clk);
    end
  end

  logic unused;
  assign unused = busy ^ gated ^ (|div_run) ^ tag_run;

endmodule
