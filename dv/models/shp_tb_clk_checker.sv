// Pulse-width and gap monitor on one generated clock.
`timescale 1ns / 1ps

module shp_tb_clk_checker #(
    parameter int Index = 0
) (
  input logic    clk_i,
  input logic    enable_i,
  input var realtime min_pulse_i
);

  // RESULTS
  int      violations = 0;
  int      rises = 0;
  realtime last_rise = 0;
  realtime last_fall = 0;
  realtime last_period;
  realtime max_high;
  realtime max_low;
  realtime narrowest;
  bit      seen_rise = 1'b0;
  bit      seen_fall = 1'b0;

  // Restart the gap figures so that a test can measure one window
  function automatic void clear_figures();
    max_high  = 0.0;
    max_low   = 0.0;
    narrowest = 1.0e9;
  endfunction

  initial clear_figures();

  // A pulse is only measured when its leading edge was seen with the checker enabled
  initial
    forever begin
      @(enable_i);
      if (enable_i !== 1'b1) begin
        seen_rise = 1'b0;
        seen_fall = 1'b0;
      end
    end

  always @(posedge clk_i) begin
    if (enable_i === 1'b1) begin
      if (seen_fall) begin
        check_pulse($realtime - last_fall, 1'b0);
        if ($realtime - last_fall > max_low) max_low = $realtime - last_fall;
      end
      if (seen_rise) last_period = $realtime - last_rise;
      rises++;
      seen_rise = 1'b1;
    end
    last_rise = $realtime;
  end

  always @(negedge clk_i) begin
    if (enable_i === 1'b1) begin
      if (seen_rise) begin
        check_pulse($realtime - last_rise, 1'b1);
        if ($realtime - last_rise > max_high) max_high = $realtime - last_rise;
      end
      seen_fall = 1'b1;
    end
    last_fall = $realtime;
  end

  function automatic void check_pulse(realtime width, bit high);
    if (width < narrowest) narrowest = width;
    if (width < min_pulse_i) begin
      violations++;
      $error("clock %0d: %s pulse of %0.3f ns is narrower than %0.3f ns", Index,
             high ? "high" : "low", width, min_pulse_i);
    end
  endfunction

endmodule
