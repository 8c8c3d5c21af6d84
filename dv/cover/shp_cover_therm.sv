// Cover points of the thermal unit: warn, crit, their clears, the throttle and the cool-down.
`include "shp_assert.svh"

module shp_cover_therm (
    input logic clk_i,
    input logic rst_ni,
    input logic warn_i,
    input logic crit_i,
    input logic fault_i,
    input logic capped_i,
    input logic throttle_i,
    input logic cool_i,
    input logic hot_shutdown_i
);

  logic warn_q;
  logic crit_q;
  logic fault_q;
  logic throttle_q;
  logic cool_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      warn_q     <= 1'b0;
      crit_q     <= 1'b0;
      fault_q    <= 1'b0;
      throttle_q <= 1'b0;
      cool_q     <= 1'b0;
    end else begin
      warn_q     <= warn_i;
      crit_q     <= crit_i;
      fault_q    <= fault_i;
      throttle_q <= throttle_i;
      cool_q     <= cool_i;
    end
  end

  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_COVER(WarnSet_C, warn_i && !warn_q, clk_i, rst_ni)
  `SHP_COVER(WarnCleared_C, !warn_i && warn_q, clk_i, rst_ni)
  `SHP_COVER(CritSet_C, crit_i && !crit_q, clk_i, rst_ni)
  `SHP_COVER(CritCleared_C, !crit_i && crit_q, clk_i, rst_ni)
  `SHP_COVER(SensorFault_C, fault_i && !fault_q, clk_i, rst_ni)
  `SHP_COVER(OppCapped_C, capped_i, clk_i, rst_ni)
  `SHP_COVER(ThrottleOn_C, throttle_i && !throttle_q, clk_i, rst_ni)
  `SHP_COVER(CoolDown_C, cool_i && !cool_q && hot_shutdown_i, clk_i, rst_ni)

endmodule
