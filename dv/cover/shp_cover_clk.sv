// Cover points of a source switch: each class of source pair and each way of leaving a dead source.
`include "shp_assert.svh"

module shp_cover_clk
  import shp_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                switch_i,  // a switch starts or is redirected
    input logic [NUM_SRCS-1:0] from_i,
    input logic [NUM_SRCS-1:0] to_i,
    input logic [NUM_SRCS-1:0] linger_i,
    input logic [NUM_SRCS-1:0] fail_i,
    input logic                timeout_first_i,
    input logic [NUM_SRCS-1:0] kill_i
);

  localparam logic [NUM_SRCS-1:0] Ro = NUM_SRCS'(1) << SRC_RO;
  localparam logic [NUM_SRCS-1:0] Ref = NUM_SRCS'(1) << SRC_REF;
  localparam logic [NUM_SRCS-1:0] Pll = ~(Ro | Ref);

  logic from_ro;
  logic from_ref;
  logic from_pll;
  logic to_ro;
  logic to_ref;
  logic to_pll;
  logic [NUM_SRCS-1:0] kill_q;

  assign from_ro  = |(from_i & Ro);
  assign from_ref = |(from_i & Ref);
  assign from_pll = |(from_i & Pll);
  assign to_ro    = |(to_i & Ro);
  assign to_ref   = |(to_i & Ref);
  assign to_pll   = |(to_i & Pll);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_q <= '0;
    end else begin
      kill_q <= kill_i;
    end
  end

  // SOURCE PAIRS
  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_COVER(RoToRef_C, switch_i && from_ro && to_ref, clk_i, rst_ni)
  `SHP_COVER(RoToPll_C, switch_i && from_ro && to_pll, clk_i, rst_ni)
  `SHP_COVER(RefToRo_C, switch_i && from_ref && to_ro, clk_i, rst_ni)
  `SHP_COVER(RefToPll_C, switch_i && from_ref && to_pll, clk_i, rst_ni)
  `SHP_COVER(PllToRo_C, switch_i && from_pll && to_ro, clk_i, rst_ni)
  `SHP_COVER(PllToRef_C, switch_i && from_pll && to_ref, clk_i, rst_ni)
  `SHP_COVER(PllToPll_C, switch_i && from_pll && to_pll, clk_i, rst_ni)

  // DEAD SOURCE
  `SHP_COVER(LeaveFailedSource_C, |(linger_i & fail_i), clk_i, rst_ni)
  `SHP_COVER(LeaveStoppedRo_C, |(linger_i & Ro) && timeout_first_i, clk_i, rst_ni)
  `SHP_COVER(LeaveStoppedRef_C, |(linger_i & Ref) && timeout_first_i, clk_i, rst_ni)
  `SHP_COVER(LeaveStoppedPll_C, |(linger_i & Pll) && timeout_first_i, clk_i, rst_ni)
  `SHP_COVER(DeadLegKilled_C, |(kill_i & ~kill_q), clk_i, rst_ni)

endmodule
