// Formal harness: the cluster ports and the two estimate pipelines of the power capping unit.
module shp_pcap_formal
  import shp_pkg::*;
#(
    parameter int unsigned Clusters = NUM_CLUSTERS,
    parameter int unsigned CountW   = ACT_CNT_W,
    parameter int unsigned EnergyW  = PCAP_ENERGY_W,
    parameter int unsigned TimerW   = PCAP_TIMEOUT_W,
    localparam int unsigned EstW    = CountW + EnergyW,
    localparam int unsigned Lanes   = 2,
    localparam int unsigned LaneW   = Clusters / Lanes
) (
    input logic                               clk_i,
    input logic                               us_tick_i,
    input logic                               tick_i,
    input logic                               period_change_i,
    input logic [     TimerW-1:0]             timeout_us_i,
    input logic [    EnergyW-1:0]             energy_i,
    input logic [PCAP_HYST_W-1:0]             hyst_i,
    input logic [ PCAP_RUN_W-1:0]             release_count_i,
    input logic                               compute_busy_i,
    input logic                               throttle_i,
    input logic [   Clusters-1:0]             en_i,
    input logic [   Clusters-1:0]             normal_i,
    input logic [   Clusters-1:0]             running_i,
    input logic [   Clusters-1:0]             released_i,
    input logic [   Clusters-1:0]             dropping_i,       // POWEROFF or FAULT
    input logic [   Clusters-1:0]             stretch_i,
    input logic [   Clusters-1:0]             ack_i,
    input logic [   Clusters-1:0][CountW-1:0] cnt_i,
    input logic [   Clusters-1:0][  EstW-1:0] budget_i
);

  // RESET FOR ONE CYCLE
  logic rst_n = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_n <= 1'b1;
  end

  // UNITS
  logic [Clusters-1:0]                   req;
  logic [Clusters-1:0]                   busy;
  logic [Clusters-1:0]                   pending;
  logic [Clusters-1:0][      CountW-1:0] cnt;
  logic [Clusters-1:0][     EnergyW-1:0] energy;
  logic [Clusters-1:0]                   judged;
  logic [Clusters-1:0]                   calm;
  logic [Clusters-1:0]                   timeout;
  logic [Clusters-1:0]                   overrun;
  logic [Clusters-1:0]                   down;
  logic [Clusters-1:0]                   grant;
  logic [Clusters-1:0][PCAP_LEVEL_W-1:0] level;
  logic [Clusters-1:0][  PCAP_RUN_W-1:0] run;
  logic [Clusters-1:0]                   level_change;
  logic [Clusters-1:0][        EstW-1:0] estimate;
  logic [Clusters-1:0]                   ceiling;

  for (genvar n = 0; n < Clusters; n++) begin : g_port
    shp_pcap_port #(
        .CountW (CountW),
        .EnergyW(EnergyW),
        .TimerW (TimerW)
    ) u_port (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .us_tick_i      (us_tick_i),
        .tick_i         (tick_i),
        .timeout_us_i   (timeout_us_i),
        .energy_i       (energy_i),
        .en_i           (en_i[n]),
        .normal_i       (normal_i[n]),
        .running_i      (running_i[n]),
        .released_i     (released_i[n]),
        .compute_busy_i (compute_busy_i),
        .throttle_i     (throttle_i),
        .stretch_i      (stretch_i[n]),
        .period_change_i(period_change_i),
        .level_change_i (level_change[n]),
        .dropping_i     (dropping_i[n]),
        .ack_i          (ack_i[n]),
        .cnt_i          (cnt_i[n]),
        .grant_i        (grant[n]),
        .req_o          (req[n]),
        .busy_o         (busy[n]),
        .pending_o      (pending[n]),
        .cnt_o          (cnt[n]),
        .energy_o       (energy[n]),
        .judged_o       (judged[n]),
        .calm_o         (calm[n]),
        .timeout_o      (timeout[n]),
        .overrun_o      (overrun[n]),
        .down_o         (down[n])
    );
  end

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    shp_pcap_decide #(
        .Clusters(LaneW),
        .CountW  (CountW),
        .EnergyW (EnergyW)
    ) u_decide (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .tick_i         (tick_i),
        .en_i           (en_i[l*LaneW+:LaneW]),
        .down_i         (down[l*LaneW+:LaneW]),
        .hyst_i         (hyst_i),
        .release_count_i(release_count_i),
        .budget_i       (budget_i[l*LaneW+:LaneW]),
        .pending_i      (pending[l*LaneW+:LaneW]),
        .cnt_i          (cnt[l*LaneW+:LaneW]),
        .energy_i       (energy[l*LaneW+:LaneW]),
        .judged_i       (judged[l*LaneW+:LaneW]),
        .calm_i         (calm[l*LaneW+:LaneW]),
        .grant_o        (grant[l*LaneW+:LaneW]),
        .level_o        (level[l*LaneW+:LaneW]),
        .run_o          (run[l*LaneW+:LaneW]),
        .level_change_o (level_change[l*LaneW+:LaneW]),
        .estimate_o     (estimate[l*LaneW+:LaneW]),
        .ceiling_o      (ceiling[l*LaneW+:LaneW])
    );
  end

  // OBSERVERS
  // A judged answer arms its cluster for one decision step, and a step by decision (EN set, not
  // down) disarms it. The ack is synchronized here as the port does, to see what it saw.
  logic [Clusters-1:0]                   judged_answer;
  logic [Clusters-1:0]                   decision_step;
  logic [Clusters-1:0]                   armed_q;
  logic [Clusters-1:0]                   pending_q;
  logic [Clusters-1:0]                   req_q;
  logic [Clusters-1:0]                   ack_meta_q;
  logic [Clusters-1:0]                   ack_sync_q;
  logic [Clusters-1:0]                   ack_seen_q;  // synchronized ack, one cycle later
  logic [Clusters-1:0]                   down_q;
  logic [Clusters-1:0]                   disabled_q;  // EN clear and not down
  logic [Clusters-1:0]                   tick_q;
  logic [Clusters-1:0][PCAP_LEVEL_W-1:0] level_q;
  logic [Clusters-1:0]                   moved_q;  // level changed since the last sample tick

  assign judged_answer = pending & ~pending_q & judged;
  assign decision_step = level_change & en_i & ~down;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      armed_q    <= '0;
      pending_q  <= '0;
      req_q      <= '0;
      ack_meta_q <= '0;
      ack_sync_q <= '0;
      ack_seen_q <= '0;
      down_q     <= '0;
      disabled_q <= '0;
      tick_q     <= '0;
      level_q    <= '0;
      moved_q    <= '0;
    end else begin
      armed_q    <= (armed_q & ~decision_step) | judged_answer;
      pending_q  <= pending;
      req_q      <= req;
      ack_meta_q <= ack_i;
      ack_sync_q <= ack_meta_q;
      ack_seen_q <= ack_sync_q;
      down_q     <= down;
      disabled_q <= ~en_i & ~down;
      tick_q     <= {Clusters{tick_i}};
      level_q    <= level;
      moved_q    <= tick_i ? '0 : moved_q | level_change;
    end
  end

  // One step: a level differs from the last one by one, or falls to 0 from a power-down
  logic [Clusters-1:0] one_step;

  always_comb begin
    for (int unsigned n = 0; n < Clusters; n++) begin
      one_step[n] = (level[n] == level_q[n]) || down_q[n]
          || ({1'b0, level[n]} == {1'b0, level_q[n]} + 1'b1)
          || ({1'b0, level[n]} + 1'b1 == {1'b0, level_q[n]});
    end
  end

  // PROPERTIES
  logic [Clusters-1:0] step_ok;
  logic [Clusters-1:0] disabled_ok;
  logic [Clusters-1:0] down_ok;
  logic [Clusters-1:0] rise_ok;
  logic [Clusters-1:0] fall_ok;
  logic [Clusters-1:0] hold_ok;
  logic [Clusters-1:0] once_ok;

  always_comb begin
    for (int unsigned n = 0; n < Clusters; n++) begin
      step_ok[n]     = (!decision_step[n] || armed_q[n]) && one_step[n];
      disabled_ok[n] = !disabled_q[n] || level[n] == level_q[n] || tick_q[n];
      down_ok[n]     = !down_q[n] || (level[n] == '0 && run[n] == '0);
      rise_ok[n]     = !(req[n] && !req_q[n]) || !ack_seen_q[n];
      fall_ok[n]     = !(!req[n] && req_q[n]) || ack_seen_q[n];
      hold_ok[n]     = !(req_q[n] && !ack_seen_q[n]) || req[n];
      once_ok[n]     = !level_change[n] || down[n] || !moved_q[n];
    end
  end

`ifdef FORMAL
  // ENVIRONMENT
  // A domain is never NORMAL and POWEROFF or FAULT at once. Everything else is free: acks,
  // counts, the period tick and every setting can change in any cycle. The unit is built at its
  // full widths, because the properties do not depend on the estimate and the proofs stay small.
  always_comb begin
    assume ((normal_i & dropping_i) == '0);
  end

  always_ff @(posedge clk_i) begin
    if (rst_n) begin
`ifdef ONE_STEP
      assert (step_ok == '1);
      assert (disabled_ok == '1);
      assert (once_ok == '1);
`endif
`ifdef DOWN_ZERO
      assert (down_ok == '1);
`endif
`ifdef ONE_REQUEST
      assert (rise_ok == '1);
      assert (fall_ok == '1);
      assert (hold_ok == '1);
`endif
`ifdef REACH
      cover (decision_step[0] && level[0] == 3'd1);
      cover (level[0] == 3'd0 && level_q[0] == 3'd1 && !down_q[0] && !disabled_q[0]);
      cover (pending[1] && req[1] && ack_sync_q[1]);
      cover (down[0] && level[0] != '0);
      cover (|(judged_answer & ~armed_q) && run[1] != '0);
      cover (tick_i && !en_i[0] && moved_q[0] && level[0] != '0);
`endif
    end
  end
`endif

endmodule
