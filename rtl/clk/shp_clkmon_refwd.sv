// Reference-clock watchdog counted on the pre-divided ring oscillator.
`include "shp_assert.svh"

module shp_clkmon_refwd #(
    parameter int unsigned BeatHalfPeriod = 32,  // ref_clk cycles per beat level
    parameter int unsigned LimitW         = 10   // trips at 2**LimitW - 1 RO cycles
) (
    input  logic ref_clk_i,
    input  logic aon_rst_ni,
    input  logic ro_clk_i,
    input  logic sys_clk_i,
    input  logic clr_i,       // sys_clk pulse
    output logic ref_fail_o   // ro_clk flop
);

  localparam int unsigned BeatW = $clog2(BeatHalfPeriod);

  logic [ BeatW-1:0] beat_cnt_q;
  logic              beat_q;

  logic              ro_rst_n;
  logic              beat_ro;
  logic              beat_ro_q;
  logic [LimitW-1:0] wait_q;
  logic              ref_fail_q;
  logic              clr_busy;
  logic              clr_ro;
  logic              clr_rst_n;

  // REFERENCE BEAT
  always_ff @(posedge ref_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      beat_cnt_q <= '0;
      beat_q     <= 1'b0;
    end else begin
      beat_cnt_q <= beat_cnt_q + BeatW'(1);
      if (beat_cnt_q == BeatW'(BeatHalfPeriod - 1)) begin
        beat_q <= ~beat_q;
      end
    end
  end

  // WATCHDOG IN THE RO DOMAIN
  shp_rst_sync u_ro_rst (
      .clk_i (ro_clk_i),
      .rst_ni(aon_rst_ni),
      .rst_no(ro_rst_n)
  );

  shp_sync_2ff u_beat_sync (
      .clk_i (ro_clk_i),
      .rst_ni(ro_rst_n),
      .d_i   (beat_q),
      .q_o   (beat_ro)
  );

  // Firmware clears are dropped while one is still crossing, because the
  // first one already restarts the watchdog. The sys_clk side is reset with
  // the RO side, because a core reset that cleared only the sys_clk toggle
  // after an odd number of clears would clear the flag without a write.
  shp_rst_sync u_clr_rst (
      .clk_i (sys_clk_i),
      .rst_ni(aon_rst_ni),
      .rst_no(clr_rst_n)
  );

  shp_pulse_sync u_clr_sync (
      .src_clk_i  (sys_clk_i),
      .src_rst_ni (clr_rst_n),
      .src_pulse_i(clr_i && !clr_busy),
      .src_busy_o (clr_busy),
      .dst_clk_i  (ro_clk_i),
      .dst_rst_ni (ro_rst_n),
      .dst_pulse_o(clr_ro)
  );

  always_ff @(posedge ro_clk_i or negedge ro_rst_n) begin
    if (!ro_rst_n) begin
      beat_ro_q  <= 1'b0;
      wait_q     <= '0;
      ref_fail_q <= 1'b0;
    end else begin
      beat_ro_q <= beat_ro;
      if (beat_ro != beat_ro_q || clr_ro) begin
        wait_q <= '0;
      end else if (wait_q != '1) begin
        wait_q <= wait_q + LimitW'(1);
      end
      if (clr_ro) begin
        ref_fail_q <= 1'b0;
      end else if (wait_q == '1) begin
        ref_fail_q <= 1'b1;
      end
    end
  end

  assign ref_fail_o = ref_fail_q;

  // ASSERTIONS
  `SHP_ASSERT_DOMAIN(ro_clk_i, ro_rst_n)
  `SHP_ASSERT(FailOnlyAfterLimit_A, $rose(ref_fail_q) |-> $past(wait_q) == '1, ro_clk_i, ro_rst_n)
  `SHP_ASSERT(FailHeldUntilClear_A, (ref_fail_q && !clr_ro) |=> ref_fail_q, ro_clk_i, ro_rst_n)

endmodule
