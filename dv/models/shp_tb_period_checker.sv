// Critical-path check of every period of one COMPUTE clock against its cluster's supply.
`timescale 1ns / 1ps

module shp_tb_period_checker
  import shp_tb_pkg::*;
#(
    parameter int Index = 0
) (
  input logic    clk_i,
  input logic    enable_i,
  input var real supply_mv_i,   // local supply of the cluster
  input int      offset_i,      // part speed of the cluster, in taps
  input int      sensor_i       // hottest sensor code
);

  // RESULTS
  int unsigned fires = 0;
  int unsigned periods = 0;
  real         worst_slack = 1.0e6;
  bit          count_only = 1'b0;   // a negative control counts the fires instead of failing

  real         lowest_mv = 1.0e6;
  realtime     last_rise = 0;
  bit          seen_rise = 1'b0;

  initial
    forever begin
      @(enable_i);
      if (enable_i !== 1'b1) seen_rise = 1'b0;
    end

  // The path is judged at the lowest supply of the period
  always @(supply_mv_i) if (supply_mv_i < lowest_mv) lowest_mv = supply_mv_i;

  always @(posedge clk_i) begin
    if (enable_i === 1'b1 && seen_rise) begin
      real mhz;
      real slack;
      mhz   = 1000.0 / (($realtime - last_rise) / 1ns);
      slack = period_slack_mv(lowest_mv, mhz, offset_i, sensor_i);
      periods++;
      if (slack < worst_slack) worst_slack = slack;
      if (slack < 0.0) begin
        fires++;
        if (!count_only && fires <= 10) begin
          fail($sformatf("clock %0d: period of %0.3f ns at %0.1f mV misses its path by %0.1f mV", Index,
                         ($realtime - last_rise) / 1ns, lowest_mv, -slack));
        end
      end
    end
    seen_rise = enable_i === 1'b1;
    last_rise = $realtime;
    lowest_mv = supply_mv_i;
  end

  function automatic void clear_figures();
    fires       = 0;
    periods     = 0;
    worst_slack = 1.0e6;
  endfunction

endmodule
