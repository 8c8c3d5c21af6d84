// One generated clock: target choice, glitch-free mux, divider and gate.
`include "shp_assert.svh"

module shp_clk_slice
  import shp_pkg::*;
#(
  parameter int unsigned Index     = 0,
  parameter int unsigned RefFirst  = 32,
  parameter int unsigned RefSecond = 64,
  parameter int unsigned RoFirst   = 256,
  parameter int unsigned RoSecond  = 512
) (
  input  logic        [NUM_SRCS-1:0] src_clk_i,          // RO after its pre-divider, REF, PLL0..3
  input  logic        [NUM_SRCS-1:0] src_rst_ni,         // aon reset released in each source
  input  logic                       aon_rst_ni,
  input  logic                       sys_clk_i,
  input  logic                       sys_rst_ni,         // aon reset released in sys_clk
  input  logic                       core_rst_ni,
  // SETTINGS AND OVERRIDES, SYS_CLK
  input  logic                       cfg_we_i,
  input  clk_src_e                   cfg_src_i,
  input  logic        [   DIV_W-1:0] cfg_div_i,
  input  logic        [   DIV_W-1:0] failover_div_i,
  input  logic                       cold_i,
  input  logic        [NUM_SRCS-1:0] src_fail_i,
  input  logic                       gen_fail_i,
  input  logic                       park_i,
  input  logic                       compute_pll_sel_i,
  // GATE
  input  logic                       stop_req_i,
  input  logic                       stop_arm_i,
  input  logic                       qacceptn_i,
  input  logic                       throttle_i,
  // STATUS, SYS_CLK
  output slice_stat_t                stat_o,
  output logic                       mon_mask_o,
  output logic                       gated_o,
  output logic                       at_boot_o,
  output logic                       slice_clk_o,        // mux output, before the divider
  output logic                       rst_safe_o,         // slice_clk_o domain
  output logic                       clk_o
);

  localparam bit Gateable = CLK_DOMAIN[Index] != DOM_IDX_W'(D_AON);
  localparam bit IsCompute = CLK_RAIL[Index] == RAIL_COMPUTE;

  typedef logic [NUM_SRCS-1:0] src_vec_t;

  // SETTING
  clk_src_e             cfg_src_q;
  logic     [DIV_W-1:0] cfg_div_q;

  always_ff @(posedge sys_clk_i or negedge sys_rst_ni) begin
    if (!sys_rst_ni) begin
      cfg_src_q <= SRC_RO;
      cfg_div_q <= DIV_W'(1);
    end else if (cold_i) begin
      cfg_src_q <= SRC_RO;
      cfg_div_q <= DIV_W'(1);
    end else if (cfg_we_i && cfg_src_i <= SRC_PLL3 && cfg_div_i != '0
                 && cfg_div_i <= DIV_W'(64)) begin
      cfg_src_q <= cfg_src_i;
      cfg_div_q <= cfg_div_i;
    end
  end

  // TARGET
  clk_src_e             resolved_src;
  clk_src_e             base_src;
  clk_src_e             fail_src;
  clk_src_e             tgt_src;
  logic     [DIV_W-1:0] fail_div;
  logic     [DIV_W-1:0] tgt_div;
  logic                 use_park;
  logic                 failover;
  logic     [      7:0] fail_by_code;  // every code of the source field

  always_comb begin
    resolved_src = cfg_src_q;
    if (IsCompute && (cfg_src_q == SRC_PLL0 || cfg_src_q == SRC_PLL1)) begin
      resolved_src = compute_pll_sel_i ? SRC_PLL1 : SRC_PLL0;
    end
  end

  assign use_park     = park_i && !cold_i;
  assign base_src     = use_park ? SRC_REF : resolved_src;
  assign fail_by_code = {{(8 - NUM_SRCS) {1'b0}}, src_fail_i};
  assign failover     = fail_by_code[base_src] || gen_fail_i;
  assign fail_src     = src_fail_i[SRC_RO] ? SRC_REF : SRC_RO;
  assign tgt_src      = failover ? fail_src : base_src;

  always_comb begin
    fail_div = failover_div_i;
    if (failover_div_i == '0) begin
      fail_div = DIV_W'(1);
    end else if (failover_div_i > DIV_W'(64)) begin
      fail_div = DIV_W'(64);
    end
  end

  assign tgt_div = failover ? fail_div : cfg_div_q;

  src_vec_t             tgt_leg_q;
  clk_src_e             tgt_src_q;
  logic     [DIV_W-1:0] tgt_div_q;
  logic                 tgt_fail_q;
  logic                 tgt_park_q;

  always_ff @(posedge sys_clk_i or negedge sys_rst_ni) begin
    if (!sys_rst_ni) begin
      tgt_leg_q  <= src_vec_t'(1) << SRC_RO;
      tgt_src_q  <= SRC_RO;
      tgt_div_q  <= DIV_W'(1);
      tgt_fail_q <= 1'b0;
      tgt_park_q <= 1'b0;
    end else begin
      tgt_leg_q  <= src_vec_t'(1) << tgt_src;
      tgt_src_q  <= tgt_src;
      tgt_div_q  <= tgt_div;
      tgt_fail_q <= failover;
      tgt_park_q <= use_park && !failover;
    end
  end

  // SEQUENCER AND TIMERS
  src_vec_t       up_raw;
  src_vec_t       on_raw;
  src_vec_t       up_sync;
  src_vec_t       on_sync;
  src_vec_t       req;
  src_vec_t       clear;
  src_vec_t       kill;
  logic           ref_start;
  logic           ro_start;
  logic     [2:0] ref_timer;
  logic     [2:0] ro_timer;
  logic     [2:0] ref_timer_sync;
  logic     [2:0] ro_timer_sync;
  logic           switch_busy;

  shp_sync_2ff #(
    .Width(2 * NUM_SRCS)
  ) u_leg_sync (
    .clk_i (sys_clk_i),
    .rst_ni(sys_rst_ni),
    .d_i   ({up_raw, on_raw}),
    .q_o   ({up_sync, on_sync})
  );

  shp_clk_timer #(
    .First (RefFirst),
    .Second(RefSecond)
  ) u_ref_timer (
    .clk_i    (src_clk_i[SRC_REF]),
    .rst_ni   (src_rst_ni[SRC_REF]),
    .start_i  (ref_start),
    .running_o(ref_timer[0]),
    .first_o  (ref_timer[1]),
    .second_o (ref_timer[2])
  );

  shp_clk_timer #(
    .First (RoFirst),
    .Second(RoSecond)
  ) u_ro_timer (
    .clk_i    (src_clk_i[SRC_RO]),
    .rst_ni   (src_rst_ni[SRC_RO]),
    .start_i  (ro_start),
    .running_o(ro_timer[0]),
    .first_o  (ro_timer[1]),
    .second_o (ro_timer[2])
  );

  shp_sync_2ff #(
    .Width(6)
  ) u_timer_sync (
    .clk_i (sys_clk_i),
    .rst_ni(sys_rst_ni),
    .d_i   ({ro_timer, ref_timer}),
    .q_o   ({ro_timer_sync, ref_timer_sync})
  );

  shp_clk_switch_ctl #(
    .NumSrc (NUM_SRCS),
    .RefIdx (32'(SRC_REF)),
    .BootIdx(32'(SRC_RO))
  ) u_ctl (
    .clk_i      (sys_clk_i),
    .rst_ni     (sys_rst_ni),
    .tgt_i      (tgt_leg_q),
    .up_i       (up_sync),
    .on_i       (on_sync),
    .src_fail_i (src_fail_i),
    .ref_timer_i(ref_timer_sync),
    .ro_timer_i (ro_timer_sync),
    .ref_start_o(ref_start),
    .ro_start_o (ro_start),
    .req_o      (req),
    .clear_o    (clear),
    .kill_o     (kill),
    .busy_o     (switch_busy)
  );

  // MUX
  logic mux_clk;

  shp_clk_glitchfree_mux #(
    .NumSrc(NUM_SRCS)
  ) u_mux (
    .src_clk_i (src_clk_i),
    .src_rst_ni(src_rst_ni),
    .req_i     (req),
    .clear_i   (clear),
    .kill_i    (kill),
    .up_o      (up_raw),
    .on_o      (on_raw),
    .clk_o     (mux_clk)
  );

  // DIVIDER AND GATE
  logic             mux_rst_n;
  logic [DIV_W-1:0] div_run;
  logic [DIV_W-1:0] div_seen;
  logic             div_gated;

  shp_rst_sync u_mux_rst (
    .clk_i (mux_clk),
    .rst_ni(aon_rst_ni),
    .rst_no(mux_rst_n)
  );

  shp_clk_div #(
    .Gateable (Gateable),
    .Throttled(IsCompute)
  ) u_div (
    .clk_i     (mux_clk),
    .rst_ni    (mux_rst_n),
    .div_i     (tgt_div_q),
    .div_o     (div_run),
    .div_seen_o(div_seen),
    .stop_req_i(stop_req_i),
    .stop_arm_i(stop_arm_i),
    .qacceptn_i(qacceptn_i),
    .throttle_i(throttle_i),
    .gated_o   (div_gated),
    .rst_safe_o(rst_safe_o),
    .clk_o     (clk_o)
  );

  assign slice_clk_o = mux_clk;

  // READ-BACK INTO SYS_CLK
  logic [DIV_W-1:0] div_sync;
  logic [DIV_W-1:0] div_prev_q;
  logic [DIV_W-1:0] seen_sync;
  logic [DIV_W-1:0] seen_prev_q;
  logic             gated_sync;

  shp_sync_2ff #(
    .Width     (2 * DIV_W + 1),
    .ResetValue({DIV_W'(1), DIV_W'(1), Gateable})
  ) u_back_sync (
    .clk_i (sys_clk_i),
    .rst_ni(sys_rst_ni),
    .d_i   ({div_run, div_seen, div_gated}),
    .q_o   ({div_sync, seen_sync, gated_sync})
  );

  always_ff @(posedge sys_clk_i or negedge sys_rst_ni) begin
    if (!sys_rst_ni) begin
      div_prev_q  <= DIV_W'(1);
      seen_prev_q <= DIV_W'(1);
    end else begin
      div_prev_q  <= div_sync;
      seen_prev_q <= seen_sync;
    end
  end

  // STATUS
  clk_src_e cur_src;
  logic     div_busy;
  logic     busy;

  always_comb begin
    cur_src = SRC_RO;
    for (int unsigned s = 0; s < NUM_SRCS; s++) begin
      if (req[s]) begin
        cur_src = clk_src_e'(s);
      end
    end
  end

  assign div_busy = (div_sync != div_prev_q) || (div_prev_q != tgt_div_q)
                  || (seen_sync != seen_prev_q) || (seen_prev_q != tgt_div_q);
  assign busy     = switch_busy || div_busy;

  slice_stat_t stat_q;
  logic        mon_mask_q;
  logic        at_boot_q;

  always_ff @(posedge sys_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      stat_q <= '{
        src: SRC_RO,
        div: DIV_W'(1),
        busy: 1'b0,
        failover: 1'b0,
        parked: 1'b0,
        gated: Gateable
      };
      mon_mask_q <= 1'b1;
      at_boot_q <= 1'b0;
    end else begin
      stat_q.src <= cur_src;
      stat_q.div <= div_prev_q;
      stat_q.busy <= busy;
      stat_q.failover <= tgt_fail_q;
      stat_q.parked <= tgt_park_q;
      stat_q.gated <= gated_sync;
      mon_mask_q <= busy || tgt_fail_q || tgt_park_q || gated_sync || (IsCompute && throttle_i);
      at_boot_q       <= !busy && !tgt_fail_q && cur_src == SRC_RO && tgt_src_q == SRC_RO
                         && tgt_div_q == DIV_W'(1);
    end
  end

  assign stat_o     = stat_q;
  assign mon_mask_o = mon_mask_q;
  assign gated_o    = stat_q.gated;
  assign at_boot_o  = at_boot_q;

  // ASSERTIONS
  `SHP_ASSERT(ParkNotWithFailover_A, !(tgt_park_q && tgt_fail_q), sys_clk_i, sys_rst_ni)
  `SHP_ASSERT(TargetDivInRange_A, (tgt_div_q != '0) && (tgt_div_q <= DIV_W'(64)), sys_clk_i,
              sys_rst_ni)
  `SHP_ASSERT(TargetOwnRail_A, rail_owns_src(rail_e'(CLK_RAIL[Index]), tgt_src_q), sys_clk_i,
              sys_rst_ni)

endmodule
