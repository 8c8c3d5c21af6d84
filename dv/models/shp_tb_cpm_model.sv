// Behavioural critical-path monitor answering a four-phase request with a held margin code.
`timescale 1ns / 1ps

module shp_tb_cpm_model #(
    parameter int Index = 0
) (
  input  logic       clk_i,       // rail PLL ahead of every slice divider and gate
  input  logic       powered_i,   // main switch ack of the monitor's domain
  input  logic       iso_en_i,
  input  logic       req_i,
  input  logic [7:0] margin_i,    // silicon model's code at this moment
  input  logic       hang_i,      // never answer
  input  logic       forced_i,    // answer forced_code_i instead of the silicon model
  input  logic [7:0] forced_code_i,
  input  int unsigned delay_min_i,  // monitor clock cycles from the synchronized request
  input  int unsigned delay_max_i,
  output logic       ack_o,
  output logic [7:0] code_o
);

  // STATE
  logic        req_meta;
  logic        req_sync;
  logic        ack_q;
  logic  [7:0] code_q;
  bit          waiting = 1'b0;
  int unsigned wait_left = 0;
  int unsigned answers = 0;
  logic  [7:0] last_code = '0;

  initial begin
    req_meta = 1'b0;
    req_sync = 1'b0;
    ack_q    = 1'b0;
    code_q   = '0;
  end

  // HANDSHAKE
  // The monitor loses its state with its domain's power
  always @(posedge clk_i or negedge powered_i) begin
    if (powered_i !== 1'b1) begin
      req_meta  <= 1'b0;
      req_sync  <= 1'b0;
      ack_q     <= 1'b0;
      waiting   <= 1'b0;
      wait_left <= 0;
    end else begin
      req_meta <= req_i;
      req_sync <= req_meta;
      if (ack_q) begin
        if (!req_sync) ack_q <= 1'b0;
      end else if (req_sync && !waiting) begin
        waiting   <= 1'b1;
        wait_left <= $urandom_range(delay_max_i, delay_min_i);
      end else if (waiting && !req_sync) begin
        waiting <= 1'b0;
      end else if (waiting && !hang_i) begin
        if (wait_left == 0) begin
          waiting   <= 1'b0;
          ack_q     <= 1'b1;
          code_q    <= forced_i ? forced_code_i : margin_i;
          last_code <= forced_i ? forced_code_i : margin_i;
          answers   <= answers + 1;
        end else begin
          wait_left <= wait_left - 1;
        end
      end
    end
  end

  // ISOLATION CLAMP
  assign ack_o  = ack_q & powered_i & ~iso_en_i;
  assign code_o = (powered_i & ~iso_en_i) ? code_q : '0;

endmodule
