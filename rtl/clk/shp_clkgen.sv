// Clock generator: RO pre-divider and the 40 generated-clock slices.
`include "shp_assert.svh"

module shp_clkgen
  import shp_pkg::*;
(
  input  logic                         ro_clk_i,
  input  logic                         ref_clk_i,
  input  logic        [  NUM_PLLS-1:0] pll_clk_i,
  input  logic                         aon_rst_ni,
  input  logic                         sys_clk_i,
  input  logic                         core_rst_ni,
  input  logic        [  RO_DIV_W-1:0] ro_div_i,
  output logic                         ro_div_reloaded_o,
  output logic                         ro_div_clk_o,
  input  logic                         cold_rst_i,
  output logic                         clk_boot_done_o,
  input  clk_cfg_t                     cfg_i,
  output slice_stat_t [NUM_CLOCKS-1:0] slice_stat_o,
  input  logic        [  NUM_SRCS-1:0] src_fail_i,
  input  clk_vec_t                     gen_fail_i,
  input  clk_vec_t                     park_i,
  input  logic                         compute_pll_sel_i,
  input  logic                         throttle_i,
  input  cl_vec_t                      droop_i,  // asynchronous
  input  droop_slice_cfg_t             droop_cfg_i,  // static
  input  cap_level_vec_t               cap_level_i,  // quasi-static
  output cl_vec_t                      stretch_o,
  input  dom_vec_t                     clk_stop_req_i,
  input  dom_vec_t                     clk_stop_arm_i,
  input  dom_vec_t                     dev_qacceptn_i,
  output dom_vec_t                     clk_stopped_o,
  output dom_vec_t                     clk_running_o,
  output clk_vec_t                     mon_mask_o,
  output clk_vec_t                     slice_clk_o,
  output clk_vec_t                     rst_safe_o,
  output clk_vec_t                     gen_clk_o
);

  // RO PRE-DIVIDER
  logic ro_div_clk;

  shp_ro_prediv u_prediv (
    .ro_clk_i         (ro_clk_i),
    .ref_clk_i        (ref_clk_i),
    .aon_rst_ni       (aon_rst_ni),
    .ro_div_i         (ro_div_i),
    .ro_div_reloaded_o(ro_div_reloaded_o),
    .ro_div_clk_o     (ro_div_clk)
  );

  assign ro_div_clk_o = ro_div_clk;

  // SOURCES AND THEIR RESETS
  logic [NUM_SRCS-1:0] src_clk;
  logic [NUM_SRCS-1:0] src_rst_n;

  assign src_clk[SRC_RO]  = ro_div_clk;
  assign src_clk[SRC_REF] = ref_clk_i;

  for (genvar p = 0; p < NUM_PLLS; p++) begin : g_pll_src
    assign src_clk[SRC_PLL0+p] = pll_clk_i[p];
  end

  for (genvar s = 0; s < NUM_SRCS; s++) begin : g_src_rst
    shp_rst_sync u_rst (
      .clk_i (src_clk[s]),
      .rst_ni(aon_rst_ni),
      .rst_no(src_rst_n[s])
    );
  end

  // SYS SEQUENCER CLOCK
  logic seq_clk;
  logic seq_rst_n;
  logic ref_lost;

  shp_clk_seq_clock u_seq_clock (
    .ref_clk_i (ref_clk_i),
    .ref_rst_ni(src_rst_n[SRC_REF]),
    .ro_clk_i  (ro_div_clk),
    .ro_rst_ni (src_rst_n[SRC_RO]),
    .aon_rst_ni(aon_rst_ni),
    .ref_lost_o(ref_lost),
    .seq_clk_o (seq_clk),
    .seq_rst_no(seq_rst_n)
  );

  logic unused_ref_lost;
  assign unused_ref_lost = ref_lost;

  // SYS_CLK SIDE
  logic                sys_rst_n;
  logic                cold_sync;
  logic                ref_fail_sync;
  logic [NUM_SRCS-1:0] src_fail;

  shp_rst_sync u_sys_rst (
    .clk_i (sys_clk_i),
    .rst_ni(aon_rst_ni),
    .rst_no(sys_rst_n)
  );

  // The REF-loss flag comes from the RO side of the monitor, so it is synchronized here.
  shp_sync_2ff #(
    .Width(2)
  ) u_sys_sync (
    .clk_i (sys_clk_i),
    .rst_ni(sys_rst_n),
    .d_i   ({cold_rst_i, src_fail_i[SRC_REF]}),
    .q_o   ({cold_sync, ref_fail_sync})
  );

  always_comb begin
    src_fail          = src_fail_i;
    src_fail[SRC_REF] = ref_fail_sync;
  end

  // DOMAIN STOP REQUESTS
  // The top ORs the IDLE stop into the request, and every slice synchronizes it, so it is
  // registered here first. The arm takes the same register to keep its overlap with the request.
  dom_vec_t stop_req_q;
  dom_vec_t stop_arm_q;

  always_ff @(posedge sys_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      stop_req_q <= '1;
      stop_arm_q <= '0;
    end else begin
      stop_req_q <= clk_stop_req_i;
      stop_arm_q <= clk_stop_arm_i;
    end
  end

  // SLICES
  localparam clk_vec_t ComputeClocks = clk_vec_t'({(2 * NUM_CLUSTERS) {1'b1}}) << C_CL0_CORE;

  clk_vec_t gated;
  clk_vec_t at_boot;
  clk_vec_t stretch;

  for (genvar c = 0; c < NUM_CLOCKS; c++) begin : g_slice
    localparam int unsigned Dom = 32'(CLK_DOMAIN[c]);
    localparam bit InDomain = Dom < NUM_DOMAINS;

    logic stop_req;
    logic stop_arm;
    logic qacceptn;
    logic                    droop;
    logic                    droop_en;
    logic [PCAP_LEVEL_W-1:0] cap_level;

    if (InDomain) begin : g_dom
      assign stop_req = stop_req_q[Dom];
      assign stop_arm = stop_arm_q[Dom];
      assign qacceptn = dev_qacceptn_i[Dom];
    end else begin : g_aon
      assign stop_req = 1'b0;
      assign stop_arm = 1'b0;
      assign qacceptn = 1'b1;
    end

    // CLn_CORE and CLn_MEM take the droop and cap level of cluster n
    if (c >= C_CL0_CORE && c < C_CL0_CORE + NUM_CLUSTERS) begin : g_core_droop
      assign droop     = droop_i[c-C_CL0_CORE];
      assign droop_en  = droop_cfg_i.en[c-C_CL0_CORE];
      assign cap_level = cap_level_i[c-C_CL0_CORE];
    end else if (c >= C_CL0_MEM && c < C_CL0_MEM + NUM_CLUSTERS) begin : g_mem_droop
      assign droop     = droop_i[c-C_CL0_MEM];
      assign droop_en  = droop_cfg_i.en[c-C_CL0_MEM];
      assign cap_level = cap_level_i[c-C_CL0_MEM];
    end else begin : g_no_droop
      assign droop     = 1'b0;
      assign droop_en  = 1'b0;
      assign cap_level = '0;
    end

    // The REF leg of SYS is timed on the RO with shorter timeouts, which still exceed three
    // reference periods at the fastest RO, so that SYS leaves a lost reference sooner.
    shp_clk_slice #(
      .Index   (c),
      .RoFirst (c == C_SYS ? 64 : 256),
      .RoSecond(c == C_SYS ? 128 : 512)
    ) u_slice (
      .src_clk_i        (src_clk),
      .src_rst_ni       (src_rst_n),
      .aon_rst_ni       (aon_rst_ni),
      .sys_clk_i        (sys_clk_i),
      .sys_rst_ni       (sys_rst_n),
      .seq_clk_i        (seq_clk),
      .seq_rst_ni       (seq_rst_n),
      .core_rst_ni      (core_rst_ni),
      .cfg_we_i         (cfg_i.cfg_we && cfg_i.cfg_idx == CLK_IDX_W'(c)),
      .cfg_src_i        (cfg_i.cfg_src),
      .cfg_div_i        (cfg_i.cfg_div),
      .failover_div_i   (cfg_i.failover_div),
      .cold_i           (cold_sync),
      .src_fail_i       (src_fail),
      .gen_fail_i       (gen_fail_i[c]),
      .park_i           (park_i[c]),
      .compute_pll_sel_i(compute_pll_sel_i),
      .stop_req_i       (stop_req),
      .stop_arm_i       (stop_arm),
      .qacceptn_i       (qacceptn),
      .throttle_i       (throttle_i),
      .droop_i          (droop),
      .droop_en_i       (droop_en),
      .droop_hold_i     (droop_cfg_i.hold),
      .droop_step_i     (droop_cfg_i.step),
      .cap_level_i      (cap_level),
      .stretch_o        (stretch[c]),
      .stat_o           (slice_stat_o[c]),
      .mon_mask_o       (mon_mask_o[c]),
      .gated_o          (gated[c]),
      .at_boot_o        (at_boot[c]),
      .slice_clk_o      (slice_clk_o[c]),
      .rst_safe_o       (rst_safe_o[c]),
      .clk_o            (gen_clk_o[c])
    );
  end

  // DOMAIN HANDSHAKE STATUS
  dom_vec_t all_gated;
  dom_vec_t all_running;
  dom_vec_t stopped_q;
  dom_vec_t running_q;

  always_comb begin
    all_gated   = '1;
    all_running = '1;
    for (int unsigned c = 0; c < NUM_CLOCKS; c++) begin
      if (CLK_DOMAIN[c] < DOM_IDX_W'(NUM_DOMAINS)) begin
        if (!gated[c]) all_gated[CLK_DOMAIN[c]] = 1'b0;
        if (gated[c]) all_running[CLK_DOMAIN[c]] = 1'b0;
      end
    end
  end

  always_ff @(posedge sys_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      stopped_q <= '1;
      running_q <= '0;
    end else begin
      stopped_q <= all_gated;
      running_q <= all_running;
    end
  end

  assign clk_stopped_o = stopped_q;
  assign clk_running_o = running_q;

  // STRETCH FLAGS
  assign stretch_o = stretch[C_CL0_CORE+:NUM_CLUSTERS] | stretch[C_CL0_MEM+:NUM_CLUSTERS];

  // BOOT SETTING REACHED
  logic boot_done_q;
  logic ref_rst_n;

  always_ff @(posedge sys_clk_i or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      boot_done_q <= 1'b0;
    end else begin
      boot_done_q <= cold_sync && (&at_boot);
    end
  end

  shp_rst_sync u_ref_rst (
    .clk_i (ref_clk_i),
    .rst_ni(aon_rst_ni),
    .rst_no(ref_rst_n)
  );

  shp_sync_2ff u_boot_sync (
    .clk_i (ref_clk_i),
    .rst_ni(ref_rst_n),
    .d_i   (boot_done_q),
    .q_o   (clk_boot_done_o)
  );

  // ASSERTIONS
  `SHP_ASSERT_DOMAIN(sys_clk_i, core_rst_ni)
  `SHP_ASSERT_DOMAIN(ref_clk_i, ref_rst_n)
  `SHP_ASSERT(StoppedNotRunning_A, !(|(stopped_q & running_q)), sys_clk_i, core_rst_ni)
  `SHP_ASSERT(StretchOnlyCompute_A, (stretch & ~ComputeClocks) == '0, sys_clk_i, core_rst_ni)
  `SHP_ASSERT_KNOWN(BootDoneKnown_A, clk_boot_done_o, ref_clk_i, ref_rst_n)

endmodule
