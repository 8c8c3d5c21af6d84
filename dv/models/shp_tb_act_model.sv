// Behavioural activity counter of one cluster, answering a four-phase request with the held count of its window.
`timescale 1ns / 1ps

module shp_tb_act_model
  import shp_pkg::*;
#(
    parameter int Index = 0
) (
  input  logic                 clk_i,       // CLn_CORE after the slice gate
  input  logic                 rst_ni,      // CLn_CORE reset as the cluster sees it
  input  logic                 powered_i,   // main switch ack of the cluster
  input  logic                 iso_en_i,
  input  logic                 req_i,
  output logic                 ack_o,
  output logic [ACT_CNT_W-1:0] cnt_o
);

  localparam longint unsigned SATURATED = (64'd1 << ACT_CNT_W) - 1;
  localparam int unsigned     MAX_UNITS = 16;

  typedef enum int {
    PROFILE_STEADY,
    PROFILE_RAMP,
    PROFILE_BURST
  } profile_e;

  // PROFILE
  // Steady adds units on every edge; a step is a steady profile changed by the test. A ramp
  // moves from units to ramp_to by one every ramp_edges edges; a burst adds units for
  // burst_on edges, then burst_low for burst_off edges.
  profile_e    profile = PROFILE_STEADY;
  int unsigned units = 0;
  int unsigned ramp_to = 0;
  int unsigned ramp_edges = 1;
  int unsigned burst_on = 1;
  int unsigned burst_off = 1;
  int unsigned burst_low = 0;

  // ANSWER
  int unsigned delay_min = 2;   // cluster clock cycles from the synchronized request
  int unsigned delay_max = 6;
  bit          hang = 1'b0;     // never answer

  // STATE
  logic                 req_meta;
  logic                 req_sync;
  logic                 req_seen;
  logic                 ack_q;
  logic [ACT_CNT_W-1:0] held_q;
  longint unsigned      count = 0;
  int unsigned          now_units = 0;
  int unsigned          phase_edges = 0;
  bit                   waiting = 1'b0;
  int unsigned          wait_left = 0;

  // RESULTS
  int unsigned          answers = 0;
  int unsigned          windows = 0;
  longint unsigned      edges = 0;
  longint unsigned      window_edges = 0;
  longint unsigned      last_window_edges = 0;
  logic [ACT_CNT_W-1:0] last_count = '0;
  realtime              last_close = -1.0;
  int unsigned          overlong = 0;   // units asked above the per-edge limit

  initial begin
    req_meta = 1'b0;
    req_sync = 1'b0;
    req_seen = 1'b0;
    ack_q    = 1'b0;
    held_q   = '0;
  end

  // PROFILE CONTROL
  function automatic void steady(int unsigned per_edge);
    profile   = PROFILE_STEADY;
    units     = per_edge;
    now_units = per_edge;
  endfunction

  function automatic void ramp(int unsigned from_units, int unsigned to_units, int unsigned edges_per_unit);
    profile     = PROFILE_RAMP;
    units       = from_units;
    ramp_to     = to_units;
    ramp_edges  = edges_per_unit == 0 ? 1 : edges_per_unit;
    now_units   = from_units;
    phase_edges = 0;
  endfunction

  function automatic void burst(int unsigned high_units, int unsigned on_edges, int unsigned low_units,
                                int unsigned off_edges);
    profile     = PROFILE_BURST;
    units       = high_units;
    burst_low   = low_units;
    burst_on    = on_edges == 0 ? 1 : on_edges;
    burst_off   = off_edges == 0 ? 1 : off_edges;
    now_units   = high_units;
    phase_edges = 0;
  endfunction

  function automatic void set_delay(int unsigned min_cycles, int unsigned max_cycles);
    delay_min = min_cycles;
    delay_max = max_cycles < min_cycles ? min_cycles : max_cycles;
  endfunction

  function automatic void set_hang(bit on);
    hang = on;
  endfunction

  // Units of the next edge
  function automatic int unsigned next_units();
    int unsigned value;
    value = now_units;
    phase_edges++;
    case (profile)
      PROFILE_RAMP: begin
        if (phase_edges >= ramp_edges) begin
          phase_edges = 0;
          if (now_units < ramp_to) now_units++;
          else if (now_units > ramp_to) now_units--;
        end
      end
      PROFILE_BURST: begin
        if (now_units == units && phase_edges >= burst_on) begin
          phase_edges = 0;
          now_units   = burst_low;
        end else if (now_units != units && phase_edges >= burst_off) begin
          phase_edges = 0;
          now_units   = units;
        end
      end
      default: now_units = units;
    endcase
    if (value > MAX_UNITS) begin
      overlong++;
      value = MAX_UNITS;
    end
    return value;
  endfunction

  // WINDOW AND HANDSHAKE
  // The window closes at the edge that sees the synchronized request rise; that edge's units
  // go to the next window. The cluster loses its count with its reset and its power.
  always @(posedge clk_i or negedge rst_ni or negedge powered_i) begin
    if (rst_ni !== 1'b1 || powered_i !== 1'b1) begin
      req_meta     <= 1'b0;
      req_sync     <= 1'b0;
      req_seen     <= 1'b0;
      ack_q        <= 1'b0;
      waiting      <= 1'b0;
      wait_left    <= 0;
      count         = 0;
      window_edges  = 0;
    end else begin
      int unsigned add;
      add = next_units();
      edges++;
      req_meta <= req_i;
      req_sync <= req_meta;
      req_seen <= req_sync;
      if (req_sync === 1'b1 && req_seen !== 1'b1) begin
        held_q            <= ACT_CNT_W'(count > SATURATED ? SATURATED : count);
        last_count        <= ACT_CNT_W'(count > SATURATED ? SATURATED : count);
        last_window_edges  = window_edges;
        last_close         = $realtime;
        windows++;
        count         = add;
        window_edges  = 1;
        waiting      <= 1'b1;
        wait_left    <= $urandom_range(delay_max, delay_min);
      end else begin
        count        += add;
        window_edges++;
      end
      if (ack_q) begin
        if (req_sync !== 1'b1) ack_q <= 1'b0;
      end else if (waiting && req_sync !== 1'b1) begin
        waiting <= 1'b0;
      end else if (waiting && !hang && !(req_sync === 1'b1 && req_seen !== 1'b1)) begin
        if (wait_left == 0) begin
          waiting <= 1'b0;
          ack_q   <= 1'b1;
          answers <= answers + 1;
        end else begin
          wait_left <= wait_left - 1;
        end
      end
    end
  end

  // ISOLATION CLAMP
  assign ack_o = ack_q & powered_i & ~iso_en_i;
  assign cnt_o = (powered_i & ~iso_en_i) ? held_q : '0;

endmodule
