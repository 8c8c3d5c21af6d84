// Behavioural PLL with a lock timer, loss of lock and a stuck output.
`timescale 1ns / 1ps

module shp_tb_pll_model #(
    parameter int Index = 0
) (
  input  logic              ref_clk_i,
  input  logic              en_i,
  input  shp_pkg::pll_cfg_t cfg_i,
  output logic              clk_o,
  output logic              lock_o
);

  localparam real REF_MHZ = 100.0;

  // Before lock the output runs this far below its target so that a clock used too early
  // shows up in a frequency check.
  localparam real UNLOCKED_RATIO = 0.8;

  // STATE
  int      lock_ns = 2000;
  int      late_fbdiv = 0;     // configurations with this FBDIV or above lock after late_lock_ns
  int      late_lock_ns = 0;
  bit      lost = 1'b0;
  bit      stop_req = 1'b0;
  bit      stop_level = 1'b0;
  realtime stable_since = 0;
  event    control_change;
  int      cfg_change_errors = 0;  // configuration moved while enabled
  int      lock_count = 0;
  realtime lock_time;
  int      edges = 0;
  real     speed = 1.0;            // a test can make the output run off its configured rate

  function automatic bit cfg_legal(shp_pkg::pll_cfg_t cfg);
    return cfg.refdiv != 0 && cfg.fbdiv != 0 && cfg.postdiv != 0;
  endfunction

  function automatic real target_mhz();
    if (!cfg_legal(cfg_i)) return 0.0;
    return REF_MHZ * real'(cfg_i.fbdiv) / real'(cfg_i.refdiv) / real'(cfg_i.postdiv);
  endfunction

  function automatic real period_ns();
    real mhz;
    mhz = target_mhz();
    if (mhz <= 0.0) return 10.0;
    if (!lock_o) mhz = mhz * UNLOCKED_RATIO;
    return 1000.0 / (mhz * speed);
  endfunction

  task automatic set_lock_ns(int value);
    lock_ns = value;
  endtask

  // Lock time by configuration, so that a relock to a high entry is late and the way back is not
  task automatic set_late_lock(int fbdiv, int value);
    late_fbdiv   = fbdiv;
    late_lock_ns = value;
  endtask

  function automatic real lock_time_ns();
    if (late_fbdiv != 0 && int'(cfg_i.fbdiv) >= late_fbdiv) return real'(late_lock_ns);
    return real'(lock_ns);
  endfunction

  // Lock drops and the output stops low until the PLL is disabled or resumed
  task automatic lose_lock();
    lost = 1'b1;
    ->control_change;
  endtask

  task automatic stop(bit level);
    stop_level = level;
    stop_req   = 1'b1;
    ->control_change;
  endtask

  // Clear a stop or a loss; a lost PLL relocks after its lock time
  task automatic resume();
    if (lost) stable_since = $realtime;
    stop_req = 1'b0;
    lost     = 1'b0;
    ->control_change;
  endtask

  // CONFIGURATION WATCH
  initial begin
    shp_pkg::pll_cfg_t last_cfg;
    logic              last_en;
    last_cfg = cfg_i;
    last_en  = en_i;
    forever begin
      @(en_i or cfg_i);
      // A reset sets enable and configuration in one time step, in either order
      #1ps;
      stable_since = $realtime;
      if (en_i !== 1'b1) lost = 1'b0;
      if (cfg_i !== last_cfg && last_en === 1'b1 && en_i === 1'b1) begin
        cfg_change_errors++;
        $error("PLL%0d: configuration changed while enabled (%0d/%0d/%0d)", Index, cfg_i.refdiv,
               cfg_i.fbdiv, cfg_i.postdiv);
      end
      if (en_i === 1'b1 && last_en !== 1'b1 && !cfg_legal(cfg_i)) begin
        $error("PLL%0d: enabled with an illegal configuration", Index);
      end
      last_cfg = cfg_i;
      last_en  = en_i;
    end
  end

  // LOCK DETECT
  initial lock_o = 1'b0;

  always @(posedge ref_clk_i or negedge en_i) begin
    if (en_i !== 1'b1 || lost || !cfg_legal(cfg_i)) begin
      lock_o <= 1'b0;
    end else if ($realtime - stable_since < lock_time_ns()) begin
      lock_o <= 1'b0;
    end else if (!lock_o && $realtime - stable_since >= lock_time_ns()) begin
      lock_o <= 1'b1;
      lock_count++;
      lock_time = $realtime;
    end
  end

  initial
    forever begin
      @(lock_o);
      ->control_change;
    end

  function automatic bit holding();
    if ((en_i !== 1'b1 || lost || !cfg_legal(cfg_i)) && clk_o == 1'b0) return 1'b1;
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
      if (holding()) begin
        @(en_i or cfg_i or control_change);
        restart = 1'b1;
      end else begin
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
