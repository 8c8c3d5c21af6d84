// Slice status of one DVFS rail and the park and return of its slices.
`include "shp_assert.svh"

module shp_dvfs_slices
  import shp_pkg::*;
  import shp_dvfs_pkg::*;
#(
    parameter bit       Pair      = 1'b0,
    parameter clk_src_e RailSrc   = SRC_PLL3,
    parameter clk_vec_t RailMask  = '0,
    parameter clk_vec_t FixedMask = '0
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  slice_stat_t [NUM_CLOCKS-1:0] slice_stat_i,
    input  dom_vec_t                     powered_i,
    input  rail_state_e                  state_i,
    input  rail_state_e                  state_d_i,
    input  logic                         off_i,
    input  logic                         off_exit_i,
    input  logic                         off_pll_i,        // a PLL ran when the OFF entry started
    input  logic                         late_i,           // switch timeout of the wait
    input  logic                         had_pll_i,
    input  logic                         lock_abort_i,
    input  logic                         sel_i,
    output clk_vec_t                     park_o,
    output logic                         parked_all_o,
    output logic                         returned_all_o,
    output logic                         moved_off_old_o,
    output logic                         fixed_on_pll_o,
    output logic                         any_parked_o,
    output logic                         entry_parked_o    // parked by the OFF entry itself
);

  function automatic logic on_rail_pll(clk_src_e src);
    if (Pair) return (src == SRC_PLL0) | (src == SRC_PLL1);
    return src == RailSrc;
  endfunction

  // SLICE STATUS
  // Registered per-slice flags, so only the reductions sit in front of the state machine.
  logic     on_pll0_q;
  logic     on_pll1_q;
  logic     rail_busy_q;
  logic     fixed_on_pll_q;
  clk_vec_t candidate_q;
  clk_vec_t settled_q;
  clk_vec_t returned_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      on_pll0_q      <= 1'b0;
      on_pll1_q      <= 1'b0;
      rail_busy_q    <= 1'b0;
      fixed_on_pll_q <= 1'b0;
      candidate_q    <= '0;
      settled_q      <= '0;
      returned_q     <= '0;
    end else begin
      on_pll0_q      <= 1'b0;
      on_pll1_q      <= 1'b0;
      rail_busy_q    <= 1'b0;
      fixed_on_pll_q <= 1'b0;
      for (int unsigned c = 0; c < NUM_CLOCKS; c++) begin
        if (RailMask[c]) begin
          if (slice_stat_i[c].src == SRC_PLL0) on_pll0_q <= 1'b1;
          if (slice_stat_i[c].src == SRC_PLL1) on_pll1_q <= 1'b1;
          if (slice_stat_i[c].busy) rail_busy_q <= 1'b1;
        end
        // A gated slice still counts, because IDLE gates it with the domain's state kept
        if (FixedMask[c] && slice_stat_i[c].src == RailSrc && powered_i[CLK_DOMAIN[c]]) begin
          fixed_on_pll_q <= 1'b1;
        end
        candidate_q[c] <= RailMask[c] & (on_rail_pll(slice_stat_i[c].src) | slice_stat_i[c].busy);
        settled_q[c] <= (slice_stat_i[c].parked | slice_stat_i[c].failover) & ~slice_stat_i[c].busy;
        returned_q[c] <= ~slice_stat_i[c].parked & ~slice_stat_i[c].busy;
      end
    end
  end

  // PARK AND RETURN
  clk_vec_t park_q;
  clk_vec_t park_set_q;  // slices the controller parked and waits for
  clk_vec_t off_keep_q;  // parked before the OFF entry, left parked by the exit
  logic     parked_all;
  logic     returned_all;

  assign parked_all   = &(~(park_set_q | candidate_q) | settled_q);
  assign returned_all = &(~park_set_q | returned_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_q     <= '0;
      park_set_q <= '0;
      off_keep_q <= '0;
    end else begin
      unique case (state_i)
        DvfsIdle: begin
          if (off_i) off_keep_q <= park_q;
        end

        // An OFF exit without a PLL returns only the slices that the entry itself parked
        DvfsVregReq: begin
          if (off_exit_i && state_d_i == DvfsReturn) begin
            park_set_q <= park_set_q & ~off_keep_q;
            park_q     <= park_q & off_keep_q;
          end
        end

        // Slices that start to report the PLL or turn busy are added while the wait lasts
        DvfsPark: begin
          if (parked_all || !late_i) begin
            park_set_q <= park_set_q | candidate_q;
            park_q     <= park_set_q | candidate_q;
          end else if (had_pll_i) begin
            // The PLL is untouched, so the abort only returns the slices, and only to a live PLL
            park_q <= '0;
          end
        end

        DvfsSwitch: begin
          if (!lock_abort_i) park_q <= '0;
        end

        DvfsReturn: begin
          if (returned_all || late_i) begin
            park_set_q <= (off_exit_i && !off_pll_i) ? off_keep_q : '0;
          end
        end

        DvfsOffPark: begin
          park_set_q <= park_set_q | candidate_q;
          park_q     <= park_set_q | candidate_q;
        end

        default: ;
      endcase
    end
  end

  // OUTPUTS
  assign park_o          = park_q;
  assign parked_all_o    = parked_all;
  assign returned_all_o  = returned_all;
  assign moved_off_old_o = ~(sel_i ? on_pll0_q : on_pll1_q) & ~rail_busy_q;
  assign fixed_on_pll_o  = fixed_on_pll_q;
  assign any_parked_o    = park_set_q != '0;
  assign entry_parked_o  = (park_set_q & ~off_keep_q) != '0;

  // ASSERTIONS
  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_ASSERT(ParkOwnRail_A, (park_o & ~RailMask) == '0, clk_i, rst_ni)
  `SHP_ASSERT(CandidateOwnRail_A, (candidate_q & ~RailMask) == '0, clk_i, rst_ni)
  `SHP_ASSERT(ParkedByController_A, (park_q & ~(park_set_q | off_keep_q)) == '0, clk_i, rst_ni)
  `SHP_ASSERT(SwitchEmptiesPark_A, state_i == DvfsSwitch && !lock_abort_i |=> park_o == '0, clk_i,
              rst_ni)
  `SHP_ASSERT_KNOWN(ParkKnown_A, park_o, clk_i, rst_ni)

  if (Pair) begin : g_pair_assert
    `SHP_ASSERT(PairParksOnlyForOff_A,
                (park_o & ~$past(park_o)) != '0 |-> $past(state_i == DvfsOffPark), clk_i, rst_ni)
  end

endmodule
