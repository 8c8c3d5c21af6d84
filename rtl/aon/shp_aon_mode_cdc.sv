// Crossings between the system mode FSM on ref_clk and the domain side on sys_clk.
`include "shp_assert.svh"

module shp_aon_mode_cdc
  import shp_pkg::*;
(
    input logic ref_clk_i,
    input logic aon_rst_ni,
    input logic sys_clk_i,
    input logic core_rst_ni,

    // SNAPSHOT, ref_clk side
    input  logic     snap_want_i,
    output logic     snap_launch_o,       // a new snapshot request is raised
    output logic     snap_done_o,         // one cycle, the fields below are a new copy
    output dom_vec_t snap_target_o,
    output dom_vec_t snap_normal_o,
    output dom_vec_t snap_down_o,
    output dom_vec_t snap_up_o,
    output dom_vec_t snap_idle_ack_o,
    output dom_vec_t snap_clk_stopped_o,
    output dom_vec_t snap_clk_running_o,

    // DENIES, ref_clk side
    output logic     deny_valid_o,
    output dom_vec_t deny_o,

    // LEVELS INTO REF_CLK
    output logic parked_o,
    output logic hot_o,
    output logic hot_done_o,
    output logic cool_o,

    // LEVELS INTO SYS_CLK
    input  logic     idle_req_i,
    input  dom_vec_t idle_set_i,
    input  logic     idle_clk_stop_i,
    input  dom_vec_t sleep_ret_i,
    input  logic     pll_park_i,
    input  logic     mode_busy_i,
    output dom_vec_t idle_req_o,
    output dom_vec_t idle_clk_stop_o,
    output dom_vec_t sleep_ret_o,
    output logic     pll_park_o,
    output logic     mode_busy_o,

    // SYS_CLK SIDE
    input dom_vec_t                    pd_target_i,
    input pd_state_e [NUM_DOMAINS-1:0] pd_state_i,
    input dom_vec_t                    idle_ack_i,
    input dom_vec_t                    clk_stopped_i,
    input dom_vec_t                    clk_running_i,
    input dom_vec_t                    pd_deny_evt_i,
    input dom_vec_t                    lpi_denied_i,
    input logic                        pll_parked_i,
    input logic                        hot_shutdown_i,
    input logic                        hot_shutdown_done_i,
    input logic                        therm_cool_i
);

  localparam int unsigned SNAP_FIELDS = 7;
  localparam int unsigned SNAP_W = SNAP_FIELDS * NUM_DOMAINS;

  // DOMAIN SUMMARY ON SYS_CLK
  dom_vec_t fault;
  dom_vec_t normal_q;
  dom_vec_t down_q;
  dom_vec_t up_q;
  dom_vec_t target_q;
  dom_vec_t idle_ack_q;
  dom_vec_t clk_stopped_q;
  dom_vec_t clk_running_q;

  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      fault[d] = pd_state_i[d] == PD_FAULT;
    end
  end

  always_ff @(posedge sys_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      normal_q      <= '0;
      down_q        <= '0;
      up_q          <= '0;
      target_q      <= '0;
      idle_ack_q    <= '0;
      clk_stopped_q <= '0;
      clk_running_q <= '0;
    end else begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        normal_q[d] <= pd_state_i[d] == PD_NORMAL;
        down_q[d]   <= pd_state_i[d] == PD_OFF || fault[d];
        up_q[d]     <= pd_state_i[d] == PD_NORMAL || fault[d] || |(DOM_PARENTS[d] & fault);
      end
      target_q      <= pd_target_i;
      idle_ack_q    <= idle_ack_i;
      clk_stopped_q <= clk_stopped_i;
      clk_running_q <= clk_running_i;
    end
  end

  // SNAPSHOT CROSSING
  logic              snap_valid_q;
  logic [SNAP_W-1:0] snap_rsp;
  logic              snap_dst_valid;
  logic              unused_snap_data;

  always_ff @(posedge ref_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      snap_valid_q <= 1'b0;
    end else if (snap_valid_q && snap_done_o) begin
      snap_valid_q <= 1'b0;
    end else if (snap_want_i) begin
      snap_valid_q <= 1'b1;
    end
  end

  assign snap_launch_o = snap_want_i && !snap_valid_q;

  shp_cdc_handshake #(
      .ReqWidth(1),
      .RspWidth(SNAP_W)
  ) u_snap_cdc (
      .src_clk_i  (ref_clk_i),
      .src_rst_ni (aon_rst_ni),
      .src_valid_i(snap_valid_q),
      .src_data_i (1'b0),
      .src_done_o (snap_done_o),
      .src_rsp_o  (snap_rsp),
      .dst_clk_i  (sys_clk_i),
      .dst_rst_ni (core_rst_ni),
      .dst_valid_o(snap_dst_valid),
      .dst_data_o (unused_snap_data),
      .dst_ready_i(snap_dst_valid),
      .dst_rsp_i  ({target_q, normal_q, down_q, up_q, idle_ack_q, clk_stopped_q, clk_running_q})
  );

  assign {snap_target_o, snap_normal_o, snap_down_o, snap_up_o, snap_idle_ack_o,
          snap_clk_stopped_o, snap_clk_running_o} = snap_rsp;

  // DENY COLLECTION
  // Denies gather in a sys_clk register while the previous word is in the crossing, so a
  // one-cycle deny is never lost.
  dom_vec_t deny_acc_q;
  dom_vec_t deny_send_q;
  logic     deny_valid_q;
  logic     deny_done;
  dom_vec_t deny_new;
  logic     unused_deny_rsp;

  assign deny_new = pd_deny_evt_i | lpi_denied_i;

  always_ff @(posedge sys_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      deny_acc_q   <= '0;
      deny_send_q  <= '0;
      deny_valid_q <= 1'b0;
    end else begin
      if (!deny_valid_q && deny_acc_q != '0) begin
        deny_valid_q <= 1'b1;
        deny_send_q  <= deny_acc_q;
        deny_acc_q   <= deny_new;
      end else begin
        deny_acc_q <= deny_acc_q | deny_new;
        if (deny_valid_q && deny_done) deny_valid_q <= 1'b0;
      end
    end
  end

  shp_cdc_handshake #(
      .ReqWidth(NUM_DOMAINS),
      .RspWidth(1)
  ) u_deny_cdc (
      .src_clk_i  (sys_clk_i),
      .src_rst_ni (core_rst_ni),
      .src_valid_i(deny_valid_q),
      .src_data_i (deny_send_q),
      .src_done_o (deny_done),
      .src_rsp_o  (unused_deny_rsp),
      .dst_clk_i  (ref_clk_i),
      .dst_rst_ni (aon_rst_ni),
      .dst_valid_o(deny_valid_o),
      .dst_data_o (deny_o),
      .dst_ready_i(deny_valid_o),
      .dst_rsp_i  (1'b0)
  );

  // LEVELS INTO REF_CLK
  shp_sync_2ff #(
      .Width(4)
  ) u_level_sync (
      .clk_i (ref_clk_i),
      .rst_ni(aon_rst_ni),
      .d_i   ({therm_cool_i, hot_shutdown_done_i, hot_shutdown_i, pll_parked_i}),
      .q_o   ({cool_o, hot_done_o, hot_o, parked_o})
  );

  // LEVELS INTO SYS_CLK
  // The FSM holds the domain sets steady while it drives the enables, so each bit crosses alone.
  dom_vec_t idle_req_q;
  dom_vec_t idle_stop_q;
  logic     park_q;
  logic     busy_q;

  always_ff @(posedge ref_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      idle_req_q  <= '0;
      idle_stop_q <= '0;
      park_q      <= 1'b0;
      busy_q      <= 1'b0;
    end else begin
      idle_req_q  <= idle_req_i ? idle_set_i : '0;
      idle_stop_q <= idle_clk_stop_i ? idle_set_i : '0;
      park_q      <= pll_park_i;
      busy_q      <= mode_busy_i;
    end
  end

  shp_sync_2ff #(
      .Width(3 * NUM_DOMAINS + 2)
  ) u_out_sync (
      .clk_i (sys_clk_i),
      .rst_ni(core_rst_ni),
      .d_i   ({idle_req_q, idle_stop_q, sleep_ret_i, park_q, busy_q}),
      .q_o   ({idle_req_o, idle_clk_stop_o, sleep_ret_o, pll_park_o, mode_busy_o})
  );

  // ASSERTIONS
  `SHP_ASSERT_DOMAIN(ref_clk_i, aon_rst_ni)
  `SHP_ASSERT_DOMAIN(sys_clk_i, core_rst_ni)
  `SHP_ASSERT(SnapHeld_A, snap_valid_q && !snap_done_o |=> snap_valid_q, ref_clk_i, aon_rst_ni)
  `SHP_ASSERT(DenyHeld_A, deny_valid_q && !deny_done |=> deny_valid_q && $stable(deny_send_q),
              sys_clk_i, core_rst_ni)
  `SHP_ASSERT(ClockStopOnlyQuiesced_A, (idle_stop_q & ~idle_req_q) == '0, ref_clk_i, aon_rst_ni)

endmodule
