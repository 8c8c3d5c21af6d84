// Ring-oscillator pre-divider with a registered output and a gated bypass for divide-by-1.
`include "shp_assert.svh"

module shp_ro_prediv
  import shp_pkg::*;
(
  input  logic                ro_clk_i,
  input  logic                ref_clk_i,
  input  logic                aon_rst_ni,
  input  logic [RO_DIV_W-1:0] ro_div_i,           // ref_clk, static while changing
  output logic                ro_div_reloaded_o,  // ref_clk
  output logic                ro_div_clk_o
);

  localparam int unsigned CntW = RO_DIV_W - 1;

  logic                ro_rst_n;
  logic                ref_rst_n;

  logic [RO_DIV_W-1:0] div_sync;
  logic [RO_DIV_W-1:0] div_prev_q;
  logic                div_take;
  logic [RO_DIV_W-1:0] next_div;

  logic [RO_DIV_W-1:0] cur_div_q;
  logic [    CntW-1:0] cnt_q;
  logic [    CntW-1:0] last_q;
  logic [    CntW-1:0] fall_q;
  // Synthesis lint reports bypass_q and div_q as registers that clock logic reading registers of
  // the same edge. The pre-divided clock only clocks logic that reads its own registers or
  // synchronized values, never a register of ro_clk_i, so no same-edge value is taken.
  logic                bypass_q;
  logic                div_q;
  logic                reload;
  logic                bypass_clk;

  logic [RO_DIV_W-1:0] run_sync;
  logic [RO_DIV_W-1:0] run_prev_q;
  logic                reloaded_q;

  // RESETS
  shp_rst_sync u_ro_rst (
    .clk_i (ro_clk_i),
    .rst_ni(aon_rst_ni),
    .rst_no(ro_rst_n)
  );

  shp_rst_sync u_ref_rst (
    .clk_i (ref_clk_i),
    .rst_ni(aon_rst_ni),
    .rst_no(ref_rst_n)
  );

  // NEW VALUE INTO THE RO CLOCK
  shp_sync_2ff #(
    .Width     (RO_DIV_W),
    .ResetValue(RO_DIV_BOOT)
  ) u_div_sync (
    .clk_i (ro_clk_i),
    .rst_ni(ro_rst_n),
    .d_i   (ro_div_i),
    .q_o   (div_sync)
  );

  always_ff @(posedge ro_clk_i or negedge ro_rst_n) begin
    if (!ro_rst_n) begin
      div_prev_q <= RO_DIV_BOOT;
    end else begin
      div_prev_q <= div_sync;
    end
  end

  // A value that differs from the last cycle may be half synchronized.
  assign div_take = (div_sync == div_prev_q) && (div_sync != '0) && (div_sync <= RO_DIV_W'(64));

  // COUNTER
  assign reload   = bypass_q || (cnt_q == last_q);
  assign next_div = div_take ? div_sync : cur_div_q;

  always_ff @(posedge ro_clk_i or negedge ro_rst_n) begin
    if (!ro_rst_n) begin
      cur_div_q <= RO_DIV_BOOT;
      cnt_q     <= '0;
      last_q    <= CntW'(RO_DIV_BOOT - 1);
      fall_q    <= CntW'(RO_DIV_BOOT[RO_DIV_W-1:1] - 1'b1);
      bypass_q  <= 1'b0;
      div_q     <= 1'b0;
    end else if (reload) begin
      cur_div_q <= next_div;
      last_q    <= CntW'(next_div - 1);
      fall_q    <= CntW'(next_div[RO_DIV_W-1:1] - 1'b1);
      if (next_div == RO_DIV_W'(1)) begin
        bypass_q <= 1'b1;
        div_q    <= 1'b0;
        cnt_q    <= '0;
      end else if (bypass_q) begin
        // Leave the bypass with one idle cycle so that its last pulse is whole.
        bypass_q <= 1'b0;
        div_q    <= 1'b0;
        cnt_q    <= CntW'(next_div - 1);
      end else begin
        div_q <= 1'b1;
        cnt_q <= '0;
      end
    end else begin
      cnt_q <= cnt_q + CntW'(1);
      if (cnt_q == fall_q) begin
        div_q <= 1'b0;
      end
    end
  end

  // OUTPUT
  shp_clk_gate u_bypass_gate (
    .clk_i    (ro_clk_i),
    .en_i     (bypass_q),
    .test_en_i(1'b0),
    .clk_o    (bypass_clk)
  );

  shp_clk_or #(
    .Width(2)
  ) u_out (
    .clk_i({bypass_clk, div_q}),
    .clk_o(ro_div_clk_o)
  );

  // RUNNING VALUE BACK TO THE REFERENCE
  shp_sync_2ff #(
    .Width     (RO_DIV_W),
    .ResetValue(RO_DIV_BOOT)
  ) u_run_sync (
    .clk_i (ref_clk_i),
    .rst_ni(ref_rst_n),
    .d_i   (cur_div_q),
    .q_o   (run_sync)
  );

  always_ff @(posedge ref_clk_i or negedge ref_rst_n) begin
    if (!ref_rst_n) begin
      run_prev_q <= RO_DIV_BOOT;
      reloaded_q <= 1'b0;
    end else begin
      run_prev_q <= run_sync;
      reloaded_q <= (run_sync == run_prev_q) && (run_sync == ro_div_i);
    end
  end

  assign ro_div_reloaded_o = reloaded_q;

  // ASSERTIONS
  `SHP_ASSERT(BypassNotWithDivided_A, !(bypass_q && div_q), ro_clk_i, ro_rst_n)
  `SHP_ASSERT(CountInPeriod_A, bypass_q || (cnt_q <= last_q), ro_clk_i, ro_rst_n)
  `SHP_ASSERT(RunningInRange_A, (cur_div_q != '0) && (cur_div_q <= RO_DIV_W'(64)), ro_clk_i,
              ro_rst_n)

endmodule
