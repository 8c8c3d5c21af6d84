// Behavioural ring oscillator with a geometric trim law.
`timescale 1ns / 1ps

module shp_tb_ro_model (
  input  logic       en_i,
  input  logic [7:0] trim_i,
  output logic       clk_o
);

  // Each trim code above 8'h80 raises the frequency by TRIM_RATIO, each code below lowers it
  // by the same ratio, so f(trim) = f_untrimmed * TRIM_RATIO ** (trim - 128).
  localparam real TRIM_RATIO = 1.005;
  localparam int TRIM_CENTRE = 128;

  // STATE
  real  untrimmed_ps = 700.0;
  bit   stop_req = 1'b0;
  bit   stop_level = 1'b0;
  event control_change;
  int   edges = 0;

  function automatic real period_ns();
    real exponent;
    exponent = real'(int'(trim_i)) - real'(TRIM_CENTRE);
    return untrimmed_ps / 1000.0 / (TRIM_RATIO ** exponent);
  endfunction

  task automatic set_untrimmed_ps(int value);
    untrimmed_ps = real'(value);
    ->control_change;
  endtask

  // Stop at the next natural edge that reaches the given level
  task automatic stop(bit level);
    stop_level = level;
    stop_req   = 1'b1;
    ->control_change;
  endtask

  task automatic resume();
    stop_req = 1'b0;
    ->control_change;
  endtask

  function automatic bit holding();
    if (!en_i && clk_o == 1'b0) return 1'b1;
    if (stop_req && clk_o == stop_level) return 1'b1;
    return 1'b0;
  endfunction

  // OSCILLATOR
  initial begin
    realtime next_edge;
    bit      restart;
    clk_o   = 1'b0;
    restart = 1'b1;
    forever begin
      if (holding() || $isunknown(en_i)) begin
        @(en_i or control_change);
        restart = 1'b1;
      end else begin
        // Edges are placed on an exact real grid so that rounding to 1 ps does not drift
        if (restart) next_edge = $realtime;
        restart   = 1'b0;
        next_edge = next_edge + period_ns() / 2.0;
        #(next_edge - $realtime);
        clk_o = ~clk_o;
        edges++;
      end
    end
  end

endmodule
