// Overhead bench of one cluster: scheduler, domain controller and reset unit around a slice model.
`timescale 1ns / 1ps

module shp_pd_budget;

  import shp_pkg::*;
  import shp_unit_pkg::*;

  localparam int N = NUM_DOMAINS;
  localparam int Cl = 3;  // the cluster under test
  localparam int SliceClk = C_CL0_CORE + Cl;
  localparam int UsTickCycles = 20;
  localparam int PwrgoodCount = 64;
  localparam int ApbCycles = 3;  // setup to request valid in the register block
  localparam int UpBudget = 48;
  localparam int DownBudget = 32;
  localparam int QuiesceTime = 5;
  localparam int PTime = 4;
  localparam realtime SysPeriod = 1000.0 / 450.0;
  localparam realtime RefPeriod = 10.0;
  localparam realtime PllPeriod = 2.21;

  // CLOCKS
  logic sys_clk;
  logic ref_clk;
  logic src_clk;
  realtime src_period;
  longint cycle;

  initial begin
    sys_clk = 1'b0;
    forever #(SysPeriod / 2) sys_clk = ~sys_clk;
  end

  initial begin
    ref_clk = 1'b0;
    #0.37;
    forever #(RefPeriod / 2) ref_clk = ~ref_clk;
  end

  // The source can be held low once for a while, which moves its phase against sys_clk and
  // against the request.
  realtime src_stall;

  initial begin
    src_clk    = 1'b0;
    src_period = PllPeriod;
    src_stall  = 0.0;
    #0.71;
    forever begin
      if (src_stall > 0.0) begin
        #(src_stall);
        src_stall = 0.0;
      end
      #(src_period / 2) src_clk = 1'b1;
      #(src_period / 2) src_clk = 1'b0;
    end
  end

  initial cycle = 0;
  always @(posedge sys_clk) cycle <= cycle + 1;

  // RESETS
  logic por_n;
  logic aon_por_n;
  logic aon_rst_n;
  logic core_rst_n;

  // MICROSECOND TICK (shortened)
  logic us_tick;
  int   tick_count;

  always_ff @(posedge sys_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      us_tick    <= 1'b0;
      tick_count <= 0;
    end else begin
      us_tick    <= tick_count == UsTickCycles - 1;
      tick_count <= (tick_count == UsTickCycles - 1) ? 0 : tick_count + 1;
    end
  end

  // SCHEDULER
  // The other 23 domains are held NORMAL, so the cluster is alone with its
  // parents on.
  pd_req_t fw_req;
  pd_req_t aon_req;
  pd_rsp_t fw_rsp;
  pd_rsp_t aon_rsp;
  pd_state_e [N-1:0] state;
  dom_vec_t token_hold;
  dom_vec_t target;
  dom_vec_t token;
  dom_vec_t children_off;
  dom_vec_t parents_normal;
  dom_vec_t hold_off;
  dom_vec_t force_on;
  logic err_evt;
  pd_err_evt_t err;
  req_src_e [N-1:0] dom_src;
  logic hot_done;
  pd_state_e cl_state;
  logic cl_token_hold;

  always_comb begin
    for (int d = 0; d < N; d++) begin
      state[d]      = (d == Cl) ? cl_state : PD_NORMAL;
      token_hold[d] = (d == Cl) ? cl_token_hold : 1'b0;
    end
  end

  shp_pd_sched u_sched (
      .clk_i              (sys_clk),
      .rst_ni             (core_rst_n),
      .fw_req_i           (fw_req),
      .fw_rsp_o           (fw_rsp),
      .aon_req_i          (aon_req),
      .aon_src_i          (REQ_BOOT),
      .aon_rsp_o          (aon_rsp),
      .hot_shutdown_i     (1'b0),
      .mode_busy_i        (1'b0),
      .hot_shutdown_done_o(hot_done),
      .rush_limit_i       (3'd4),
      .state_i            (state),
      .token_hold_i       (token_hold),
      .target_o           (target),
      .token_o            (token),
      .children_off_o     (children_off),
      .parents_normal_o   (parents_normal),
      .hold_off_o         (hold_off),
      .force_o            (force_on),
      .err_evt_o          (err_evt),
      .err_o              (err),
      .dom_src_o          (dom_src)
  );

  // DOMAIN CONTROLLER
  logic ret_en;
  logic trickle_en;
  logic main_en;
  logic trickle_ack;
  logic main_ack;
  logic iso_en;
  logic ret_save;
  logic ret_restore;
  sram_pm_e sram_pm;
  logic q_stop_req;
  logic q_stopped;
  logic q_denied;
  logic q_running;
  logic clk_stop_req;
  logic clk_stop_arm;
  logic clk_stopped;
  logic clk_running;
  logic soft_rst_hold;
  logic powering_up;
  logic done_evt;
  logic deny_evt;
  logic timeout_evt;
  pstate_e p_req_state;
  logic p_done;
  logic p_denied;
  dom_vec_t rst_released;
  dom_vec_t rst_asserted;

  shp_pd_ctl #(
      .HasRetention(1'b1),
      .HasPChannel (1'b1)
  ) u_ctl (
      .clk_i           (sys_clk),
      .rst_ni          (core_rst_n),
      .us_tick_i       (us_tick),
      .target_on_i     (target[Cl]),
      .token_i         (token[Cl]),
      .children_off_i  (children_off[Cl]),
      .parents_normal_i(parents_normal[Cl]),
      .hold_off_i      (hold_off[Cl]),
      .force_i         (force_on[Cl]),
      .pwrgood_cnt_i   (CNT_W'(PwrgoodCount)),
      .sw_timeout_us_i (CNT_W'(10)),
      .deny_backoff_i  (CNT_W'(100)),
      .ret_en_i        (ret_en),
      .sram_off_i      (1'b0),
      .sw_trickle_ack_i(trickle_ack),
      .sw_main_ack_i   (main_ack),
      .q_stopped_i     (q_stopped),
      .q_denied_i      (q_denied),
      .q_running_i     (q_running),
      .clk_stopped_i   (clk_stopped),
      .clk_running_i   (clk_running),
      .rst_released_i  (rst_released[Cl]),
      .p_done_i        (p_done),
      .p_denied_i      (p_denied),
      .trim_hold_i     (1'b0),
      .trim_fault_i    (1'b0),
      .state_o         (cl_state),
      .token_hold_o    (cl_token_hold),
      .powering_up_o   (powering_up),
      .sw_trickle_en_o (trickle_en),
      .sw_main_en_o    (main_en),
      .iso_en_o        (iso_en),
      .ret_save_o      (ret_save),
      .ret_restore_o   (ret_restore),
      .sram_pm_o       (sram_pm),
      .q_stop_req_o    (q_stop_req),
      .clk_stop_req_o  (clk_stop_req),
      .clk_stop_arm_o  (clk_stop_arm),
      .soft_rst_hold_o (soft_rst_hold),
      .p_req_state_o   (p_req_state),
      .done_evt_o      (done_evt),
      .deny_evt_o      (deny_evt),
      .timeout_evt_o   (timeout_evt)
  );

  // SWITCH CHAIN: acks 8 and 12 cycles after the enables
  int trickle_count;
  int main_count;

  always_ff @(posedge sys_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      trickle_ack   <= 1'b0;
      main_ack      <= 1'b0;
      trickle_count <= 0;
      main_count    <= 0;
    end else begin
      trickle_count <= (trickle_en != trickle_ack) ? trickle_count + 1 : 0;
      main_count    <= (main_en != main_ack) ? main_count + 1 : 0;
      if (trickle_count == 7) trickle_ack <= trickle_en;
      if (main_count == 11) main_ack <= main_en;
    end
  end

  // SLICE MODEL
  // The stop request crosses into the undivided clock through two flops and
  // the gate closes at the next edge. It opens again on an edge that does
  // not raise the divided clock. The gated flag crosses back into sys_clk
  // through two flops. The divided clock rises at the edge that takes the
  // count from div-1 to 0, and rst_safe is 0 in the cycle that ends with
  // that edge while the gate is open.
  int div_n;
  int div_count;
  logic [1:0] stop_sync;
  logic gate_en;
  logic gate_was;  // gate before the last edge
  logic div_rise;
  logic rst_safe;
  logic [1:0] gated_sync;
  clk_vec_t slice_clk;
  clk_vec_t rst_safe_vec;

  always @(posedge src_clk or negedge aon_rst_n) begin
    if (!aon_rst_n) begin
      div_count <= 0;
      stop_sync <= 2'b11;
      gate_en   <= 1'b0;
      gate_was  <= 1'b0;
      div_rise  <= 1'b0;
      rst_safe  <= 1'b1;
    end else begin
      int next;
      logic gate_next;
      next = (div_count + 1 >= div_n) ? 0 : div_count + 1;
      gate_next = gate_en;
      if (stop_sync[1]) gate_next = 1'b0;
      else if (div_n <= 1 || next != 0) gate_next = 1'b1;
      div_count <= next;
      div_rise  <= (div_n > 1) && (next == 0);
      rst_safe  <= (div_n <= 1) || (((next + 1 >= div_n) ? 0 : next + 1) != 0) || !gate_next;
      stop_sync <= {stop_sync[0], clk_stop_req || (clk_stop_arm && q_stopped)};
      gate_en   <= gate_next;
      gate_was  <= gate_en;
    end
  end

  always_ff @(posedge sys_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      gated_sync <= 2'b11;
    end else begin
      gated_sync <= {gated_sync[0], !gate_en};
    end
  end

  assign clk_stopped = gated_sync[1];
  assign clk_running = !gated_sync[1];

  always_comb begin
    for (int c = 0; c < NUM_CLOCKS; c++) begin
      slice_clk[c]    = (c == SliceClk) ? src_clk : ref_clk;
      rst_safe_vec[c] = (c == SliceClk) ? rst_safe : 1'b1;
    end
  end

  // RESET UNIT
  rst_vec_t rst_n;
  dom_vec_t soft_hold_vec;
  dom_vec_t powering_up_vec;
  dom_vec_t clk_running_vec;
  dom_vec_t ramping_vec;
  dom_vec_t warm_quiesce_req;
  rst_cause_e cause;
  logic cold_rst;
  logic warm_rst;
  logic mgmt_released;
  logic chain_err_evt;
  logic [DOM_IDX_W-1:0] chain_err_dom;

  always_comb begin
    for (int d = 0; d < N; d++) begin
      soft_hold_vec[d]   = (d == Cl) ? soft_rst_hold : 1'b0;
      powering_up_vec[d] = (d == Cl) ? powering_up : 1'b0;
      clk_running_vec[d] = (d == Cl) ? clk_running : 1'b1;
      ramping_vec[d]     = (d == Cl) ? cl_token_hold : 1'b0;
    end
  end

  shp_rst u_rst (
      .ref_clk_i          (ref_clk),
      .sys_clk_i          (sys_clk),
      .slice_clk_i        (slice_clk),
      .rst_safe_i         (rst_safe_vec),
      .por_ni             (por_n),
      .brownout_i         (1'b0),
      .wdog_req_i         (1'b0),
      .dbg_req_i          (1'b0),
      .therm_rst_i        (1'b0),
      .therm_boot_req_i   (1'b0),
      .sw_rst_req_i       (RST_REQ_NONE),
      .sw_rst_req_valid_i (1'b0),
      .wdog_cold_i        (1'b0),
      .dbg_cold_i         (1'b0),
      .stage_cycles_i     (RST_STAGE_CYCLES_RESET),
      .boot_release_i     (1'b1),
      .ro_div_reloaded_i  (1'b1),
      .clk_boot_done_i    (1'b0),
      .target_i           (target),
      .soft_rst_hold_i    (soft_hold_vec),
      .powering_up_i      (powering_up_vec),
      .ramping_i          (ramping_vec),
      .pd_state_i         (state),
      .clk_running_i      (clk_running_vec),
      .warm_quiesce_req_o (warm_quiesce_req),
      .warm_quiesce_done_i(1'b1),
      .aon_por_no         (aon_por_n),
      .aon_rst_no         (aon_rst_n),
      .core_rst_no        (core_rst_n),
      .rst_no             (rst_n),
      .rst_released_o     (rst_released),
      .rst_asserted_o     (rst_asserted),
      .rst_cause_o        (cause),
      .cold_rst_o         (cold_rst),
      .warm_rst_o         (warm_rst),
      .mgmt_released_o    (mgmt_released),
      .chain_err_evt_o    (chain_err_evt),
      .chain_err_dom_o    (chain_err_dom)
  );

  // Q-CHANNEL AND DEVICE: quiesce in QuiesceTime cycles, seen three later
  int q_count;

  always_ff @(posedge sys_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      q_stopped <= 1'b1;
      q_running <= 1'b0;
      q_count   <= 0;
    end else if (!rst_released[Cl]) begin
      q_stopped <= 1'b1;
      q_running <= 1'b0;
      q_count   <= 0;
    end else if (q_stop_req && q_running) begin
      q_count <= q_count + 1;
      if (q_count == QuiesceTime + 3) begin
        q_running <= 1'b0;
        q_stopped <= 1'b1;
        q_count   <= 0;
      end
    end else if (!q_stop_req && q_stopped) begin
      q_count <= q_count + 1;
      if (q_count == 5) begin
        q_running <= 1'b1;
        q_stopped <= 1'b0;
        q_count   <= 0;
      end
    end
  end

  assign q_denied = 1'b0;

  // P-CHANNEL: the device answers PTime cycles after the request changes
  pstate_e p_seen;
  int p_count;

  always_ff @(posedge sys_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      p_seen  <= PST_OFF;
      p_done  <= 1'b0;
      p_count <= 0;
    end else if (p_req_state != p_seen) begin
      p_seen  <= p_req_state;
      p_done  <= 1'b0;
      p_count <= 0;
    end else if (!p_done) begin
      p_count <= p_count + 1;
      if (p_count + 1 >= PTime) p_done <= 1'b1;
    end
  end

  assign p_denied = 1'b0;

  // CHECKS
  // Each cluster reset leaves on an edge that raises no divided clock edge
  // through the gate, and the core leaves a stage after the fabric.
  realtime fabric_rise;
  realtime core_rise;
  int restarts;
  logic clk_stop_req_q;

  // The slice model's flops of the same edge are read once they have all moved.
  always @(posedge rst_n[R_CL0_FABRIC+Cl]) begin
    fabric_rise = $realtime;
    #0.001;
    if (div_n > 1) check(div_count != 0 || !gate_was, "fabric released on a divided edge");
  end

  always @(posedge rst_n[R_CL0_CORE+Cl]) begin
    core_rise = $realtime;
    #0.001;
    if (div_n > 1) check(div_count != 0 || !gate_was, "core released on a divided edge");
    check(core_rise - fabric_rise >= 8 * SysPeriod, $sformatf(
          "core %0.2f ns after the fabric", core_rise - fabric_rise));
  end

  always @(posedge sys_clk) begin
    clk_stop_req_q <= clk_stop_req;
    if (cl_state inside {PD_RESTORE, PD_RESET, PD_NORMAL} && !clk_stop_req && clk_stop_req_q) begin
      restarts++;
    end
    if (ret_restore) check(clk_stopped && !iso_en && rst_released[Cl], "restore outside its window");
  end

  // MEASUREMENT
  task automatic request(input bit power_off);
    @(negedge sys_clk);
    fw_req = '{valid: 1'b1, power_off: power_off, exact: 1'b0, mask: dom_vec_t'(1) << Cl};
    while (!fw_rsp.done) @(negedge sys_clk);
    @(negedge sys_clk);
    fw_req = '0;
  endtask

  task automatic wait_state(input pd_state_e want);
    int waited;
    waited = 0;
    while (cl_state != want && waited < 20000) begin
      @(negedge sys_clk);
      waited++;
    end
    check(cl_state == want, $sformatf("cluster not in %s", want.name()));
  endtask

  task automatic measure(input string label, input realtime period, input int div,
                         input bit retention, input realtime shift, output int up_over,
                         output int down_over);
    longint start;
    longint trickle_at;
    longint trickle_time;
    longint main_at;
    longint main_time;
    int up;
    int down;
    src_period = period;
    div_n      = div;
    ret_en     = retention;
    repeat (200) @(negedge sys_clk);

    // power-down
    src_stall = shift;
    repeat (20) @(negedge sys_clk);
    start = cycle;
    request(1'b1);
    wait_state(PD_OFF);
    down = int'(cycle - start) + ApbCycles;
    down_over = down - QuiesceTime - PTime;
    repeat (300) @(negedge sys_clk);

    // power-up
    src_stall = shift;
    repeat (20) @(negedge sys_clk);
    restarts = 0;
    start = cycle;
    fork
      request(1'b0);
      begin
        @(posedge trickle_en);
        trickle_at = cycle;
        @(posedge trickle_ack);
        trickle_time = cycle - trickle_at;
        @(posedge main_en);
        main_at = cycle;
        @(posedge main_ack);
        main_time = cycle - main_at;
      end
    join
    wait_state(PD_NORMAL);
    up = int'(cycle - start) + ApbCycles;
    up_over = up - int'(trickle_time + main_time) - PwrgoodCount;
    check(rst_released[Cl] && !clk_stop_req, "NORMAL with the resets released and clocks started");
    repeat (30) @(negedge sys_clk);
    check(clk_running, "clocks running after NORMAL");
    check(restarts == 1, $sformatf("%0d clock restarts after the release", restarts));
    check(up_over <= UpBudget, $sformatf("%s div %0d ret %0b: power-up overhead %0d", label, div,
                                         retention, up_over));
  endtask

  // Each point is measured at Phases source phases. The source is moved against sys_clk before
  // each request, because the end of the sequence before sets the phase of the next request.
  localparam int Phases = 12;

  int divs[5] = '{1, 2, 3, 7, 64};
  string src_names[2] = '{"pll", "ref"};
  string save_names[2] = '{"noret", "ret"};
  int worst_up[2][2];
  int worst_down[2][2];

  // SEQUENCE
  initial begin
    int up_over;
    int down_over;
    errors  = 0;
    checks  = 0;
    por_n   = 1'b0;
    div_n   = 1;
    ret_en  = 1'b0;
    fw_req  = '0;
    aon_req = '0;
    $display("TEST overheads of a lone cluster on a PLL-rate and a reference-rate source");
    repeat (5) @(negedge ref_clk);
    por_n = 1'b1;
    wait (core_rst_n === 1'b1);
    repeat (5) @(negedge sys_clk);

    // boot request: every domain on, the cluster ramps alone
    aon_req = '{valid: 1'b1, power_off: 1'b0, exact: 1'b1, mask: '1};
    while (!aon_rsp.done) @(negedge sys_clk);
    @(negedge sys_clk);
    aon_req = '0;
    wait_state(PD_NORMAL);

    for (int s = 0; s < 2; s++) begin
      for (int r = 0; r < 2; r++) begin
        worst_up[s][r]   = 0;
        worst_down[s][r] = 0;
        foreach (divs[i]) begin
          int div_up;
          int div_down;
          realtime period;
          div_up   = 0;
          div_down = 0;
          period   = s == 0 ? PllPeriod : RefPeriod;
          for (int p = 0; p < Phases; p++) begin
            measure(src_names[s], period, divs[i], r[0],
                    real'(p) * 2.0 * period / Phases + 0.131, up_over, down_over);
            if (up_over > div_up) div_up = up_over;
            if (down_over > div_down) div_down = down_over;
          end
          $display("FIGURE cluster_%s_div%0d_%s worst power_up_overhead %0d (budget %0d) power_down_overhead %0d",
                   src_names[s], divs[i], save_names[r], div_up, UpBudget, div_down);
          if (div_up > worst_up[s][r]) worst_up[s][r] = div_up;
          if (div_down > worst_down[s][r]) worst_down[s][r] = div_down;
        end
      end
    end
    for (int s = 0; s < 2; s++) begin
      for (int r = 0; r < 2; r++) begin
        $display("FIGURE cluster_%s_%s worst power_up_overhead %0d power_down_overhead %0d",
                 src_names[s], save_names[r], worst_up[s][r], worst_down[s][r]);
      end
    end
    report("shp_pd_budget");
    $finish;
  end

  initial begin
    #20ms;
    $display("TEST FAILED shp_pd_budget (watchdog)");
    $finish;
  end

endmodule
