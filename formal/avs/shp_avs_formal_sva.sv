// Concurrent assertions of the AVS harness properties, bound into the AVS harness.
`include "shp_assert.svh"

module shp_avs_formal_sva
  import shp_pkg::*;
#(
    parameter logic [VCODE_W-1:0] BaseCode = 8'd100
) (
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic                                    vreg_req_i,
    input logic      [VCODE_W-1:0]                 vreg_code_i,
    input logic                                    vreg_ack_i,
    input logic                                    vreg_ack_sync_i,
    input logic                                    trim_owner_i,
    input logic                                    step_owner_i,
    input logic                                    rail_idle_i,
    input logic                                    leave_idle_i,
    input logic                                    trim_leave_i,
    input logic                                    booted_i,
    input logic                                    rail_busy_i,
    input logic                                    start_i,
    input logic                                    decide_i,
    input trim_t                                   trim_i,
    input trim_t                                   applied_i,
    input pd_state_e [        2:0]                 dom_state_i,
    input logic      [        1:0]                 cpm_mask_i,
    input logic      [        1:0]                 cpm_req_i,
    input logic      [        1:0]                 cpm_ack_i,
    input logic      [        1:0][CPM_CODE_W-1:0] cpm_code_i,
    input logic                                    off_i,
    input clk_src_e  [        1:0]                 slice_src_i
);

  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)

  // ONE REGULATOR OWNER
  `SHP_ASSERT(OneOwner_A, !(trim_owner_i && step_owner_i), clk_i, rst_ni)
  `SHP_ASSERT(RequestOwned_A, vreg_req_i |-> trim_owner_i || step_owner_i, clk_i, rst_ni)
  `SHP_ASSERT(OwnerKept_A, vreg_req_i && $past(vreg_req_i) |-> trim_owner_i == $past(trim_owner_i),
              clk_i, rst_ni)
  `SHP_ASSERT(CodeChangesIdle_A, $changed(vreg_code_i) |-> !vreg_req_i && $past
                                 (!vreg_req_i && !vreg_ack_sync_i), clk_i, rst_ni)
  `SHP_ASSERT(RequestRisesAckLow_A, $rose(vreg_req_i) |-> !$past(vreg_ack_sync_i), clk_i, rst_ni)

  // NO NEGATIVE TRIM AFTER A CHANGE
  // Same guards as the harness: a transition start or a rail domain leaving OFF or FAULT opens
  // one, a sample started afterwards (for a domain, while it is NORMAL) closes it when it ends, a
  // domain without a watched monitor closes its own at NORMAL, and OFF or FAULT closes it.
  logic [2:0] is_down;  // OFF or FAULT
  logic [2:0] is_normal;
  logic [2:0] watched;
  logic [2:0] was_down_q;
  logic [2:0] dom_guard_q;
  logic [2:0] dom_sample_q;
  logic       rail_guard_q;
  logic       rail_sample_q;
  logic       step_guard_q;
  logic       guard;

  always_comb begin
    for (int unsigned d = 0; d < 3; d++) begin
      is_down[d]   = dom_state_i[d] inside {PD_OFF, PD_FAULT};
      is_normal[d] = dom_state_i[d] == PD_NORMAL;
      watched[d]   = (d < 2) ? !cpm_mask_i[d] : 1'b0;
    end
  end

  assign guard = rail_guard_q || ((dom_guard_q & ~is_down) != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      was_down_q    <= '0;
      dom_guard_q   <= '0;
      dom_sample_q  <= '0;
      rail_guard_q  <= 1'b0;
      rail_sample_q <= 1'b0;
      step_guard_q  <= 1'b0;
    end else begin
      was_down_q <= is_down;
      for (int unsigned d = 0; d < 3; d++) begin
        if (is_down[d]) begin
          dom_guard_q[d]  <= 1'b0;
          dom_sample_q[d] <= 1'b0;
        end else if (was_down_q[d]) begin
          dom_guard_q[d]  <= 1'b1;
          dom_sample_q[d] <= start_i && is_normal[d];
        end else begin
          if (start_i) dom_sample_q[d] <= is_normal[d];
          if ((decide_i && dom_sample_q[d]) || (is_normal[d] && !watched[d])) begin
            dom_guard_q[d] <= 1'b0;
          end
        end
      end

      if (rail_busy_i) begin
        rail_guard_q  <= 1'b1;
        rail_sample_q <= 1'b0;
      end else begin
        if (start_i) rail_sample_q <= rail_guard_q;
        if (decide_i && rail_sample_q) rail_guard_q <= 1'b0;
      end

      if (leave_idle_i) step_guard_q <= (guard || !trim_leave_i) && booted_i;
    end
  end

  // Table codes are BaseCode + 8e and trims are within -3..3
  logic negative;

  assign negative = 3'(vreg_code_i - BaseCode) >= 3'd5;

  `SHP_ASSERT(NoNegativeAfterChange_A, $rose(vreg_req_i) && step_guard_q |-> !negative, clk_i,
              rst_ni)

  // ONE STEP OUTSTANDING
  `SHP_ASSERT(OneStepOutstanding_A, start_i |-> trim_i == applied_i && rail_idle_i, clk_i, rst_ni)

  // ENVIRONMENT
  // The formal harness assumes these of the regulator, the monitors and the system.
  logic       vreg_ack_q;
  logic       vreg_seen_q;
  logic [1:0] cpm_ack_q;
  logic [1:0] cpm_seen_q;
  logic       requested_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vreg_ack_q  <= 1'b0;
      vreg_seen_q <= 1'b0;
      cpm_ack_q   <= '0;
      cpm_seen_q  <= '0;
      requested_q <= 1'b0;
    end else begin
      vreg_ack_q  <= vreg_ack_i;
      vreg_seen_q <= (vreg_ack_i && !vreg_ack_q) ? 1'b0 : (vreg_seen_q || vreg_req_i);
      cpm_ack_q   <= cpm_ack_i;
      for (int unsigned m = 0; m < 2; m++) begin
        cpm_seen_q[m] <= (cpm_ack_i[m] && !cpm_ack_q[m]) ? 1'b0 : (cpm_seen_q[m] || cpm_req_i[m]);
      end
      requested_q <= requested_q || vreg_req_i;
    end
  end

  `SHP_ASSERT(VregAckAfterRequest_A, $rose(vreg_ack_i) |-> vreg_seen_q, clk_i, rst_ni)
  `SHP_ASSERT(VregAckFallsAfterRequest_A, $fell(vreg_ack_i) |-> !$past(vreg_req_i), clk_i, rst_ni)
  for (genvar m = 0; m < 2; m++) begin : g_cpm
    `SHP_ASSERT(CpmAckAfterRequest_A, $rose(cpm_ack_i[m]) |-> cpm_seen_q[m], clk_i, rst_ni)
    `SHP_ASSERT(CpmAckFallsAfterRequest_A, $fell(cpm_ack_i[m]) |-> !$past(cpm_req_i[m]), clk_i,
                rst_ni)
    `SHP_ASSERT(CpmCodeHeld_A, cpm_ack_i[m] && $past(cpm_ack_i[m]) |-> $stable(cpm_code_i[m]),
                clk_i, rst_ni)
  end
  `SHP_ASSERT(OffAfterBoot_A, off_i |-> requested_q, clk_i, rst_ni)
  `SHP_ASSERT(SlicesOnRoAtBoot_A, !requested_q |-> slice_src_i == {2{SRC_RO}}, clk_i, rst_ni)

endmodule

bind shp_avs_formal shp_avs_formal_sva #(
    .BaseCode(BaseCode)
) u_avs_formal_sva (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .vreg_req_i     (vreg_req),
    .vreg_code_i    (vreg_code),
    .vreg_ack_i     (vreg_ack_i),
    .vreg_ack_sync_i(vreg_ack_sync),
    .trim_owner_i   (trim_owner),
    .step_owner_i   (step_owner),
    .rail_idle_i    (rail_idle),
    .leave_idle_i   (leave_idle),
    .trim_leave_i   (trim_leave),
    .booted_i       (rail_booted),
    .rail_busy_i    (rail_stat.busy),
    .start_i        (start),
    .decide_i       (decide),
    .trim_i         (trim),
    .applied_i      (trim_rsp.applied),
    .dom_state_i    (dom_state_i),
    .cpm_mask_i     (cpm_mask_i),
    .cpm_req_i      (cpm_req),
    .cpm_ack_i      (cpm_ack_i),
    .cpm_code_i     (cpm_code_i),
    .off_i          (off_i),
    .slice_src_i    (slice_src_i)
);
