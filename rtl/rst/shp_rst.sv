// Reset sources, internal resets and the 32 staged functional resets.
`include "shp_assert.svh"

module shp_rst
  import shp_pkg::*;
(
    input  logic                         ref_clk_i,
    input  logic                         sys_clk_i,
    input  clk_vec_t                     slice_clk_i,
    input  clk_vec_t                     rst_safe_i,
    input  logic                         por_ni,
    input  logic                         brownout_i,
    input  logic                         wdog_req_i,
    input  logic                         dbg_req_i,
    input  logic                         therm_rst_i,
    input  logic                         therm_boot_req_i,
    input  rst_req_e                     sw_rst_req_i,
    input  logic                         sw_rst_req_valid_i,
    input  logic                         wdog_cold_i,
    input  logic                         dbg_cold_i,
    input  logic       [            7:0] stage_cycles_i,
    input  logic                         boot_release_i,
    input  logic                         ro_div_reloaded_i,
    input  logic                         clk_boot_done_i,
    input  dom_vec_t                     target_i,
    input  dom_vec_t                     soft_rst_hold_i,
    input  dom_vec_t                     powering_up_i,
    input  dom_vec_t                     ramping_i,
    input  pd_state_e  [NUM_DOMAINS-1:0] pd_state_i,
    input  dom_vec_t                     clk_running_i,
    output dom_vec_t                     warm_quiesce_req_o,
    input  logic                         warm_quiesce_done_i,
    output logic                         aon_por_no,
    output logic                         aon_rst_no,
    output logic                         core_rst_no,
    output rst_vec_t                     rst_no,
    output dom_vec_t                     rst_released_o,
    output dom_vec_t                     rst_asserted_o,
    output rst_cause_e                   rst_cause_o,
    output logic                         cold_rst_o,
    output logic                         warm_rst_o,
    output logic                         mgmt_released_o,
    output logic                         chain_err_evt_o,
    output logic       [  DOM_IDX_W-1:0] chain_err_dom_o
);

  logic     aon_pin_rst_n;
  logic     core_release;
  logic     therm_evt_ref;
  logic     therm_busy;
  logic     clk_boot_done_ref;
  logic     warm_busy_ref;
  logic     warm_req_ref;
  logic     warm_req_sys;
  rst_vec_t release_en;
  rst_vec_t released_sys;

  // INTERNAL RESETS
  assign aon_pin_rst_n = por_ni & ~brownout_i;

  shp_rst_sync u_sync_por (
      .clk_i (ref_clk_i),
      .rst_ni(por_ni),
      .rst_no(aon_por_no)
  );

  shp_rst_sync u_sync_aon (
      .clk_i (ref_clk_i),
      .rst_ni(aon_pin_rst_n),
      .rst_no(aon_rst_no)
  );

  // core_release is a ref_clk flop cleared by aon_rst_n, so it also carries
  // the brownout and POR assertion into the core reset.
  shp_rst_sync u_sync_core (
      .clk_i (sys_clk_i),
      .rst_ni(core_release),
      .rst_no(core_rst_no)
  );

  // CROSSINGS INTO REF_CLK
  // The source toggle is kept under aon_rst_n: a core reset clearing a set
  // toggle would look like a new thermal event on the ref_clk side.
  shp_pulse_sync u_sync_therm (
      .src_clk_i  (sys_clk_i),
      .src_rst_ni (aon_rst_no),
      .src_pulse_i(therm_rst_i),
      .src_busy_o (therm_busy),
      .dst_clk_i  (ref_clk_i),
      .dst_rst_ni (aon_rst_no),
      .dst_pulse_o(therm_evt_ref)
  );

  shp_sync_2ff #(
      .Width(3)
  ) u_sync_to_ref (
      .clk_i (ref_clk_i),
      .rst_ni(aon_rst_no),
      .d_i   ({rst_no[R_MGMT], warm_rst_o, clk_boot_done_i}),
      .q_o   ({mgmt_released_o, warm_busy_ref, clk_boot_done_ref})
  );

  // One hot shutdown gives one pulse, far apart from the next.
  logic unused_therm_busy;
  assign unused_therm_busy = therm_busy;

  // SOURCES AND CAUSE
  shp_rst_src u_src (
      .clk_i             (ref_clk_i),
      .por_rst_ni        (aon_por_no),
      .rst_ni            (aon_rst_no),
      .brownout_i        (brownout_i),
      .wdog_req_i        (wdog_req_i),
      .dbg_req_i         (dbg_req_i),
      .therm_evt_i       (therm_evt_ref),
      .therm_boot_i      (therm_boot_req_i),
      .sw_rst_req_i      (sw_rst_req_i),
      .sw_rst_req_valid_i(sw_rst_req_valid_i),
      .wdog_cold_i       (wdog_cold_i),
      .dbg_cold_i        (dbg_cold_i),
      .boot_release_i    (boot_release_i),
      .ro_div_reloaded_i (ro_div_reloaded_i),
      .clk_boot_done_i   (clk_boot_done_ref),
      .warm_busy_i       (warm_busy_ref),
      .core_release_o    (core_release),
      .cold_rst_o        (cold_rst_o),
      .warm_req_o        (warm_req_ref),
      .rst_cause_o       (rst_cause_o)
  );

  // CROSSINGS INTO SYS_CLK
  shp_sync_2ff u_sync_warm_req (
      .clk_i (sys_clk_i),
      .rst_ni(core_rst_no),
      .d_i   (warm_req_ref),
      .q_o   (warm_req_sys)
  );

  shp_sync_2ff #(
      .Width(NUM_RESETS)
  ) u_sync_released (
      .clk_i (sys_clk_i),
      .rst_ni(core_rst_no),
      .d_i   (rst_no),
      .q_o   (released_sys)
  );

  // The stage length is written on ref_clk at any time, so a new value is
  // taken only once two synchronized samples agree.
  logic [7:0] stage_sync;
  logic [7:0] stage_prev_q;
  logic [7:0] stage_cycles_q;

  shp_sync_2ff #(
      .Width     (8),
      .ResetValue(RST_STAGE_CYCLES_RESET)
  ) u_sync_stage (
      .clk_i (sys_clk_i),
      .rst_ni(core_rst_no),
      .d_i   (stage_cycles_i),
      .q_o   (stage_sync)
  );

  always_ff @(posedge sys_clk_i or negedge core_rst_no) begin
    if (!core_rst_no) begin
      stage_prev_q   <= RST_STAGE_CYCLES_RESET;
      stage_cycles_q <= RST_STAGE_CYCLES_RESET;
    end else begin
      stage_prev_q <= stage_sync;
      if (stage_sync == stage_prev_q) begin
        stage_cycles_q <= stage_sync;
      end
    end
  end

  // RELEASE CONTROL
  shp_rst_chain u_chain (
      .clk_i              (sys_clk_i),
      .rst_ni             (core_rst_no),
      .stage_cycles_i     (stage_cycles_q),
      .warm_req_i         (warm_req_sys),
      .target_i           (target_i),
      .soft_rst_hold_i    (soft_rst_hold_i),
      .powering_up_i      (powering_up_i),
      .ramping_i          (ramping_i),
      .pd_state_i         (pd_state_i),
      .clk_running_i      (clk_running_i),
      .released_i         (released_sys),
      .warm_quiesce_done_i(warm_quiesce_done_i),
      .release_o          (release_en),
      .warm_quiesce_req_o (warm_quiesce_req_o),
      .warm_rst_o         (warm_rst_o),
      .rst_released_o     (rst_released_o),
      .rst_asserted_o     (rst_asserted_o),
      .chain_err_evt_o    (chain_err_evt_o),
      .chain_err_dom_o    (chain_err_dom_o)
  );

  // OUTPUT SYNCHRONIZERS
  // The release enables are cleared asynchronously by core_rst_n, so every
  // output asserts with the core reset without waiting for its clock. Each
  // runs on its slice's undivided clock, which keeps running behind a closed
  // gate, and releases only on an edge that is not also a rising edge of the
  // divided clock.
  //
  // core_rst_n is also combined into each output reset. A release enable that
  // starts at 1 while core_rst_n starts low, with no edge on it, would
  // otherwise hold its value in simulation until the first sys_clk edge.
  for (genvar r = 0; r < NUM_RESETS; r++) begin : g_out
    logic out_rst_n;

    shp_rst_comb #(
        .Width(2)
    ) u_out_rst (
        .rst_ni({release_en[r], core_rst_no}),
        .rst_no(out_rst_n)
    );

    shp_rst_sync_en u_sync_out (
        .clk_i (slice_clk_i[RST_CLOCK[r]]),
        .rst_ni(out_rst_n),
        .en_i  (rst_safe_i[RST_CLOCK[r]]),
        .rst_no(rst_no[r])
    );
  end

  // ASSERTIONS
  `SHP_ASSERT_DOMAIN(ref_clk_i, aon_por_no)
  `SHP_ASSERT_DOMAIN(ref_clk_i, aon_rst_no)
  `SHP_ASSERT_DOMAIN(sys_clk_i, core_rst_no)
  `SHP_ASSERT(CoreHeldWithAon_A, !aon_rst_no |-> !core_release, ref_clk_i, aon_por_no)
  `SHP_ASSERT(NoWarmInCold_A, cold_rst_o |-> !warm_req_ref, ref_clk_i, aon_rst_no)
  `SHP_ASSERT_KNOWN(RstKnown_A, rst_no, sys_clk_i, core_rst_no)

  // A release of aon_rst_n that POR did not share ends a brownout, which the
  // log must hold by the next edge.
  `SHP_ASSERT(BrownoutResetLogged_A, $rose(aon_rst_no) && $past(aon_por_no, 2)
                                     |=> (rst_cause_o == CAUSE_BROWNOUT), ref_clk_i, aon_por_no)

endmodule
