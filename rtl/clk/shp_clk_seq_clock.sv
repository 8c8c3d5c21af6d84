// Sequencer clock of the SYS slice: the reference, or the pre-divided RO while it is lost.
`include "shp_assert.svh"

module shp_clk_seq_clock #(
  parameter int unsigned RefLimit  = 64,   // pre-divided RO cycles for a reference round trip
  parameter int unsigned RefFirst  = 32,
  parameter int unsigned RefSecond = 64,
  parameter int unsigned RoFirst   = 64,
  parameter int unsigned RoSecond  = 128
) (
  input  logic ref_clk_i,
  input  logic ref_rst_ni,   // aon reset released in ref_clk_i
  input  logic ro_clk_i,     // pre-divided RO
  input  logic ro_rst_ni,    // aon reset released in ro_clk_i
  input  logic aon_rst_ni,
  output logic ref_lost_o,   // ro_clk_i
  output logic seq_clk_o,
  output logic seq_rst_no    // aon reset released in seq_clk_o
);

  localparam int unsigned NumLeg = 2;
  localparam int unsigned LegRo = 0;
  localparam int unsigned LegRef = 1;

  typedef logic [NumLeg-1:0] leg_vec_t;

  // REFERENCE WATCH
  logic ref_stale;

  shp_clk_watch #(
    .Limit(RefLimit)
  ) u_ref_watch (
    .clk_i         (ro_clk_i),
    .rst_ni        (ro_rst_ni),
    .watched_clk_i (ref_clk_i),
    .watched_rst_ni(ref_rst_ni),
    .stale_o       (ref_stale)
  );

  leg_vec_t tgt_q;

  always_ff @(posedge ro_clk_i or negedge ro_rst_ni) begin
    if (!ro_rst_ni) begin
      tgt_q <= leg_vec_t'(1) << LegRef;
    end else begin
      tgt_q <= leg_vec_t'(1) << (ref_stale ? LegRo : LegRef);
    end
  end

  // SEQUENCER AND TIMERS
  leg_vec_t       up_raw;
  leg_vec_t       on_raw;
  leg_vec_t       up_sync;
  leg_vec_t       on_sync;
  leg_vec_t       leg_fail;
  leg_vec_t       req;
  leg_vec_t       clear;
  leg_vec_t       kill;
  logic           ref_start;
  logic           ro_start;
  logic     [2:0] ref_timer;
  logic     [2:0] ro_timer;
  logic     [2:0] ref_timer_sync;
  logic     [2:0] ro_timer_sync;
  logic           busy;

  shp_sync_2ff #(
    .Width(2 * NumLeg)
  ) u_leg_sync (
    .clk_i (ro_clk_i),
    .rst_ni(ro_rst_ni),
    .d_i   ({up_raw, on_raw}),
    .q_o   ({up_sync, on_sync})
  );

  shp_clk_timer #(
    .First (RefFirst),
    .Second(RefSecond)
  ) u_ref_timer (
    .clk_i    (ref_clk_i),
    .rst_ni   (ref_rst_ni),
    .start_i  (ref_start),
    .running_o(ref_timer[0]),
    .first_o  (ref_timer[1]),
    .second_o (ref_timer[2])
  );

  shp_clk_timer #(
    .First (RoFirst),
    .Second(RoSecond)
  ) u_ro_timer (
    .clk_i    (ro_clk_i),
    .rst_ni   (ro_rst_ni),
    .start_i  (ro_start),
    .running_o(ro_timer[0]),
    .first_o  (ro_timer[1]),
    .second_o (ro_timer[2])
  );

  shp_sync_2ff #(
    .Width(6)
  ) u_timer_sync (
    .clk_i (ro_clk_i),
    .rst_ni(ro_rst_ni),
    .d_i   ({ro_timer, ref_timer}),
    .q_o   ({ro_timer_sync, ref_timer_sync})
  );

  assign leg_fail = leg_vec_t'(ref_stale) << LegRef;

  shp_clk_switch_ctl #(
    .NumSrc (NumLeg),
    .RefIdx (LegRef),
    .BootIdx(LegRef)
  ) u_ctl (
    .clk_i      (ro_clk_i),
    .rst_ni     (ro_rst_ni),
    .tgt_i      (tgt_q),
    .up_i       (up_sync),
    .on_i       (on_sync),
    .src_fail_i (leg_fail),
    .ref_timer_i(ref_timer_sync),
    .ro_timer_i (ro_timer_sync),
    .ref_start_o(ref_start),
    .ro_start_o (ro_start),
    .req_o      (req),
    .clear_o    (clear),
    .kill_o     (kill),
    .busy_o     (busy)
  );

  // MUX
  logic seq_clk;

  shp_clk_glitchfree_mux #(
    .NumSrc(NumLeg)
  ) u_mux (
    .src_clk_i ({ref_clk_i, ro_clk_i}),
    .src_rst_ni({ref_rst_ni, ro_rst_ni}),
    .req_i     (req),
    .clear_i   (clear),
    .kill_i    (kill),
    .up_o      (up_raw),
    .on_o      (on_raw),
    .clk_o     (seq_clk)
  );

  shp_rst_sync u_seq_rst (
    .clk_i (seq_clk),
    .rst_ni(aon_rst_ni),
    .rst_no(seq_rst_no)
  );

  assign seq_clk_o  = seq_clk;
  assign ref_lost_o = ref_stale;

  logic unused_busy;
  assign unused_busy = busy;

  `SHP_ASSERT_DOMAIN(ro_clk_i, ro_rst_ni)
  `SHP_ASSERT(TargetOneHot_A, $onehot(tgt_q), ro_clk_i, ro_rst_ni)

endmodule
