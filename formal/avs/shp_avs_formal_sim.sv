// Random simulation of the AVS harness, for its concurrent assertions.
`timescale 1ns / 1ps

module shp_avs_formal_sim;

  import shp_pkg::*;
  import shp_unit_pkg::*;

  int unsigned cycles = 400000;
  longint cycle;

  // CLOCK
  logic clk = 1'b0;

  initial begin
    forever #1 clk = ~clk;
  end

  // HARNESS
  logic                                       us_tick;
  logic                                       en;
  logic                                       ctrl_we;
  logic      [           1:0]                 period;
  logic      [           1:0]                 down_count;
  logic      [AVS_STEP_W-1:0]                 step_up;
  logic      [CPM_CODE_W-1:0]                 crit;
  logic      [CPM_CODE_W-1:0]                 lo;
  logic      [CPM_CODE_W-1:0]                 hi;
  logic      [           1:0]                 max_down;
  logic      [           1:0]                 max_up;
  logic      [           1:0]                 cpm_mask;
  logic      [           1:0]                 cpm_timeout;
  pd_state_e [           2:0]                 dom_state;
  logic                                       mode_busy;
  logic                                       hot;
  logic                                       opp_we;
  opp_idx_t                                   opp_req;
  logic                                       off;
  logic                                       pll_lock;
  logic                                       phy_powered;
  clk_src_e  [           1:0]                 slice_src;
  logic      [           1:0]                 slice_busy;
  logic      [           1:0]                 slice_parked;
  logic      [           1:0]                 slice_failover;
  logic                                       vreg_ack;
  logic      [           1:0]                 cpm_ack;
  logic      [           1:0][CPM_CODE_W-1:0] cpm_code;

  shp_avs_formal u_harness (
      .clk_i           (clk),
      .us_tick_i       (us_tick),
      .en_i            (en),
      .ctrl_we_i       (ctrl_we),
      .period_i        (period),
      .down_count_i    (down_count),
      .step_up_i       (step_up),
      .crit_i          (crit),
      .lo_i            (lo),
      .hi_i            (hi),
      .max_down_i      (max_down),
      .max_up_i        (max_up),
      .cpm_mask_i      (cpm_mask),
      .cpm_timeout_i   (cpm_timeout),
      .dom_state_i     (dom_state),
      .mode_busy_i     (mode_busy),
      .hot_shutdown_i  (hot),
      .opp_we_i        (opp_we),
      .opp_req_i       (opp_req),
      .off_i           (off),
      .pll_lock_i      (pll_lock),
      .phy_powered_i   (phy_powered),
      .slice_src_i     (slice_src),
      .slice_busy_i    (slice_busy),
      .slice_parked_i  (slice_parked),
      .slice_failover_i(slice_failover),
      .vreg_ack_i      (vreg_ack),
      .cpm_ack_i       (cpm_ack),
      .cpm_code_i      (cpm_code)
  );

  // STIMULUS
  // Every model follows the protocol that the formal harness assumes, after a random delay, and
  // reads the requests of the previous cycle as the harness assumptions do. The
  // domains walk the power-up and power-down sequences with random dwell times and now and then
  // cancel a power-up or end it in FAULT, from which they retry or go OFF. NOC stays NORMAL most
  // of the time, MEMCTL and L2 power-cycle more often.
  // Monitor codes fall on both sides of the window, so samples decide up, down and hold.

  int unsigned       dwell                                                                    [3];
  int unsigned       vreg_wait;
  int unsigned       cpm_wait                                                                 [2];
  int unsigned       lock_wait;
  int unsigned       off_left;
  int unsigned       en_off_left;
  bit                vreg_pending;  // requested since the last ack rise, up to the last cycle
  bit                vreg_req_prev;
  bit          [1:0] cpm_pending;
  bit          [1:0] cpm_req_prev;
  bit          [1:0] cpm_hung;
  bit                requested;
  bit                rose;
  bit                retried;  // a domain left FAULT for TRICKLE at the last falling edge
  bit                from_fault;

  function automatic pd_state_e next_state(pd_state_e s);
    if (s == PD_FAULT) return ($urandom_range(1) == 0) ? PD_TRICKLE : PD_OFF;
    if (s == PD_POWEROFF) return PD_OFF;
    if (s == PD_OFF) return PD_TRICKLE;
    return pd_state_e'(s + 1);
  endfunction

  initial begin
    us_tick        = 1'b0;
    en             = 1'b1;
    ctrl_we        = 1'b0;
    period         = 2'd1;
    down_count     = 2'd1;
    step_up        = 3'd2;
    crit           = 8'd8;
    lo             = 8'd16;
    hi             = 8'd32;
    max_down       = 2'd3;
    max_up         = 2'd3;
    cpm_mask       = '0;
    cpm_timeout    = 2'd2;
    dom_state      = {PD_OFF, PD_NORMAL, PD_NORMAL};
    mode_busy      = 1'b0;
    hot            = 1'b0;
    opp_we         = 1'b0;
    opp_req        = '0;
    off            = 1'b0;
    pll_lock       = 1'b0;
    phy_powered    = 1'b1;
    slice_src      = {2{SRC_RO}};
    slice_busy     = '0;
    slice_parked   = '0;
    slice_failover = '0;
    vreg_ack       = 1'b0;
    cpm_ack        = '0;
    cpm_code       = '0;
    dwell          = '{400, 400, 100};
    vreg_wait      = 0;
    cpm_wait       = '{0, 0};
    lock_wait      = 0;
    off_left       = 0;
    en_off_left    = 0;
    vreg_pending   = 1'b0;
    vreg_req_prev  = 1'b0;
    cpm_pending    = '0;
    cpm_req_prev   = '0;
    cpm_hung       = '0;
    requested      = 1'b0;
    retried        = 1'b0;
    void'($value$plusargs("CYCLES=%d", cycles));
  end

  always @(negedge clk) begin
    us_tick = $urandom_range(9) == 0;

    // Configuration
    ctrl_we = $urandom_range(999) == 0;
    if (en_off_left != 0) begin
      en_off_left--;
      en = en_off_left != 0 ? 1'b0 : 1'b1;
    end else if ($urandom_range(2999) == 0) begin
      en_off_left = $urandom_range(40, 1);
      en = 1'b0;
    end
    if ($urandom_range(1999) == 0) begin
      period      = 2'($urandom);
      down_count  = 2'($urandom);
      step_up     = 3'($urandom_range(3, 1));
      max_down    = 2'($urandom_range(3, 1));
      max_up      = 2'($urandom_range(3, 1));
      cpm_timeout = 2'($urandom);
    end
    if ($urandom_range(4999) == 0) cpm_mask = 2'($urandom);

    // Domains
    retried = 1'b0;
    for (int unsigned d = 0; d < 3; d++) begin
      if (dwell[d] != 0) begin
        dwell[d]--;
      end else if (dom_state[d] == PD_NORMAL) begin
        dom_state[d] = next_state(dom_state[d]);
        dwell[d] = $urandom_range(6, 1);
      end else if (dom_state[d] == PD_OFF) begin
        dom_state[d] = next_state(dom_state[d]);
        dwell[d] = $urandom_range(12, 1);
      end else if (dom_state[d] < PD_NORMAL && $urandom_range(29) == 0) begin
        dom_state[d] = ($urandom_range(1) == 0) ? PD_FAULT : PD_OFF;
        dwell[d] = (dom_state[d] == PD_FAULT) ? $urandom_range(1500, 100) : $urandom_range(300, 20);
      end else begin
        from_fault = dom_state[d] == PD_FAULT;
        dom_state[d] = next_state(dom_state[d]);
        if (from_fault && dom_state[d] == PD_TRICKLE) retried = 1'b1;
        if (dom_state[d] == PD_NORMAL)
          dwell[d] = (d == 0) ? $urandom_range(8000, 2000) : $urandom_range(3000, 300);
        else if (dom_state[d] == PD_OFF) dwell[d] = $urandom_range(1500, 100);
        else dwell[d] = $urandom_range(12, 1);
      end
    end
    phy_powered = dom_state[1] != PD_OFF;

    // System and rail requests
    mode_busy   = $urandom_range(1999) == 0 ? 1'b1 : (mode_busy && $urandom_range(9) != 0);
    hot         = $urandom_range(4999) == 0 ? 1'b1 : (hot && $urandom_range(19) != 0);
    opp_we      = $urandom_range(499) == 0;
    opp_req     = opp_idx_t'($urandom);
    if (off_left != 0) begin
      off_left--;
      off = off_left != 0;
    end else if (requested && $urandom_range(19999) == 0) begin
      off_left = $urandom_range(1500, 200);
      off = 1'b1;
    end

    // Slices and PLL
    if (requested) begin
      slice_src[0] = SRC_PLL2;
      slice_src[1] = ($urandom_range(3) == 0) ? SRC_REF : SRC_PLL2;
    end
    slice_busy = ($urandom_range(199) == 0) ? 2'($urandom) : '0;
    slice_parked = {2{u_harness.unused_park[C_NOC]}};
    slice_failover = ($urandom_range(2999) == 0) ?
        2'b01 : (slice_failover & {2{$urandom_range(19) != 0}});
    if (!u_harness.unused_pll_en) begin
      pll_lock  = 1'b0;
      lock_wait = $urandom_range(30, 2);
    end else if (lock_wait != 0) begin
      lock_wait--;
    end else begin
      pll_lock = $urandom_range(499) != 0;
    end

    // Regulator
    // The request of the cycle in which an ack rises does not count for the next answer
    rose = 1'b0;
    if (!vreg_ack && vreg_pending) begin
      if (vreg_wait == 0) begin
        vreg_wait = ($urandom_range(39) == 0) ? 200 : $urandom_range(25, 1);
      end else if (--vreg_wait == 0) begin
        vreg_ack = 1'b1;
        rose     = 1'b1;
      end
    end else if (vreg_ack && !vreg_req_prev && $urandom_range(2) == 0) begin
      vreg_ack = 1'b0;
    end
    vreg_pending  = !rose && (vreg_pending || u_harness.vreg_req);
    vreg_req_prev = u_harness.vreg_req;

    // Monitors
    for (int unsigned m = 0; m < 2; m++) begin
      rose = 1'b0;
      if (!cpm_ack[m] && cpm_pending[m]) begin
        if (cpm_wait[m] == 0) begin
          cpm_hung[m] = $urandom_range(19) == 0;
          cpm_wait[m] = $urandom_range(20, 1);
        end else if (!cpm_hung[m] && --cpm_wait[m] == 0) begin
          cpm_ack[m] = 1'b1;
          rose       = 1'b1;
          case ($urandom_range(
              9
          ))
            0:       cpm_code[m] = 8'($urandom_range(7));
            1, 2:    cpm_code[m] = 8'($urandom_range(15, 8));
            3, 4, 5: cpm_code[m] = 8'($urandom_range(32, 16));
            default: cpm_code[m] = 8'($urandom_range(80, 33));
          endcase
        end else if (cpm_hung[m] && $urandom_range(299) == 0) begin
          cpm_wait[m] = 0;
        end
      end else if (cpm_ack[m] && !cpm_req_prev[m] && $urandom_range(2) == 0) begin
        cpm_ack[m] = 1'b0;
      end
      cpm_pending[m]  = !rose && (cpm_pending[m] || u_harness.cpm_req[m]);
      cpm_req_prev[m] = u_harness.cpm_req[m];
    end
    requested = requested || u_harness.vreg_req;
  end

  // RESULT
  localparam int unsigned Events = 9;
  localparam string EventNames[Events] = '{
      "negative trim request",
      "transition request",
      "trim step ahead of a transition",
      "sample closing a transition guard",
      "sample closing a domain guard",
      "power-up clearing a negative trim",
      "CRIT step",
      "sample start",
      "power-up from FAULT"
  };

  int unsigned seen       [Events];
  logic        vreg_req_q;

  always @(posedge clk) begin
    cycle      <= cycle + 1;
    vreg_req_q <= u_harness.vreg_req;
    if (cycle > 2) begin
      seen[0] <= seen[0] + (u_harness.vreg_req && !vreg_req_q && u_harness.negative_code(
          u_harness.vreg_code
      ));
      seen[1] <= seen[1] + (u_harness.vreg_req && !vreg_req_q && u_harness.step_owner);
      seen[2] <= seen[2] + (u_harness.trim_leave && u_harness.u_rail.start);
      seen[3] <= seen[3] + (u_harness.decide && u_harness.rail_sample_q && u_harness.rail_guard_q);
      seen[4] <= seen[4] + (u_harness.decide && (u_harness.dom_sample_q & u_harness.dom_guard_q) != '0);
      seen[5] <= seen[5] + (u_harness.u_loop.powerup && u_harness.trim < 0);
      seen[6] <= seen[6] + u_harness.u_loop.crit_hit;
      seen[7] <= seen[7] + u_harness.start;
      seen[8] <= seen[8] + (retried && u_harness.u_loop.powerup);
    end
  end

  initial begin
    cycle = 0;
    for (int unsigned e = 0; e < Events; e++) begin
      seen[e] = 0;
    end
    wait (cycle == longint'(cycles));
    report_events("shp_avs_formal_sim", "avs_formal_events", EventNames, seen, cycles);
    $finish;
  end

endmodule
