// Random simulation of the power harness, for its concurrent assertions.
`timescale 1ns / 1ps

module shp_pd_formal_sim;

  import shp_pkg::*;
  import shp_unit_pkg::*;

  localparam int unsigned N = 4;

  int unsigned cycles = 400000;
  longint cycle;

  // CLOCK
  logic clk = 1'b0;

  // Set at its declaration, so that no falling edge at time 0 runs the stimulus before reset
  initial begin
    forever #1 clk = ~clk;
  end

  // HARNESS
  pd_req_t fw_req = '0;
  pd_req_t aon_req = '0;
  req_src_e aon_src = REQ_BOOT;
  logic hot = 1'b0;
  logic mode_busy;
  logic [2:0] rush_limit;
  logic us_tick;
  logic [N-1:0] trickle_ack;
  logic [N-1:0] main_ack;
  logic [N-1:0] q_stopped;
  logic [N-1:0] q_denied;
  logic [N-1:0] q_running;
  logic [N-1:0] clk_stopped;
  logic [N-1:0] clk_running;
  logic [N-1:0] rst_released;
  logic [N-1:0] p_done;
  logic [N-1:0] p_denied;
  logic [N-1:0] ret_en;
  logic [N-1:0] sram_off;
  logic [N-1:0] trim_hold;
  logic [N-1:0] trim_fault;

  shp_pd_formal u_harness (
      .clk_i         (clk),
      .fw_req_i      (fw_req),
      .aon_req_i     (aon_req),
      .aon_src_i     (aon_src),
      .hot_shutdown_i(hot),
      .mode_busy_i   (mode_busy),
      .rush_limit_i  (rush_limit),
      .us_tick_i     (us_tick),
      .trickle_ack_i (trickle_ack),
      .main_ack_i    (main_ack),
      .q_stopped_i   (q_stopped),
      .q_denied_i    (q_denied),
      .q_running_i   (q_running),
      .clk_stopped_i (clk_stopped),
      .clk_running_i (clk_running),
      .rst_released_i(rst_released),
      .p_done_i      (p_done),
      .p_denied_i    (p_denied),
      .ret_en_i      (ret_en),
      .sram_off_i    (sram_off),
      .trim_hold_i   (trim_hold),
      .trim_fault_i  (trim_fault)
  );

  // STIMULUS
  // The formal harness leaves every answer free, so the models here follow
  // the controller outputs after a random delay and now and then take any
  // value. RUSH_LIMIT stays at 2 for the first half of the run, where the
  // fixed-limit property applies.

  // a model output moves to its target with probability 1/3, or to any value with 1/400
  function automatic logic follow(logic current, logic target);
    if ($urandom_range(399) == 0) begin
      return 1'($urandom);
    end
    return ($urandom_range(2) == 0) ? target : current;
  endfunction

  power_requests requests = new(60, 150, 1000, 200);

  initial begin
    mode_busy    = 1'b0;
    rush_limit   = 3'd2;
    us_tick      = 1'b0;
    trickle_ack  = '0;
    main_ack     = '0;
    q_stopped    = '1;
    q_denied     = '0;
    q_running    = '0;
    clk_stopped  = '1;
    clk_running  = '0;
    rst_released = '0;
    p_done       = '1;
    p_denied     = '0;
    ret_en       = '0;
    sram_off     = '0;
    trim_hold    = '0;
    trim_fault   = '0;
    void'($value$plusargs("CYCLES=%d", cycles));
  end

  always @(negedge clk) begin
    requests.step(u_harness.fw_rsp.done, u_harness.aon_rsp.done, fw_req, aon_req, aon_src, hot);
    mode_busy = $urandom_range(19) == 0;
    us_tick   = $urandom_range(49) == 0;
    if (cycle > longint'(cycles / 2) && $urandom_range(299) == 0) begin
      rush_limit = 3'($urandom_range(7));
    end
    if ($urandom_range(199) == 0) begin
      ret_en   = N'($urandom);
      sram_off = N'($urandom);
    end

    for (int unsigned d = 0; d < N; d++) begin
      trickle_ack[d]  = follow(trickle_ack[d], u_harness.trickle_en[d]);
      main_ack[d]     = follow(main_ack[d], u_harness.main_en[d]);
      q_stopped[d]    = follow(q_stopped[d], u_harness.q_stop_req[d]);
      q_running[d]    = follow(q_running[d], !u_harness.q_stop_req[d]);
      q_denied[d]     = $urandom_range(299) == 0;
      clk_stopped[d]  = follow(clk_stopped[d], u_harness.clk_stop_req[d]);
      clk_running[d]  = follow(clk_running[d], !u_harness.clk_stop_req[d]);
      rst_released[d] = follow(rst_released[d], !u_harness.soft_rst_hold[d]);
      p_done[d]       = follow(p_done[d], 1'b1);
      p_denied[d]     = $urandom_range(299) == 0;
      // A trim hold now and then, and while it lasts a trim step that times out
      if ($urandom_range(trim_hold[d] ? 99 : 299) == 0) trim_hold[d] = !trim_hold[d];
      trim_fault[d] = trim_hold[d] && $urandom_range(49) == 0;
    end
  end

  // RESULT
  localparam int unsigned Events = 10;
  localparam string EventNames[Events] = '{
      "cluster NORMAL", "root OFF again", "memory FAULT", "three ramping", "switch off",
      "isolation on", "reset release", "restore", "trim FAULT", "save unwound"
  };

  int unsigned seen[Events];
  logic root_was_normal;
  logic [N-1:0] main_en_q;
  logic [N-1:0] iso_en_q;
  logic [N-1:0] hold_q;
  logic [N-1:0] trim_fault_entry;  // FAULT entered from POWEROFF
  logic [N-1:0] save_unwound;  // ISO_OFF after a save pulse

  always_comb begin
    for (int unsigned d = 0; d < N; d++) begin
      trim_fault_entry[d] = u_harness.state[d] == PD_FAULT && u_harness.poweroff_q[d];
      save_unwound[d] = u_harness.state[d] == PD_ISO_OFF && u_harness.state_q[d] == PD_SAVE
                        && u_harness.save_q[d];
    end
  end

  always @(posedge clk) begin
    cycle     <= cycle + 1;
    main_en_q <= u_harness.main_en;
    iso_en_q  <= u_harness.iso_en;
    hold_q    <= u_harness.soft_rst_hold;
    if (u_harness.state[0] == PD_NORMAL) begin
      root_was_normal <= 1'b1;
    end
    if (cycle > 2) begin
      seen[0] <= seen[0] + (u_harness.state[3] == PD_NORMAL);
      seen[1] <= seen[1] + (u_harness.state[0] == PD_OFF && root_was_normal);
      seen[2] <= seen[2] + (u_harness.state[1] == PD_FAULT);
      seen[3] <= seen[3] + ($countones(u_harness.token_hold) == 3);
      seen[4] <= seen[4] + $countones(main_en_q & ~u_harness.main_en);
      seen[5] <= seen[5] + $countones(~iso_en_q & u_harness.iso_en & u_harness.main_en);
      seen[6] <= seen[6] + $countones(hold_q & ~u_harness.soft_rst_hold & u_harness.powering_up);
      seen[7] <= seen[7] + $countones(u_harness.ret_restore);
      seen[8] <= seen[8] + $countones(trim_fault_entry);
      seen[9] <= seen[9] + $countones(save_unwound);
    end
  end

  initial begin
    cycle = 0;
    root_was_normal = 1'b0;
    for (int unsigned e = 0; e < Events; e++) begin
      seen[e] = 0;
    end
    wait (cycle == longint'(cycles));
    report_events("shp_pd_formal_sim", "pd_formal_events", EventNames, seen, cycles);
    $finish;
  end

endmodule
