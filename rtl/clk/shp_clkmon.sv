// Frequency meters on the sources and monitored generated clocks, with failover outputs.
`include "shp_assert.svh"

module shp_clkmon
  import shp_pkg::*;
(
    input  logic                                          ref_clk_i,
    input  logic                                          aon_rst_ni,
    input  logic                                          sys_clk_i,
    input  logic                                          core_rst_ni,
    input  logic                                          ro_div_clk_i,
    input  logic        [  NUM_PLLS-1:0]                  pll_clk_i,
    input  clk_vec_t                                      gen_clk_i,
    input  mon_cfg_t                                      cfg_i,
    output mon_stat_t                                     stat_o,
    input  slice_stat_t [NUM_CLOCKS-1:0]                  slice_stat_i,
    input  clk_vec_t                                      gen_mask_i,
    input  clk_vec_t                                      droop_mask_i,
    input  cap_level_vec_t                                cap_level_i,
    input  logic        [  NUM_SRCS-1:0]                  src_mask_i,
    input  logic        [  NUM_PLLS-1:0][METER_CNT_W-1:0] pll_lo_i,
    input  logic        [  NUM_PLLS-1:0][METER_CNT_W-1:0] pll_hi_i,
    output logic        [  NUM_SRCS-1:0]                  src_fail_o,
    output clk_vec_t                                      gen_fail_o
);

  localparam int unsigned MeterRo = 0;
  localparam int unsigned MeterPll0 = 1;
  localparam int unsigned MeterGen0 = 5;
  localparam logic [DIV_W-1:0] Unscaled = DIV_W'(1);

  logic [NUM_METERS-1:0]                  meas_clk;
  logic [NUM_METERS-1:0]                  mask_d;
  logic [NUM_METERS-1:0]                  mask_q;
  logic [NUM_METERS-1:0][METER_CNT_W-1:0] lo;
  logic [NUM_METERS-1:0][METER_CNT_W-1:0] hi;
  logic [NUM_METERS-1:0][      DIV_W-1:0] scale;
  logic [NUM_METERS-1:0][PCAP_LEVEL_W-1:0] level;
  logic [NUM_METERS-1:0]                  level_change;

  logic [NUM_METERS-1:0]                  result_toggle;
  logic [NUM_METERS-1:0][METER_CNT_W-1:0] result_count;
  logic [NUM_METERS-1:0]                  result_masked;

  logic [NUM_METERS-1:0]                  fail;
  logic [NUM_METERS-1:0]                  fail_evt;
  logic [NUM_METERS-1:0]                  lost;
  logic [NUM_METERS-1:0][METER_CNT_W-1:0] count;

  logic                                   ref_fail;

  // MEASURED CLOCKS
  always_comb begin
    meas_clk[MeterRo] = ro_div_clk_i;
    for (int k = 0; k < NUM_PLLS; k++) begin
      meas_clk[MeterPll0+k] = pll_clk_i[k];
    end
    for (int g = 0; g < NUM_GEN_MON; g++) begin
      meas_clk[MeterGen0+g] = gen_clk_i[MON_CLK[g]];
    end
  end

  // CAP LEVELS
  // A COMPUTE clock runs its cluster's cap level, and every other clock none
  always_comb begin
    level = '0;
    for (int g = 0; g < NUM_GEN_MON; g++) begin
      for (int n = 0; n < NUM_CLUSTERS; n++) begin
        if (MON_CLK[g] == CLK_IDX_W'(C_CL0_CORE + n)
            || MON_CLK[g] == CLK_IDX_W'(C_CL0_MEM + n)) begin
          level[MeterGen0+g] = cap_level_i[n];
        end
      end
    end
  end

  // MASKS AND LIMITS
  always_comb begin
    mask_d[MeterRo] = src_mask_i[SRC_RO];
    lo[MeterRo]     = cfg_i.meter[MeterRo].lo;
    hi[MeterRo]     = cfg_i.meter[MeterRo].hi;
    scale[MeterRo]  = Unscaled;

    for (int k = 0; k < NUM_PLLS; k++) begin
      mask_d[MeterPll0+k] = src_mask_i[int'(SRC_PLL0)+k];
      lo[MeterPll0+k]     = pll_lo_i[k];
      hi[MeterPll0+k]     = pll_hi_i[k];
      scale[MeterPll0+k]  = Unscaled;
    end

    for (int g = 0; g < NUM_GEN_MON; g++) begin
      automatic clk_src_e       src = slice_stat_i[MON_CLK[g]].src;
      automatic logic           on_pll = (src >= SRC_PLL0) && (src <= SRC_PLL3);
      automatic logic     [1:0] pll = 2'(src - SRC_PLL0);
      automatic logic           pll_masked = 1'b0;

      for (int k = 0; k < NUM_PLLS; k++) begin
        if (pll == 2'(k)) pll_masked = src_mask_i[int'(SRC_PLL0)+k];
      end
      mask_d[MeterGen0+g] = gen_mask_i[MON_CLK[g]] || droop_mask_i[MON_CLK[g]]
                         || (on_pll && pll_masked) || level_change[MeterGen0+g];
      if (on_pll) begin
        lo[MeterGen0+g]    = pll_lo_i[pll];
        hi[MeterGen0+g]    = pll_hi_i[pll];
        scale[MeterGen0+g] = slice_stat_i[MON_CLK[g]].div;
      end else begin
        lo[MeterGen0+g]    = cfg_i.meter[MeterGen0+g].lo;
        hi[MeterGen0+g]    = cfg_i.meter[MeterGen0+g].hi;
        scale[MeterGen0+g] = Unscaled;
      end
    end
  end

  // The mask crosses into ref_clk, so it leaves from a flop.
  always_ff @(posedge sys_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      mask_q <= '0;
    end else begin
      mask_q <= mask_d;
    end
  end

  // METERS
  for (genvar m = 0; m < NUM_METERS; m++) begin : g_meter
    shp_clkmon_meter u_meter (
        .meas_clk_i     (meas_clk[m]),
        .ref_clk_i      (ref_clk_i),
        .aon_rst_ni     (aon_rst_ni),
        .enable_i       (cfg_i.enable[m]),
        .mask_i         (mask_q[m]),
        .window_i       (cfg_i.meter[m].window),
        .result_toggle_o(result_toggle[m]),
        .result_count_o (result_count[m]),
        .result_masked_o(result_masked[m])
    );

    shp_clkmon_eval u_eval (
        .clk_i          (sys_clk_i),
        .rst_ni         (core_rst_ni),
        .result_toggle_i(result_toggle[m]),
        .result_count_i (result_count[m]),
        .result_masked_i(result_masked[m]),
        .enable_i       (cfg_i.enable[m]),
        .lo_i           (lo[m]),
        .hi_i           (hi[m]),
        .scale_i        (scale[m]),
        .level_i        (level[m]),
        .level_change_o (level_change[m]),
        .fail_clr_i     (cfg_i.fail_clr[m]),
        .fail_o         (fail[m]),
        .fail_evt_o     (fail_evt[m]),
        .lost_o         (lost[m]),
        .count_o        (count[m])
    );
  end

  // REFERENCE LOSS
  shp_clkmon_refwd u_refwd (
      .ref_clk_i (ref_clk_i),
      .aon_rst_ni(aon_rst_ni),
      .ro_clk_i  (ro_div_clk_i),
      .sys_clk_i (sys_clk_i),
      .clr_i     (cfg_i.ref_fail_clr),
      .ref_fail_o(ref_fail)
  );

  // The flag is an RO-domain flop, so it reaches sys_clk through a synchronizer.
  logic ref_fail_sys;
  logic ref_fail_sys_q;

  shp_sync_2ff u_sync_ref_fail (
      .clk_i (sys_clk_i),
      .rst_ni(core_rst_ni),
      .d_i   (ref_fail),
      .q_o   (ref_fail_sys)
  );

  always_ff @(posedge sys_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      ref_fail_sys_q <= 1'b0;
    end else begin
      ref_fail_sys_q <= ref_fail_sys;
    end
  end

  // OUTPUTS
  assign stat_o.ref_fail     = ref_fail_sys;
  assign stat_o.ref_fail_evt = ref_fail_sys && !ref_fail_sys_q;
  assign stat_o.fail         = fail;
  assign stat_o.fail_evt     = fail_evt;
  assign stat_o.lost         = lost;
  assign stat_o.count        = count;

  always_comb begin
    src_fail_o          = '0;
    src_fail_o[SRC_RO]  = fail[MeterRo];
    src_fail_o[SRC_REF] = ref_fail;
    for (int k = 0; k < NUM_PLLS; k++) begin
      src_fail_o[int'(SRC_PLL0)+k] = fail[MeterPll0+k];
    end
  end

  always_comb begin
    gen_fail_o = '0;
    for (int g = 0; g < NUM_GEN_MON; g++) begin
      gen_fail_o[MON_CLK[g]] = fail[MeterGen0+g];
    end
  end

  // ASSERTIONS
  `SHP_ASSERT_DOMAIN(sys_clk_i, core_rst_ni)
  `SHP_ASSERT(UnmonitoredNeverFail_A, (gen_fail_o & ~monitored_clocks()) == '0, sys_clk_i,
              core_rst_ni)
  `SHP_ASSERT_KNOWN(SrcFailKnown_A, src_fail_o, sys_clk_i, core_rst_ni)
  `SHP_ASSERT_KNOWN(GenFailKnown_A, gen_fail_o, sys_clk_i, core_rst_ni)

  function automatic clk_vec_t monitored_clocks();
    clk_vec_t v;
    v = '0;
    for (int g = 0; g < NUM_GEN_MON; g++) v[MON_CLK[g]] = 1'b1;
    return v;
  endfunction

endmodule
