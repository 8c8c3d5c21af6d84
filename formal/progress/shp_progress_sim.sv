// Random simulation of the progress harness, for its concurrent assertions.
`timescale 1ns / 1ps

module shp_progress_sim;

  import shp_pkg::*;
  import shp_unit_pkg::*;

  localparam int unsigned N = 4;

  int unsigned cycles = 200000;
  longint cycle;
  int unsigned waits;
  int unsigned longest;
  int unsigned since_change;
  logic reached;

  // CLOCK
  logic clk;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // HARNESS
  pd_req_t fw_req = '0;
  pd_req_t aon_req = '0;
  req_src_e aon_src = REQ_BOOT;
  logic hot = 1'b0;
  logic [2:0] rush_limit;
  logic [N-1:0] ret_en;
  logic [N-1:0] sram_off;
  logic [N-1:0] trickle_move;
  logic [N-1:0] main_move;
  logic [N-1:0] clk_move;
  logic [N-1:0] rst_move;
  logic [N-1:0] dev_move;
  logic p_move;

  shp_progress_formal u_harness (
      .clk_i         (clk),
      .fw_req_i      (fw_req),
      .aon_req_i     (aon_req),
      .aon_src_i     (aon_src),
      .hot_shutdown_i(hot),
      .rush_limit_i  (rush_limit),
      .ret_en_i      (ret_en),
      .sram_off_i    (sram_off),
      .trickle_move_i(trickle_move),
      .main_move_i   (main_move),
      .clk_move_i    (clk_move),
      .rst_move_i    (rst_move),
      .dev_move_i    (dev_move),
      .p_move_i      (p_move)
  );

  // STIMULUS
  // Requests are rare enough that most targets stay put past the bound. The
  // models answer at random within 4 cycles, and in slow phases only on the
  // fourth.
  power_requests requests = new(300, 700, 2000, 400);
  logic          slow;

  initial begin
    rush_limit   = 3'd4;
    ret_en       = '0;
    sram_off     = '0;
    trickle_move = '0;
    main_move    = '0;
    clk_move     = '0;
    rst_move     = '0;
    dev_move     = '0;
    p_move       = 1'b0;
    slow         = 1'b0;
    void'($value$plusargs("CYCLES=%d", cycles));
  end

  always @(negedge clk) begin
    requests.step(u_harness.fw_rsp.done, u_harness.aon_rsp.done, fw_req, aon_req, aon_src, hot);

    if ($urandom_range(499) == 0) begin
      rush_limit = 3'($urandom_range(1, 7));
      ret_en     = N'($urandom);
      sram_off   = N'($urandom);
    end
    if ($urandom_range(999) == 0) begin
      slow = !slow;
    end
    trickle_move = slow ? '0 : N'($urandom);
    main_move    = slow ? '0 : N'($urandom);
    clk_move     = slow ? '0 : N'($urandom);
    rst_move     = slow ? '0 : N'($urandom);
    dev_move     = slow ? '0 : N'($urandom);
    p_move       = slow ? 1'b0 : 1'($urandom);
  end

  // LONGEST WAIT AND CLUSTER HANDSHAKES
  int unsigned p_requests;
  logic preq_q;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    preq_q <= u_harness.g_dom[3].g_pch.preq;
    if (u_harness.g_dom[3].g_pch.preq && !preq_q) begin
      p_requests <= p_requests + 1;
    end
    if (u_harness.target != u_harness.target_q) begin
      since_change <= 0;
      reached      <= 1'b0;
    end else begin
      since_change <= since_change + 1;
      if (!reached && &u_harness.at_target) begin
        reached <= 1'b1;
        waits   <= waits + 1;
        if (since_change > longest) begin
          longest <= since_change;
        end
      end
    end
  end

  initial begin
    cycle        = 0;
    p_requests   = 0;
    preq_q       = 1'b0;
    waits        = 0;
    longest      = 0;
    since_change = 0;
    reached      = 1'b1;
    wait (cycle == longint'(cycles));
    $display("FIGURE progress_longest_wait %0d cycles over %0d settled targets", longest, waits);
    $display("FIGURE progress_cluster_p_requests %0d", p_requests);
    if (waits == 0 || p_requests == 0) begin
      $display("TEST FAILED shp_progress_sim (no target reached or no P-Channel request)");
    end else begin
      $display("TEST PASSED shp_progress_sim (%0d cycles)", cycles);
    end
    $finish;
  end

endmodule
