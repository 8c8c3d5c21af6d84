// Ring-oscillator pre-divider, 4 to 64, with the output taken straight from a flop.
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
  localparam logic [RO_DIV_W-1:0] DivMin = RO_DIV_W'(4);  // RO/4, the rate the output is timed at
  localparam logic [RO_DIV_W-1:0] DivMax = RO_DIV_W'(64);

  // Reset groups of the RO flops
  localparam int unsigned RstSync = 0;
  localparam int unsigned RstCand = 1;
  localparam int unsigned RstTake = 2;
  localparam int unsigned RstTakeLimits = 3;
  localparam int unsigned RstOut = 4;
  localparam int unsigned RstCount = 5;
  localparam int unsigned RstLimits = 6;
  localparam int unsigned NumRstGroups = 7;

  // One reload copy for each counter reset group, RstOut to RstLimits
  localparam int unsigned ReloadOut = 0;
  localparam int unsigned ReloadCount = 1;
  localparam int unsigned ReloadLimits = 2;
  localparam int unsigned NumReloads = 3;

  logic                    ro_rst_n;
  logic [NumRstGroups-1:0] group_rst_n;
  logic                    ref_rst_n;

  logic [    RO_DIV_W-1:0] div_sync;
  logic [    RO_DIV_W-1:0] div_prev_q;
  logic [    RO_DIV_W-1:0] cand_div_q;
  logic                    cand_ok_d;
  logic                    cand_ok_q;
  logic                    cand_ok_limits_q;
  logic [    RO_DIV_W-1:0] next_div;
  logic [    RO_DIV_W-1:0] take_div_q;
  logic [        CntW-1:0] take_last_q;
  logic [        CntW-1:0] take_before_q;  // one count before the last
  logic [        CntW-1:0] take_fall_q;

  logic [    RO_DIV_W-1:0] cur_div_q;
  logic [        CntW-1:0] cnt_q;
  logic [        CntW-1:0] last_q;
  logic [        CntW-1:0] before_q;
  logic [        CntW-1:0] fall_q;
  logic                    div_q;
  logic [  NumReloads-1:0] reload;

  logic [    RO_DIV_W-1:0] run_sync;
  logic [    RO_DIV_W-1:0] run_prev_q;
  logic                    reloaded_q;

  // RESETS
  shp_rst_sync u_ro_rst (
    .clk_i (ro_clk_i),
    .rst_ni(aon_rst_ni),
    .rst_no(ro_rst_n)
  );

  // The RO runs at up to 1.5 GHz here, and one synchronizer output cannot reach the set and clear
  // pins of every flop within a period before the reset net is buffered. Each group of about a
  // dozen flops leaves reset through a local release stage instead, all on the same RO edge.
  for (genvar g = 0; g < NumRstGroups; g++) begin : g_group_rst
    shp_rst_release u_release (
      .clk_i (ro_clk_i),
      .rst_ni(ro_rst_n),
      .rst_no(group_rst_n[g])
    );
  end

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
    .rst_ni(group_rst_n[RstSync]),
    .d_i   (ro_div_i),
    .q_o   (div_sync)
  );

  always_ff @(posedge ro_clk_i or negedge group_rst_n[RstCand]) begin
    if (!group_rst_n[RstCand]) begin
      div_prev_q <= RO_DIV_BOOT;
    end else begin
      div_prev_q <= div_sync;
    end
  end

  // NEXT VALUE
  // The check of a new value and what the reload derives from it take one register stage each,
  // so the reload only selects between registers at the full RO rate. A value that differs from
  // the last cycle may be half synchronized. The check result is kept in two equal copies, one
  // for each take group, to halve its load.
  // Bits that reach u_div_sync further apart than one RO period can agree for two samples on a
  // value that ro_div_i never held. A value below DivMin is refused even then, so the output
  // never runs faster than it is timed.
  assign cand_ok_d = (div_sync == div_prev_q) && (div_sync >= DivMin) && (div_sync <= DivMax);

  always_ff @(posedge ro_clk_i or negedge group_rst_n[RstCand]) begin
    if (!group_rst_n[RstCand]) begin
      cand_div_q <= RO_DIV_BOOT;
      cand_ok_q  <= 1'b0;
    end else begin
      cand_div_q <= div_sync;
      cand_ok_q  <= cand_ok_d;
    end
  end

  always_ff @(posedge ro_clk_i or negedge group_rst_n[RstTakeLimits]) begin
    if (!group_rst_n[RstTakeLimits]) begin
      cand_ok_limits_q <= 1'b0;
    end else begin
      cand_ok_limits_q <= cand_ok_d;
    end
  end

  assign next_div = cand_ok_q ? cand_div_q : take_div_q;

  always_ff @(posedge ro_clk_i or negedge group_rst_n[RstTake]) begin
    if (!group_rst_n[RstTake]) begin
      take_div_q <= RO_DIV_BOOT;
    end else begin
      take_div_q <= next_div;
    end
  end

  // The derived values load only with a new candidate and hold otherwise, so their sums start
  // from a register and are not behind the select.
  always_ff @(posedge ro_clk_i or negedge group_rst_n[RstTake]) begin
    if (!group_rst_n[RstTake]) begin
      take_last_q <= CntW'(RO_DIV_BOOT - 1);
    end else if (cand_ok_q) begin
      take_last_q <= CntW'(cand_div_q - 1);
    end
  end

  always_ff @(posedge ro_clk_i or negedge group_rst_n[RstTakeLimits]) begin
    if (!group_rst_n[RstTakeLimits]) begin
      take_before_q <= CntW'(RO_DIV_BOOT - 2);
      take_fall_q   <= CntW'(RO_DIV_BOOT[RO_DIV_W-1:1] - 1'b1);
    end else if (cand_ok_limits_q) begin
      take_before_q <= CntW'(cand_div_q - 2);
      take_fall_q   <= CntW'(cand_div_q[RO_DIV_W-1:1] - 1'b1);
    end
  end

  // COUNTER
  // The reload point is registered a cycle ahead, from the count before the last, so the count
  // compare and the reload's selects are in different cycles. It is kept in three equal copies,
  // because one flop cannot drive the selects of every counter flop within an RO period.
  for (genvar c = 0; c < NumReloads; c++) begin : g_reload
    logic reload_q;

    always_ff @(posedge ro_clk_i or negedge group_rst_n[RstOut+c]) begin
      if (!group_rst_n[RstOut+c]) begin
        reload_q <= 1'b0;
      end else begin
        reload_q <= cnt_q == before_q;
      end
    end

    assign reload[c] = reload_q;
  end

  always_ff @(posedge ro_clk_i or negedge group_rst_n[RstOut]) begin
    if (!group_rst_n[RstOut]) begin
      cur_div_q <= RO_DIV_BOOT;
      div_q     <= 1'b0;
    end else if (reload[ReloadOut]) begin
      cur_div_q <= take_div_q;
      div_q     <= 1'b1;
    end else if (cnt_q == fall_q) begin
      div_q <= 1'b0;
    end
  end

  always_ff @(posedge ro_clk_i or negedge group_rst_n[RstCount]) begin
    if (!group_rst_n[RstCount]) begin
      cnt_q  <= '0;
      last_q <= CntW'(RO_DIV_BOOT - 1);
    end else if (reload[ReloadCount]) begin
      cnt_q  <= '0;
      last_q <= take_last_q;
    end else begin
      cnt_q <= cnt_q + CntW'(1);
    end
  end

  always_ff @(posedge ro_clk_i or negedge group_rst_n[RstLimits]) begin
    if (!group_rst_n[RstLimits]) begin
      before_q <= CntW'(RO_DIV_BOOT - 2);
      fall_q   <= CntW'(RO_DIV_BOOT[RO_DIV_W-1:1] - 1'b1);
    end else if (reload[ReloadLimits]) begin
      before_q <= take_before_q;
      fall_q   <= take_fall_q;
    end
  end

  // OUTPUT
  assign ro_div_clk_o = div_q;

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
`ifndef SYNTHESIS
  // The checks of the output group name its reset through a plain net, because the reset-seen
  // flag of a clock and reset pair is named after them
  logic out_rst_n;
  assign out_rst_n = group_rst_n[RstOut];
`endif
  `SHP_ASSERT_DOMAIN(ro_clk_i, out_rst_n)
  `SHP_ASSERT_DOMAIN(ro_clk_i, ro_rst_n)
  `SHP_ASSERT(CountInPeriod_A, cnt_q <= last_q, ro_clk_i, out_rst_n)
  `SHP_ASSERT(ReloadAtLast_A, reload[ReloadOut] == (cnt_q == last_q), ro_clk_i, out_rst_n)
  `SHP_ASSERT(ReloadCopiesEqual_A, (reload == '0) || (reload == '1), ro_clk_i, out_rst_n)
  `SHP_ASSERT(CandCopiesEqual_A, cand_ok_q == cand_ok_limits_q, ro_clk_i, out_rst_n)
  `SHP_ASSERT(TakeLastMatches_A, take_last_q == CntW'(take_div_q - 1), ro_clk_i,
              out_rst_n)
  `SHP_ASSERT(TakeBeforeMatches_A, take_before_q == CntW'(take_div_q - 2), ro_clk_i,
              out_rst_n)
  `SHP_ASSERT(TakeFallMatches_A, take_fall_q == CntW'(take_div_q[RO_DIV_W-1:1] - 1'b1), ro_clk_i,
              out_rst_n)
  `SHP_ASSERT(TakeInRange_A, (take_div_q >= DivMin) && (take_div_q <= DivMax), ro_clk_i,
              out_rst_n)
  `SHP_ASSERT(RunningInRange_A, (cur_div_q >= DivMin) && (cur_div_q <= DivMax), ro_clk_i,
              out_rst_n)
  `SHP_ASSERT(GroupsReleaseTogether_A, (group_rst_n == '0) || (group_rst_n == '1), ro_clk_i,
              ro_rst_n)

endmodule
