// Behavioural droop detector of one cluster, comparing its local supply with the threshold code.
`timescale 1ns / 1ps

module shp_tb_droop_model #(
    parameter int Index = 0
) (
  input  logic [7:0] rail_code_i,   // COMPUTE regulator port
  input  logic       rail_req_i,
  input  logic       rail_ack_i,
  input  int         ramp_ns_i,     // settle time of the regulator model
  input  logic       en_i,
  input  logic [7:0] thresh_i,
  input  logic       iso_en_i,
  output logic       droop_o,
  output real        supply_mv_o
);

  localparam real STEP_NS = 0.5;

  typedef struct {
    realtime at;
    real     mv;
  } point_t;

  // SETTINGS
  real     detect_ns = 1.0;   // comparator to output
  real     slew_ns = -1.0;    // rail ramp time, or -1 to follow the regulator's settle

  // STATE
  real     rail_mv = 400.0;
  real     ramp_from_mv;
  real     ramp_to_mv;
  realtime ramp_start;
  realtime ramp_length;
  bit      ramping = 1'b0;
  point_t  load[$];           // load droop in mV, linear between points
  real     load_mv = 0.0;
  logic    below = 1'b0;
  logic    compare_q = 1'b0;
  logic    forced = 1'b0;
  bit      stuck = 1'b0;
  int      chatter_left = 0;
  real     skew_ns = 0.0;     // width of the pulse at the next threshold move, 0 for none
  real     skew_width;
  logic    skew = 1'b0;
  event    wake;

  // RESULTS
  int unsigned rises = 0;
  int unsigned compare_rises = 0;
  real         lowest_mv = 1.0e6;
  realtime     last_rise = -1.0;
  int unsigned skew_pulses = 0;
  realtime     skew_move = -1.0;    // threshold move of the last skew pulse

  function automatic real code_mv(logic [7:0] code);
    return 400.0 + 5.0 * real'(code);
  endfunction

  initial begin
    droop_o     = 1'b0;
    supply_mv_o = rail_mv;
  end

  // RAIL WAVEFORM
  // A regulator step moves the rail linearly from its present level to the new code and arrives
  // with the acknowledge
  always @(posedge rail_req_i) begin
    ramp_from_mv = rail_mv;
    ramp_to_mv   = code_mv(rail_code_i);
    ramp_start   = $realtime;
    ramp_length  = (slew_ns >= 0.0 ? slew_ns : real'(ramp_ns_i)) * 1ns;
    ramping      = 1'b1;
    ->wake;
  end

  always @(posedge rail_ack_i) begin
    if (rail_req_i === 1'b1) begin
      ramping = 1'b0;
      rail_mv = code_mv(rail_code_i);
      ->wake;
    end
  end

  // A step withdrawn without an acknowledge leaves the rail where the ramp had taken it
  always @(negedge rail_req_i) begin
    if (ramping) begin
      ramping = 1'b0;
      ->wake;
    end
  end

  always @(en_i or thresh_i or iso_en_i) ->wake;

  function automatic void evaluate();
    realtime now;
    real     supply;
    now = $realtime;
    if (ramping) begin
      if (ramp_length <= 0 || now >= ramp_start + ramp_length) rail_mv = ramp_to_mv;
      else rail_mv = ramp_from_mv + (ramp_to_mv - ramp_from_mv) * (now - ramp_start) / ramp_length;
    end
    while (load.size() > 1 && load[1].at <= now) void'(load.pop_front());
    if (load.size() == 1 && load[0].at <= now) begin
      load_mv = load[0].mv;
      void'(load.pop_front());
    end else if (load.size() > 1 && load[0].at <= now) begin
      load_mv = load[0].mv + (load[1].mv - load[0].mv) * (now - load[0].at) / (load[1].at - load[0].at);
    end
    supply      = rail_mv - load_mv;
    supply_mv_o = supply;
    if (supply < lowest_mv) lowest_mv = supply;
    below = en_i === 1'b1 && supply < code_mv(thresh_i);
  endfunction

  // A ramp is followed step by step only while the detector is enabled, so the other tests pay
  // nothing for it; the ack or the enable brings the supply up to date.
  initial begin
    forever begin
      evaluate();
      if ((ramping && en_i === 1'b1) || load.size() > 0) #(STEP_NS * 1ns);
      else @(wake);
    end
  end

  // COMPARATOR DELAY
  always @(below) compare_q <= #(detect_ns * 1ns) below;

  always @(posedge compare_q) compare_rises++;

  // THRESHOLD SKEW
  // The threshold bits reach the comparator at different times, so a moving code can read
  // above the supply for a moment. An armed model pulses its output once at the next move.
  always @(thresh_i) begin
    if (skew_ns > 0.0 && en_i === 1'b1 && !$isunknown(thresh_i)) begin
      skew_width = skew_ns;
      skew_ns    = 0.0;
      skew_move  = $realtime;
      skew_pulses++;
      #(detect_ns * 1ns);
      skew = 1'b1;
      #(skew_width * 1ns);
      skew = 1'b0;
    end
  end

  // OUTPUT
  // The isolation clamp holds the output at 0 while the cluster is off
  always_comb droop_o = iso_en_i === 1'b0 && (compare_q === 1'b1 || forced || stuck || skew === 1'b1);

  always @(posedge droop_o) begin
    rises++;
    last_rise = $realtime;
  end

  // LOAD STEPS
  // A load step pulls the supply down over fall_ns, holds, recovers over rise_ns and then rings
  // around the rail with the given first swing, halved at every half period
  function automatic void load_step(real depth_mv, real fall_ns, real hold_ns, real rise_ns,
                                    real ring_mv = 0.0, real ring_ns = 10.0, int rings = 0);
    realtime at;
    real     swing;
    at = $realtime;
    load.delete();
    load.push_back('{at, load_mv});
    at += fall_ns * 1ns;
    load.push_back('{at, depth_mv});
    at += hold_ns * 1ns;
    load.push_back('{at, depth_mv});
    at += rise_ns * 1ns;
    load.push_back('{at, 0.0});
    swing = -ring_mv;
    for (int k = 0; k < rings; k++) begin
      at += ring_ns * 1ns;
      load.push_back('{at, swing});
      swing = -swing / 2.0;
    end
    if (rings > 0) begin
      at += ring_ns * 1ns;
      load.push_back('{at, 0.0});
    end
    ->wake;
  endfunction

  function automatic bit load_busy();
    return load.size() > 0;
  endfunction

  // DETECTOR FAULTS
  // These drive the output directly, past the comparator and its enable
  task automatic pulse(real width_ns);
    forced = 1'b1;
    #(width_ns * 1ns);
    forced = 1'b0;
  endtask

  task automatic chatter(real high_ns, real low_ns, int count);
    chatter_left = count;
    while (chatter_left > 0) begin
      forced = 1'b1;
      #(high_ns * 1ns);
      forced = 1'b0;
      #(low_ns * 1ns);
      chatter_left--;
    end
  endtask

  function automatic void skew_at_next_move(real width_ns);
    skew_ns = width_ns;
  endfunction

  function automatic void set_level(bit level);
    forced = level;
  endfunction

  function automatic void stick(bit on);
    stuck = on;
  endfunction

  function automatic void set_detect_ns(real value);
    detect_ns = value;
  endfunction

  function automatic void set_slew_ns(real value);
    slew_ns = value;
  endfunction

endmodule
