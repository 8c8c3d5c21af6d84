// Adaptive voltage scaling of the COMPUTE and NOC rails from the critical-path monitors.
`include "shp_assert.svh"

module shp_avs
  import shp_pkg::*;
(
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            us_tick_i,
    input  avs_cfg_t                                        cfg_i,
    output avs_stat_t                                       stat_o,
    input  pd_state_e   [  NUM_DOMAINS-1:0]                 pd_state_i,
    input  slice_stat_t [   NUM_CLOCKS-1:0]                 slice_stat_i,
    input  logic        [NUM_AVS_RAILS-1:0]                 rail_busy_i,
    input  logic                                            mode_busy_i,
    input  logic                                            hot_shutdown_i,
    output trim_t       [NUM_AVS_RAILS-1:0]                 trim_o,
    input  trim_rsp_t   [NUM_AVS_RAILS-1:0]                 trim_rsp_i,
    output dom_vec_t                                        trim_hold_o,
    output dom_vec_t                                        trim_fault_o,
    output logic        [     NUM_CPMS-1:0]                 cpm_req_o,
    input  logic        [     NUM_CPMS-1:0]                 cpm_ack_i,
    input  logic        [     NUM_CPMS-1:0][CPM_CODE_W-1:0] cpm_code_i
);

  dom_vec_t                                     dom_normal;
  dom_vec_t                                     dom_unpowered;  // OFF or FAULT
  dom_vec_t                                     dom_normal_q;
  dom_vec_t                                     dom_unpowered_q;
  logic     [     NUM_CPMS-1:0]                 normal;
  logic     [     NUM_CPMS-1:0]                 live;
  dom_vec_t                                     trim_hold;
  dom_vec_t                                     trim_fault;
  logic     [NUM_AVS_RAILS-1:0][NUM_CLOCKS-1:0] rail_failover;
  logic     [NUM_AVS_RAILS-1:0]                 failover_q;
  logic     [NUM_AVS_RAILS-1:0]                 freeze;
  logic     [NUM_AVS_RAILS-1:0]                 start;
  logic     [NUM_AVS_RAILS-1:0]                 abort;
  logic     [NUM_AVS_RAILS-1:0][CPM_CODE_W-1:0] crit;
  logic     [     NUM_CPMS-1:0]                 cpm_busy;
  logic     [     NUM_CPMS-1:0]                 cpm_valid;
  logic     [     NUM_CPMS-1:0][CPM_CODE_W-1:0] cpm_code;
  logic     [     NUM_CPMS-1:0]                 cpm_crit;
  logic     [     NUM_CPMS-1:0]                 cpm_timeout;

  // DOMAIN STATES
  // Decoded and registered once for the monitors and both loops. No domain counts as OFF out of
  // reset, so a reset alone starts no power-up hold.
  always_comb begin
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      dom_normal[d]    = pd_state_i[d] == PD_NORMAL;
      dom_unpowered[d] = pd_state_i[d] inside {PD_OFF, PD_FAULT};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dom_normal_q    <= '1;
      dom_unpowered_q <= '0;
    end else begin
      dom_normal_q    <= dom_normal;
      dom_unpowered_q <= dom_unpowered;
    end
  end

  // LIVE MONITORS
  always_comb begin
    for (int unsigned m = 0; m < NUM_CPMS; m++) begin
      normal[m] = dom_normal[CPM_DOMAIN[m]];
    end
  end

  assign live = normal & ~cfg_i.cpm_mask;

  // FREEZE CAUSES
  // The failover flags pass one register, because the OR runs over every slice of the rail.
  always_comb begin
    for (int unsigned r = 0; r < NUM_AVS_RAILS; r++) begin
      for (int unsigned c = 0; c < NUM_CLOCKS; c++) begin
        rail_failover[r][c] = slice_stat_i[c].failover && (CLK_RAIL[c] == RAIL_W'(r));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      failover_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_AVS_RAILS; r++) begin
        failover_q[r] <= |rail_failover[r];
      end
    end
  end

  assign freeze = rail_busy_i | failover_q | {NUM_AVS_RAILS{mode_busy_i || hot_shutdown_i}};

  // MONITORS
  for (genvar m = 0; m < NUM_CPMS; m++) begin : g_cpm
    localparam int unsigned R = CPM_OF_RAIL[1][m] ? 1 : 0;

    shp_avs_cpm u_cpm (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .us_tick_i   (us_tick_i),
        .timeout_us_i(cfg_i.cpm_timeout_us),
        .crit_i      (crit[R]),
        .start_i     (start[R]),
        .select_i    (live[m]),
        .abort_i     (abort[R]),
        .normal_i    (normal[m]),
        .ack_i       (cpm_ack_i[m]),
        .code_i      (cpm_code_i[m]),
        .req_o       (cpm_req_o[m]),
        .busy_o      (cpm_busy[m]),
        .valid_o     (cpm_valid[m]),
        .code_o      (cpm_code[m]),
        .crit_o      (cpm_crit[m]),
        .timeout_o   (cpm_timeout[m])
    );
  end

  // RAIL LOOPS
  for (genvar r = 0; r < NUM_AVS_RAILS; r++) begin : g_loop
    shp_avs_loop #(
        .Rail(r)
    ) u_loop (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .us_tick_i          (us_tick_i),
        .cfg_i              (cfg_i.rail[r]),
        .ctrl_we_i          (cfg_i.ctrl_we[r]),
        .cpm_mask_i         (cfg_i.cpm_mask),
        .dom_normal_i       (dom_normal),
        .dom_was_normal_i   (dom_normal_q),
        .dom_unpowered_i    (dom_unpowered),
        .dom_was_unpowered_i(dom_unpowered_q),
        .live_i             (live),
        .freeze_i           (freeze[r]),
        .trim_rsp_i         (trim_rsp_i[r]),
        .cpm_busy_i         (cpm_busy),
        .cpm_valid_i        (cpm_valid),
        .cpm_code_i         (cpm_code),
        .cpm_crit_i         (cpm_crit),
        .cpm_timeout_i      (cpm_timeout),
        .start_o            (start[r]),
        .abort_o            (abort[r]),
        .crit_o             (crit[r]),
        .trim_o             (trim_o[r]),
        .stat_o             (stat_o.rail[r]),
        .err_evt_o          (stat_o.err_evt[r])
    );
  end

  // RESET-RELEASE HOLD
  // A domain leaves reset only once every rail it has a clock on runs at a trim of 0 or above, and
  // a trim step that times out with the rail still below 0 ends a power-up waiting for that. Both
  // are two gates deep behind the flops of the rail controllers, so they are not registered.
  always_comb begin
    trim_hold  = '0;
    trim_fault = '0;
    for (int unsigned r = 0; r < NUM_AVS_RAILS; r++) begin
      if (trim_rsp_i[r].applied < 0) begin
        trim_hold = trim_hold | RAIL_DOMAINS[r];
        if (trim_rsp_i[r].step_end && trim_rsp_i[r].timeout) begin
          trim_fault = trim_fault | RAIL_DOMAINS[r];
        end
      end
    end
  end

  assign trim_hold_o  = trim_hold;
  assign trim_fault_o = trim_fault;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [NUM_AVS_RAILS-1:0] rail_held;
  logic [NUM_AVS_RAILS-1:0] rail_timeout;

  always_comb begin
    for (int unsigned r = 0; r < NUM_AVS_RAILS; r++) begin
      rail_held[r]    = (trim_hold_o & RAIL_DOMAINS[r]) != '0;
      rail_timeout[r] = trim_rsp_i[r].step_end && trim_rsp_i[r].timeout;
    end
  end
`endif

  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_ASSERT(HoldOnNegativeCompute_A, rail_held[0] == (trim_rsp_i[0].applied < 0), clk_i, rst_ni)
  `SHP_ASSERT(HoldOnNegativeNoc_A, rail_held[1] == (trim_rsp_i[1].applied < 0), clk_i, rst_ni)
  `SHP_ASSERT(HoldOnlyOnTrimmedRails_A, (trim_hold_o & ~(RAIL_DOMAINS[0] | RAIL_DOMAINS[1])) == '0,
              clk_i, rst_ni)
  `SHP_ASSERT(FaultOnlyHeld_A, (trim_fault_o & ~trim_hold_o) == '0, clk_i, rst_ni)
  `SHP_ASSERT(FaultOnStepTimeout_A, trim_fault_o != '0 |-> rail_timeout != '0, clk_i, rst_ni)
  `SHP_ASSERT(NoReqOffDomain_A, (cpm_req_o & ~$past(normal)) == '0, clk_i, rst_ni)
  `SHP_ASSERT(NoReqFrozenCompute_A, freeze[0] |=> (cpm_req_o & CPM_OF_RAIL[0]) == '0, clk_i, rst_ni)
  `SHP_ASSERT(NoReqFrozenNoc_A, freeze[1] |=> (cpm_req_o & CPM_OF_RAIL[1]) == '0, clk_i, rst_ni)
  `SHP_ASSERT_KNOWN(ReqKnown_A, cpm_req_o, clk_i, rst_ni)
  `SHP_ASSERT_KNOWN(TrimKnown_A, trim_o, clk_i, rst_ni)
  `SHP_ASSERT_KNOWN(HoldKnown_A, {trim_hold_o, trim_fault_o}, clk_i, rst_ni)
  `SHP_COVER(TrimFault_C, trim_fault_o != '0, clk_i, rst_ni)

endmodule
