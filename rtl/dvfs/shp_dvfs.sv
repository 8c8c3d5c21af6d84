// DVFS: three independent rail controllers and their PLL and regulator ports.
`include "shp_assert.svh"

module shp_dvfs
  import shp_pkg::*;
(
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             us_tick_i,
    input  dvfs_cfg_t                                        cfg_i,
    output dvfs_stat_t                                       stat_o,
    input  logic        [    NUM_RAILS-1:0][      OPP_W-1:0] therm_cap_i,
    input  slice_stat_t [   NUM_CLOCKS-1:0]                  slice_stat_i,
    input  pd_state_e   [  NUM_DOMAINS-1:0]                  pd_state_i,
    output clk_vec_t                                         park_o,
    output logic                                             compute_pll_sel_o,
    output logic        [     NUM_SRCS-1:0]                  src_mask_o,
    output logic        [     NUM_PLLS-1:0][METER_CNT_W-1:0] pll_lo_o,
    output logic        [     NUM_PLLS-1:0][METER_CNT_W-1:0] pll_hi_o,
    input  logic                                             aon_park_i,
    output logic                                             aon_parked_o,
    output logic        [     NUM_PLLS-1:0]                  pll_en_o,
    output pll_cfg_t    [     NUM_PLLS-1:0]                  pll_cfg_o,
    input  logic        [     NUM_PLLS-1:0]                  pll_lock_i,
    output logic        [    NUM_RAILS-1:0][    VCODE_W-1:0] vreg_code_o,
    output logic        [    NUM_RAILS-1:0]                  vreg_req_o,
    input  logic        [    NUM_RAILS-1:0]                  vreg_ack_i,
    input  trim_t       [NUM_AVS_RAILS-1:0]                  trim_i,
    output trim_rsp_t   [NUM_AVS_RAILS-1:0]                  trim_rsp_o,
    output logic        [      VCODE_W-1:0]                  compute_code_o
);

  // PLL indices of each rail
  localparam int unsigned PllCompute = 0;
  localparam int unsigned PllNoc = 2;
  localparam int unsigned PllSoc = 3;

  // INPUT SYNCHRONIZERS
  logic [ NUM_PLLS-1:0] lock_sync;
  logic [NUM_RAILS-1:0] ack_sync;

  shp_sync_2ff #(
      .Width(NUM_PLLS)
  ) u_lock_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (pll_lock_i),
      .q_o   (lock_sync)
  );

  shp_sync_2ff #(
      .Width(NUM_RAILS)
  ) u_ack_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (vreg_ack_i),
      .q_o   (ack_sync)
  );

  // SYSTEM OFF REQUEST (ref_clk level)
  logic park_sync;

  shp_sync_2ff u_park_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (aon_park_i),
      .q_o   (park_sync)
  );

  // POWERED DOMAINS
  dom_vec_t powered;

  always_comb begin
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      powered[d] = !(pd_state_i[d] inside {PD_OFF, PD_FAULT});
    end
  end

  // RAIL CONTROLLERS
  logic      [NUM_RAILS-1:0] rail_off;

  clk_vec_t                  compute_park;
  clk_vec_t                  noc_park;
  clk_vec_t                  soc_park;
  logic                      noc_sel;
  logic                      soc_sel;
  logic      [          1:0] compute_mask;
  logic                      noc_mask;
  logic                      soc_mask;
  trim_rsp_t                 soc_trim_rsp;  // SOC has no AVS
  logic      [  VCODE_W-1:0] noc_low_code;
  logic      [  VCODE_W-1:0] soc_low_code;

  shp_dvfs_rail #(
      .Rail(RAIL_COMPUTE)
  ) u_compute (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .us_tick_i        (us_tick_i),
      .opp_we_i         (cfg_i.opp_we[RAIL_COMPUTE]),
      .opp_req_i        (cfg_i.opp_req[RAIL_COMPUTE]),
      .cap_i            (therm_cap_i[RAIL_COMPUTE]),
      .table_i          (cfg_i.table_entry[RAIL_COMPUTE]),
      .lock_timeout_us_i(cfg_i.lock_timeout_us),
      .vreg_timeout_us_i(cfg_i.vreg_timeout_us),
      .slice_stat_i     (slice_stat_i),
      .powered_i        (powered),
      .pll_lock_i       (lock_sync[PllCompute+:2]),
      .vreg_ack_i       (ack_sync[RAIL_COMPUTE]),
      .off_i            (park_sync),
      .off_o            (rail_off[RAIL_COMPUTE]),
      .stat_o           (stat_o.rail[RAIL_COMPUTE]),
      .done_evt_o       (stat_o.done_evt[RAIL_COMPUTE]),
      .err_evt_o        (stat_o.err_evt[RAIL_COMPUTE]),
      .err_o            (stat_o.err[RAIL_COMPUTE]),
      .park_o           (compute_park),
      .pll_sel_o        (compute_pll_sel_o),
      .pll_en_o         (pll_en_o[PllCompute+:2]),
      .pll_cfg_o        (pll_cfg_o[PllCompute+:2]),
      .pll_mask_o       (compute_mask),
      .pll_lo_o         (pll_lo_o[PllCompute+:2]),
      .pll_hi_o         (pll_hi_o[PllCompute+:2]),
      .vreg_code_o      (vreg_code_o[RAIL_COMPUTE]),
      .vreg_req_o       (vreg_req_o[RAIL_COMPUTE]),
      .low_code_o       (compute_code_o),
      .trim_i           (trim_i[RAIL_COMPUTE]),
      .trim_rsp_o       (trim_rsp_o[RAIL_COMPUTE])
  );

  shp_dvfs_rail #(
      .Rail(RAIL_NOC)
  ) u_noc (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .us_tick_i        (us_tick_i),
      .opp_we_i         (cfg_i.opp_we[RAIL_NOC]),
      .opp_req_i        (cfg_i.opp_req[RAIL_NOC]),
      .cap_i            (therm_cap_i[RAIL_NOC]),
      .table_i          (cfg_i.table_entry[RAIL_NOC]),
      .lock_timeout_us_i(cfg_i.lock_timeout_us),
      .vreg_timeout_us_i(cfg_i.vreg_timeout_us),
      .slice_stat_i     (slice_stat_i),
      .powered_i        (powered),
      .pll_lock_i       (lock_sync[PllNoc]),
      .vreg_ack_i       (ack_sync[RAIL_NOC]),
      .off_i            (park_sync),
      .off_o            (rail_off[RAIL_NOC]),
      .stat_o           (stat_o.rail[RAIL_NOC]),
      .done_evt_o       (stat_o.done_evt[RAIL_NOC]),
      .err_evt_o        (stat_o.err_evt[RAIL_NOC]),
      .err_o            (stat_o.err[RAIL_NOC]),
      .park_o           (noc_park),
      .pll_sel_o        (noc_sel),
      .pll_en_o         (pll_en_o[PllNoc]),
      .pll_cfg_o        (pll_cfg_o[PllNoc]),
      .pll_mask_o       (noc_mask),
      .pll_lo_o         (pll_lo_o[PllNoc]),
      .pll_hi_o         (pll_hi_o[PllNoc]),
      .vreg_code_o      (vreg_code_o[RAIL_NOC]),
      .vreg_req_o       (vreg_req_o[RAIL_NOC]),
      .low_code_o       (noc_low_code),
      .trim_i           (trim_i[RAIL_NOC]),
      .trim_rsp_o       (trim_rsp_o[RAIL_NOC])
  );

  shp_dvfs_rail #(
      .Rail(RAIL_SOC)
  ) u_soc (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .us_tick_i        (us_tick_i),
      .opp_we_i         (cfg_i.opp_we[RAIL_SOC]),
      .opp_req_i        (cfg_i.opp_req[RAIL_SOC]),
      .cap_i            (therm_cap_i[RAIL_SOC]),
      .table_i          (cfg_i.table_entry[RAIL_SOC]),
      .lock_timeout_us_i(cfg_i.lock_timeout_us),
      .vreg_timeout_us_i(cfg_i.vreg_timeout_us),
      .slice_stat_i     (slice_stat_i),
      .powered_i        (powered),
      .pll_lock_i       (lock_sync[PllSoc]),
      .vreg_ack_i       (ack_sync[RAIL_SOC]),
      .off_i            (park_sync),
      .off_o            (rail_off[RAIL_SOC]),
      .stat_o           (stat_o.rail[RAIL_SOC]),
      .done_evt_o       (stat_o.done_evt[RAIL_SOC]),
      .err_evt_o        (stat_o.err_evt[RAIL_SOC]),
      .err_o            (stat_o.err[RAIL_SOC]),
      .park_o           (soc_park),
      .pll_sel_o        (soc_sel),
      .pll_en_o         (pll_en_o[PllSoc]),
      .pll_cfg_o        (pll_cfg_o[PllSoc]),
      .pll_mask_o       (soc_mask),
      .pll_lo_o         (pll_lo_o[PllSoc]),
      .pll_hi_o         (pll_hi_o[PllSoc]),
      .vreg_code_o      (vreg_code_o[RAIL_SOC]),
      .vreg_req_o       (vreg_req_o[RAIL_SOC]),
      .low_code_o       (soc_low_code),
      .trim_i           ('0),
      .trim_rsp_o       (soc_trim_rsp)
  );

  // MERGED OUTPUTS
  assign park_o = compute_park | noc_park | soc_park;

  always_comb begin
    src_mask_o           = '0;
    src_mask_o[SRC_PLL0] = compute_mask[0];
    src_mask_o[SRC_PLL1] = compute_mask[1];
    src_mask_o[SRC_PLL2] = noc_mask;
    src_mask_o[SRC_PLL3] = soc_mask;
  end

  // Four-phase with aon_park_i: rises once every rail is parked, falls once every rail is back
  logic parked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parked_q <= 1'b0;
    end else if (park_sync && (&rail_off)) begin
      parked_q <= 1'b1;
    end else if (!park_sync && (rail_off == '0)) begin
      parked_q <= 1'b0;
    end
  end

  assign aon_parked_o = parked_q;

  logic unused;
  assign unused = ^{noc_sel, soc_sel, soc_trim_rsp, noc_low_code, soc_low_code};

  // ASSERTIONS
`ifndef SYNTHESIS
  // The COMPUTE code is never above the code the regulator last settled to, nor above a request
  logic [VCODE_W-1:0] compute_settled_q;
  logic               compute_code_low;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compute_settled_q <= '0;
    end else if (vreg_req_o[RAIL_COMPUTE] && ack_sync[RAIL_COMPUTE]) begin
      compute_settled_q <= vreg_code_o[RAIL_COMPUTE];
    end
  end

  assign compute_code_low = (compute_code_o <= compute_settled_q)
                          && (!vreg_req_o[RAIL_COMPUTE]
                              || compute_code_o <= vreg_code_o[RAIL_COMPUTE]);
`endif

  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_ASSERT(ComputeCodeLowest_A, compute_code_low, clk_i, rst_ni)
  `SHP_ASSERT(ParkRailsDisjoint_A,
              ((noc_park & soc_park) | (compute_park & (noc_park | soc_park))) == '0, clk_i, rst_ni)
  `SHP_ASSERT(ParkedOnlyWhenAsked_A, $rose(aon_parked_o) |-> park_sync, clk_i, rst_ni)
  `SHP_ASSERT(ParkedPllsOff_A, aon_parked_o && park_sync |-> pll_en_o == '0, clk_i, rst_ni)
  `SHP_ASSERT_KNOWN(MaskKnown_A, src_mask_o, clk_i, rst_ni)

endmodule
