// Behavioural voltage regulator on a four-phase request and acknowledge.
`timescale 1ns / 1ps

module shp_tb_vreg_model #(
    parameter int Index = 0
) (
  input  logic [7:0] code_i,
  input  logic       req_i,
  output logic       ack_o,
  output logic [7:0] level_o  // code of the present output voltage
);

  localparam int RELEASE_NS = 5;

  // STATE
  int            settle_ns = 500;
  bit            no_ack = 1'b0;
  logic    [7:0] applied_code;  // voltage the rail has settled at
  realtime       ack_time;
  int            ack_count = 0;
  int            protocol_errors = 0;
  bit            fail_armed = 1'b0;
  int            fail_after_ns = 0;
  int            failed_steps = 0;
  logic    [7:0] failed_code;  // code of the step in which the model went dead

  task automatic set_settle_ns(int value);
    settle_ns = value;
  endtask

  task automatic set_no_ack(bit value);
    no_ack = value;
  endtask

  // The model goes dead part of the way into the next step and stays dead until set_no_ack(0)
  task automatic fail_next_step(int after_ns);
    fail_after_ns = after_ns < settle_ns ? after_ns : settle_ns / 2;
    fail_armed    = 1'b1;
  endtask

  initial begin
    ack_o        = 1'b0;
    applied_code = '0;
    level_o      = '0;
  end

  // OUTPUT LEVEL
  // While a step is in flight the output may sit anywhere between the two codes, so the lower
  // one is reported until an acknowledge. A step withdrawn without one keeps the lower code.
  always @(posedge req_i) begin
    if (code_i < level_o) level_o = code_i;
  end

  // HANDSHAKE
  // Every request starts a settle timer of its own and carries a number, so a timer of a
  // withdrawn request cannot answer the request that follows it
  int unsigned request_seq = 0;

  always @(posedge req_i) begin
    request_seq++;
    if (ack_o) begin
      protocol_errors++;
      $error("VREG%0d: request raised before the previous acknowledge fell", Index);
    end
    if (!no_ack) begin
      fork
        settle(request_seq);
      join_none
    end
    if (fail_armed) begin
      fail_armed  = 1'b0;
      failed_code = code_i;
      fork
        go_dead(request_seq);
      join_none
    end
  end

  task automatic go_dead(int unsigned seq);
    #(fail_after_ns);
    if (seq == request_seq && !ack_o) begin
      no_ack = 1'b1;
      failed_steps++;
    end
  endtask

  task automatic settle(int unsigned seq);
    #(settle_ns);
    if (req_i === 1'b1 && !no_ack && seq == request_seq) begin
      applied_code = code_i;
      level_o      = code_i;
      ack_o        = 1'b1;
      ack_time     = $realtime;
      ack_count++;
    end
  endtask

  always @(negedge req_i) begin
    if (ack_o) begin
      #(RELEASE_NS);
      if (req_i === 1'b0) ack_o = 1'b0;
    end
  end

  initial
    forever begin
      @(code_i);
      if (req_i === 1'b1) begin
        protocol_errors++;
        $error("VREG%0d: code changed to 'h%0h while the request is high", Index, code_i);
      end
    end

endmodule
