// Random simulation of the power capping harness, for its concurrent assertions.
`timescale 1ns / 1ps

module shp_pcap_formal_sim;

  import shp_pkg::*;
  import shp_unit_pkg::*;

  localparam int unsigned Clusters = NUM_CLUSTERS;
  localparam int unsigned EstW = ACT_CNT_W + PCAP_ENERGY_W;

  int unsigned cycles = 400000;
  longint      cycle;

  // CLOCK
  logic        clk = 1'b0;

  initial begin
    forever #1 clk = ~clk;
  end

  // HARNESS
  logic                                     us_tick;
  logic                                     tick;
  logic                                     period_change;
  logic [PCAP_TIMEOUT_W-1:0]                timeout_us;
  logic [ PCAP_ENERGY_W-1:0]                energy;
  logic [   PCAP_HYST_W-1:0]                hyst;
  logic [    PCAP_RUN_W-1:0]                release_count;
  logic                                     compute_busy;
  logic                                     throttle;
  logic [      Clusters-1:0]                en;
  logic [      Clusters-1:0]                normal;
  logic [      Clusters-1:0]                running;
  logic [      Clusters-1:0]                released;
  logic [      Clusters-1:0]                dropping;
  logic [      Clusters-1:0]                stretch;
  logic [      Clusters-1:0]                ack;
  logic [      Clusters-1:0][ACT_CNT_W-1:0] cnt;
  logic [      Clusters-1:0][     EstW-1:0] budget;

  shp_pcap_formal u_harness (
      .clk_i          (clk),
      .us_tick_i      (us_tick),
      .tick_i         (tick),
      .period_change_i(period_change),
      .timeout_us_i   (timeout_us),
      .energy_i       (energy),
      .hyst_i         (hyst),
      .release_count_i(release_count),
      .compute_busy_i (compute_busy),
      .throttle_i     (throttle),
      .en_i           (en),
      .normal_i       (normal),
      .running_i      (running),
      .released_i     (released),
      .dropping_i     (dropping),
      .stretch_i      (stretch),
      .ack_i          (ack),
      .cnt_i          (cnt),
      .budget_i       (budget)
  );

  // STIMULUS
  // Each cluster answers its request after a random delay and drops its ack a random time after
  // the request falls, and now and then glitches its ack outside the protocol. The counts fall on
  // both sides of the budgets, so answers step deeper, release and hold. Ticks come every 40 to
  // 80 cycles, and the disturbances are short.
  localparam string EventNames[6] = '{
      "judged_answer",
      "deeper_step",
      "lighter_step",
      "drop_to_zero",
      "disabled_step",
      "overrun"
  };

  int unsigned seen      [       6];
  int unsigned wait_left [Clusters];
  int unsigned tick_left;
  int unsigned state_left[Clusters];

  initial begin
    us_tick       = 1'b0;
    tick          = 1'b0;
    period_change = 1'b0;
    timeout_us    = 8'd6;
    energy        = 8'd1;
    hyst          = 4'd4;
    release_count = 4'd2;
    compute_busy  = 1'b0;
    throttle      = 1'b0;
    en            = '1;
    normal        = '1;
    running       = '1;
    released      = '1;
    dropping      = '0;
    stretch       = '0;
    ack           = '0;
    tick_left     = 40;
    for (int n = 0; n < Clusters; n++) begin
      cnt[n]        = ACT_CNT_W'(1000);
      budget[n]     = EstW'(1000);
      wait_left[n]  = 0;
      state_left[n] = 0;
    end
    foreach (seen[e]) seen[e] = 0;
    void'($value$plusargs("CYCLES=%d", cycles));
  end

  always @(negedge clk) begin
    us_tick       = $urandom_range(9) == 0;
    period_change = $urandom_range(999) == 0;
    compute_busy  = $urandom_range(1999) == 0 ? 1'b1 : (compute_busy && $urandom_range(9) != 0);
    throttle      = $urandom_range(1999) == 0 ? 1'b1 : (throttle && $urandom_range(9) != 0);
    if ($urandom_range(999) == 0) begin
      timeout_us    = 8'($urandom_range(1, 8));
      hyst          = 4'($urandom_range(1, 6));
      release_count = 4'($urandom_range(1, 3));
      energy        = 8'($urandom_range(1, 3));
    end

    tick = tick_left == 0;
    if (tick) tick_left = $urandom_range(80, 40);
    else tick_left--;

    for (int n = 0; n < Clusters; n++) begin
      // Settings and states
      if ($urandom_range(4999) == 0) en[n] = 1'b0;
      else if (!en[n] && $urandom_range(299) == 0) en[n] = 1'b1;
      stretch[n] = $urandom_range(2999) == 0 ? 1'b1 : (stretch[n] && $urandom_range(9) != 0);
      if ($urandom_range(199) == 0) cnt[n] = ACT_CNT_W'($urandom_range(1300, 700));
      if ($urandom_range(9999) == 0) budget[n] = EstW'($urandom_range(1300, 700));
      if (state_left[n] != 0) begin
        state_left[n]--;
        if (state_left[n] == 0) begin
          normal[n]   = 1'b1;
          running[n]  = 1'b1;
          released[n] = 1'b1;
          dropping[n] = 1'b0;
        end
      end else if ($urandom_range(3999) == 0) begin
        state_left[n] = $urandom_range(200, 5);
        case ($urandom_range(
            3
        ))
          0: normal[n] = 1'b0;
          1: running[n] = 1'b0;
          2: released[n] = 1'b0;
          default: begin
            normal[n]   = 1'b0;
            dropping[n] = 1'b1;
          end
        endcase
      end

      // Cluster answer
      if ($urandom_range(49999) == 0) begin
        ack[n] = !ack[n];
      end else if (!ack[n] && u_harness.req[n]) begin
        if (wait_left[n] == 0)
          wait_left[n] = ($urandom_range(19) == 0) ? 90 : $urandom_range(12, 1);
        else if (--wait_left[n] == 0) ack[n] = 1'b1;
      end else if (ack[n] && !u_harness.req[n] && $urandom_range(3) == 0) begin
        ack[n] = 1'b0;
      end
    end
  end

  // EVENTS
  // Steps by decision are counted in the cycle after, from the level they left
  logic [Clusters-1:0] step_q = '0;

  always @(posedge clk) begin
    step_q <= u_harness.decision_step;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int n = 0; n < Clusters; n++) begin
      if (u_harness.judged_answer[n]) seen[0]++;
      if (step_q[n] && u_harness.level[n] > u_harness.level_q[n]) seen[1]++;
      if (step_q[n] && u_harness.level[n] < u_harness.level_q[n]) seen[2]++;
      if (u_harness.down[n] && u_harness.level[n] != '0) seen[3]++;
      if (!en[n] && u_harness.level_change[n] && !u_harness.down[n]) seen[4]++;
      if (u_harness.overrun[n]) seen[5]++;
    end
    if (cycle == longint'(cycles)) begin
      report_events("shp_pcap_formal_sim", "pcap_formal_events", EventNames, seen, cycle);
      $finish;
    end
  end

endmodule
