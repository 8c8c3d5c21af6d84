// Self-checking testbench of the CDC and clock cell wrappers.
`timescale 1ns / 1ps

module shp_cells_tb;

  import shp_unit_pkg::*;

  // CLOCKS
  logic fast_clk;
  logic slow_clk;
  logic rst_n;
  logic clk_rst_n;  // reset of the mux gate and clock OR inputs, high before the first reset
  realtime fast_half;
  realtime slow_half;

  initial begin
    fast_half = 1.1;
    fast_clk  = 1'b0;
    forever #(fast_half) fast_clk = ~fast_clk;
  end

  initial begin
    slow_half = 5.0;
    slow_clk  = 1'b0;
    forever #(slow_half) slow_clk = ~slow_clk;
  end

  // TWO-FLOP SYNCHRONIZER
  logic [3:0] sync_d;
  logic [3:0] sync_q;

  shp_sync_2ff #(
    .Width (4)
  ) u_sync (
    .clk_i  (slow_clk),
    .rst_ni (rst_n),
    .d_i    (sync_d),
    .q_o    (sync_q)
  );

  // PULSE SYNCHRONIZER, FAST TO SLOW AND SLOW TO FAST
  logic f2s_pulse;
  logic f2s_busy;
  logic f2s_out;
  logic s2f_pulse;
  logic s2f_busy;
  logic s2f_out;
  int   f2s_seen;
  int   s2f_seen;

  shp_pulse_sync u_f2s (
    .src_clk_i   (fast_clk),
    .src_rst_ni  (rst_n),
    .src_pulse_i (f2s_pulse),
    .src_busy_o  (f2s_busy),
    .dst_clk_i   (slow_clk),
    .dst_rst_ni  (rst_n),
    .dst_pulse_o (f2s_out)
  );

  shp_pulse_sync u_s2f (
    .src_clk_i   (slow_clk),
    .src_rst_ni  (rst_n),
    .src_pulse_i (s2f_pulse),
    .src_busy_o  (s2f_busy),
    .dst_clk_i   (fast_clk),
    .dst_rst_ni  (rst_n),
    .dst_pulse_o (s2f_out)
  );

  always @(posedge slow_clk) if (f2s_out) f2s_seen++;
  always @(posedge fast_clk) if (s2f_out) s2f_seen++;

  // FOUR-PHASE HANDSHAKE
  logic        hs_src_valid;
  logic [15:0] hs_src_data;
  logic        hs_src_done;
  logic [7:0]  hs_src_rsp;
  logic        hs_dst_valid;
  logic [15:0] hs_dst_data;
  logic        hs_dst_ready;
  logic [7:0]  hs_dst_rsp;

  shp_cdc_handshake #(
    .ReqWidth (16),
    .RspWidth (8)
  ) u_hs (
    .src_clk_i   (fast_clk),
    .src_rst_ni  (rst_n),
    .src_valid_i (hs_src_valid),
    .src_data_i  (hs_src_data),
    .src_done_o  (hs_src_done),
    .src_rsp_o   (hs_src_rsp),
    .dst_clk_i   (slow_clk),
    .dst_rst_ni  (rst_n),
    .dst_valid_o (hs_dst_valid),
    .dst_data_o  (hs_dst_data),
    .dst_ready_i (hs_dst_ready),
    .dst_rsp_i   (hs_dst_rsp)
  );

  // Destination answers with the low byte plus one, after a few cycles
  int hs_delay;
  always @(posedge slow_clk or negedge rst_n) begin
    if (!rst_n) begin
      hs_dst_ready <= 1'b0;
      hs_dst_rsp   <= '0;
      hs_delay     <= 0;
    end else begin
      hs_dst_ready <= 1'b0;
      if (hs_dst_valid && !hs_dst_ready) begin
        if (hs_delay == 2) begin
          hs_dst_ready <= 1'b1;
          hs_dst_rsp   <= hs_dst_data[7:0] + 8'd1;
          hs_delay     <= 0;
        end else begin
          hs_delay <= hs_delay + 1;
        end
      end
    end
  end

  // GRAY COUNTER
  logic [15:0] gray_count;

  shp_gray_sync #(
    .Width (16)
  ) u_gray (
    .src_clk_i   (fast_clk),
    .src_rst_ni  (rst_n),
    .dst_clk_i   (slow_clk),
    .dst_rst_ni  (rst_n),
    .dst_count_o (gray_count)
  );

  // RESET SYNCHRONIZER
  logic rst_sync_in_n;
  logic rst_sync_out_n;

  shp_rst_sync u_rst_sync (
    .clk_i  (slow_clk),
    .rst_ni (rst_sync_in_n),
    .rst_no (rst_sync_out_n)
  );

  // RESET RELEASE STAGES
  logic [1:0] release_n;

  for (genvar i = 0; i < 2; i++) begin : g_release
    shp_rst_release u_release (
      .clk_i (slow_clk),
      .rst_ni(rst_sync_out_n),
      .rst_no(release_n[i])
    );
  end

  // CLOCK GATE AND MUX OUTPUT GATING
  logic gate_en;
  logic gated_clk;
  logic [1:0] mux_en;
  logic mux_clk;
  int   mux_two_hot = 0;  // changes of the legs into two high

  shp_clk_gate u_gate (
    .clk_i     (fast_clk),
    .en_i      (gate_en),
    .test_en_i (1'b0),
    .clk_o     (gated_clk)
  );

  shp_clk_mux_gate #(
    .NumSrc (2)
  ) u_mux_gate (
    .clk_i     ({slow_clk, fast_clk}),
    .en_i      (mux_en),
    .test_en_i (1'b0),
    .rst_ni    ({2{clk_rst_n}}),
    .clk_o     (mux_clk)
  );

  // CLOCK AND, CLOCK OR AND RESET COMBINER
  logic       and_en;
  logic       and_clk;
  logic [2:0] or_in;
  logic       or_clk;
  logic [2:0] comb_in_n;
  logic       comb_out_n;

  shp_clk_and u_clk_and (
    .clk_i(fast_clk),
    .en_i (and_en),
    .clk_o(and_clk)
  );

  shp_clk_or #(
    .Width(3)
  ) u_clk_or (
    .clk_i (or_in),
    .rst_ni({3{clk_rst_n}}),
    .clk_o (or_clk)
  );

  shp_rst_comb #(
    .Width(3)
  ) u_rst_comb (
    .rst_ni(comb_in_n),
    .rst_no(comb_out_n)
  );

  // Shortest high and low phase seen on the gated outputs
  realtime gated_rise;
  realtime gated_min_high;
  realtime mux_rise;
  realtime mux_fall;
  realtime mux_min_high;
  realtime mux_min_low;

  initial begin
    gated_min_high = 1.0e9;
    gated_rise     = 0.0;
    mux_rise       = 0.0;
    mux_min_high   = 1.0e9;
    mux_min_low    = 1.0e9;
    mux_fall       = -1.0;
  end

  // Phases are measured between clean 0/1 edges once out of reset.
  always @(posedge gated_clk) if (rst_n) gated_rise = $realtime;
  always @(negedge gated_clk) begin
    if (rst_n && gated_rise > 0.0 && $realtime - gated_rise < gated_min_high) begin
      gated_min_high = $realtime - gated_rise;
    end
  end

  always @(posedge mux_clk) begin
    if (rst_n) begin
      if (mux_fall > 0.0 && $realtime - mux_fall < mux_min_low) mux_min_low = $realtime - mux_fall;
      mux_rise = $realtime;
    end
  end
  always @(negedge mux_clk) begin
    if (rst_n && mux_rise > 0.0) begin
      if ($realtime - mux_rise < mux_min_high) mux_min_high = $realtime - mux_rise;
      mux_fall = $realtime;
    end
  end

  always @(u_mux_gate.leg) begin
    if (!$isunknown(u_mux_gate.leg) && $countones(u_mux_gate.leg) > 1) mux_two_hot++;
  end

  // Synchronizers of the mux enables, as a glitch-free mux drives them
  task automatic mux_select(input int src);
    // Turn the old leg off in its own clock, then the new leg on in its own clock.
    if (src == 0) begin
      @(negedge slow_clk);
      mux_en[1] = 1'b0;
      repeat (3) @(negedge slow_clk);
      @(negedge fast_clk);
      mux_en[0] = 1'b1;
    end else begin
      @(negedge fast_clk);
      mux_en[0] = 1'b0;
      repeat (3) @(negedge fast_clk);
      @(negedge slow_clk);
      mux_en[1] = 1'b1;
    end
  endtask

  // STIMULUS
  initial begin
    int expected;
    logic [15:0] last_gray;

    rst_n         = 1'b0;
    clk_rst_n     = 1'b1;
    rst_sync_in_n = 1'b0;
    sync_d        = '0;
    f2s_pulse     = 1'b0;
    s2f_pulse     = 1'b0;
    hs_src_valid  = 1'b0;
    hs_src_data   = '0;
    gate_en       = 1'b0;
    mux_en        = 2'b11;
    and_en        = 1'b0;
    or_in         = 3'b110;
    comb_in_n     = '1;
    f2s_seen      = 0;
    s2f_seen      = 0;

    // Mux gate and clock OR: two inputs high before the first reset are not checked
    #12.0;
    check(mux_two_hot > 0, "two mux legs high before the reset");
    check(u_mux_gate.reset_seen == '0 && u_clk_or.reset_seen == '0,
          "mux gate and clock OR checks idle before the reset");
    clk_rst_n = 1'b0;
    mux_en    = 2'b01;
    or_in     = '0;
    #0.1;
    check(&u_mux_gate.reset_seen && &u_mux_gate.u_or.reset_seen && &u_clk_or.reset_seen,
          "mux gate and clock OR checks start at the reset");
    #11.2;
    rst_n = 1'b1;
    clk_rst_n = 1'b1;
    rst_sync_in_n = 1'b1;

    // Synchronizer passes a level within three destination edges
    repeat (2) @(posedge slow_clk);
    sync_d = 4'hA;
    repeat (3) @(posedge slow_clk);
    #0.1;
    check(sync_q == 4'hA, "two-flop synchronizer output after three edges");

    // Pulses cross in both directions exactly once each
    for (int i = 0; i < 5; i++) begin
      @(posedge fast_clk);
      while (f2s_busy) @(posedge fast_clk);
      f2s_pulse <= 1'b1;
      @(posedge fast_clk);
      f2s_pulse <= 1'b0;
    end
    for (int i = 0; i < 4; i++) begin
      @(posedge slow_clk);
      while (s2f_busy) @(posedge slow_clk);
      s2f_pulse <= 1'b1;
      @(posedge slow_clk);
      s2f_pulse <= 1'b0;
    end
    repeat (10) @(posedge slow_clk);
    check(f2s_seen == 5, $sformatf("fast-to-slow pulses seen %0d of 5", f2s_seen));
    check(s2f_seen == 4, $sformatf("slow-to-fast pulses seen %0d of 4", s2f_seen));

    // Handshake returns the destination's response for each request
    for (int i = 0; i < 3; i++) begin
      @(posedge fast_clk);
      hs_src_valid <= 1'b1;
      hs_src_data  <= 16'h1200 + 16'(i * 7);
      expected = (i * 7 + 1) & 8'hFF;
      @(posedge fast_clk);
      while (!hs_src_done) @(posedge fast_clk);
      check(hs_src_rsp == 8'(expected), $sformatf("handshake response %0h expected %0h", hs_src_rsp, expected));
      hs_src_valid <= 1'b0;
    end

    // Gray counter sampled in the slow clock never runs backwards and tracks the fast count
    last_gray = gray_count;
    for (int i = 0; i < 20; i++) begin
      @(posedge slow_clk);
      #0.1;
      check(gray_count - last_gray < 16'd8, $sformatf("gray sample step %0d", gray_count - last_gray));
      last_gray = gray_count;
    end
    check(gray_count != 0, "gray counter advanced");

    // Reset synchronizer asserts at once and releases on the second edge
    @(posedge slow_clk);
    #1.0;
    check(release_n === 2'b11, "release stages out of reset before the test");
    rst_sync_in_n = 1'b0;
    #0.1;
    check(rst_sync_out_n == 1'b0, "reset synchronizer asserts asynchronously");
    check(release_n === 2'b00, "release stages assert with the synchronizer");
    #2.0;
    rst_sync_in_n = 1'b1;
    @(posedge slow_clk);
    #0.1;
    check(rst_sync_out_n == 1'b0, "reset synchronizer still held after one edge");
    @(posedge slow_clk);
    #0.1;
    check(rst_sync_out_n == 1'b1, "reset synchronizer released on the second edge");
    check(release_n === 2'b00, "release stages held on the synchronizer's release edge");
    @(posedge slow_clk);
    #0.1;
    check(release_n === 2'b11, "release stages released together one edge later");

    // Clock gate: enable changes at random times never cut a pulse
    for (int i = 0; i < 40; i++) begin
      #($urandom_range(1, 97) * 0.037);
      gate_en = ~gate_en;
    end
    gate_en = 1'b0;
    check(gated_min_high >= fast_half - 0.001, $sformatf("gated clock high phase %0.3f ns", gated_min_high));

    // Mux legs: switching between the two sources keeps both phases whole
    for (int i = 0; i < 6; i++) begin
      mux_select(i % 2 == 0 ? 1 : 0);
      repeat (5) @(posedge slow_clk);
    end
    check(mux_min_high >= fast_half - 0.001, $sformatf("mux high phase %0.3f ns", mux_min_high));
    check(mux_min_low >= fast_half - 0.001, $sformatf("mux low phase %0.3f ns", mux_min_low));

    // Clock AND follows the clock while enabled and holds low at once when disabled
    and_en = 1'b1;
    @(posedge fast_clk);
    #0.1;
    check(and_clk === 1'b1, "clock AND passes a high phase while enabled");
    and_en = 1'b0;
    #0.01;
    check(and_clk === 1'b0, "clock AND falls at once when disabled in a high phase");
    @(posedge fast_clk);
    #0.1;
    check(and_clk === 1'b0, "clock AND holds low while disabled");

    // Clock OR passes whichever single input is high
    for (int i = 0; i < 3; i++) begin
      or_in = 3'(1 << i);
      #0.1;
      check(or_clk === 1'b1, $sformatf("clock OR passes input %0d", i));
      or_in = '0;
      #0.1;
      check(or_clk === 1'b0, $sformatf("clock OR low after input %0d falls", i));
    end

    // Reset combiner asserts while any input is asserted
    for (int i = 0; i < 8; i++) begin
      comb_in_n = 3'(i);
      #0.1;
      check(comb_out_n === (i == 7), $sformatf("reset combiner output for inputs %03b", i));
    end

    // A run with +CELL_TWO_HOT must end in the one-hot errors of the mux gate and the clock OR
    if ($test$plusargs("CELL_TWO_HOT")) begin
      @(negedge slow_clk);
      mux_en = 2'b11;
      or_in  = 3'b101;
      repeat (2) @(posedge slow_clk);
      #1.0;
      mux_en = 2'b01;
      or_in  = '0;
    end

    report("shp_cells_tb");
    $finish;
  end

  initial begin
    #200000;
    $display("TEST FAILED shp_cells_tb (watchdog)");
    $finish;
  end

endmodule
