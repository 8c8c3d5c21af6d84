// Behavioral P-Channel device for the shp_lpi unit testbench.
`timescale 1ns / 1ps

module shp_lpi_pdev
  import shp_pkg::*;
(
    input  logic    clk_i,
    input  logic    rst_ni,
    input  int      mode_i,          // 0 accept, 1 deny, 2 stall
    input  int      deny_limit_i,    // denies before an accept, negative for ever
    input  logic    preq_i,
    input  pstate_e pstate_i,
    output logic    paccept_o,
    output logic    pdeny_o,
    output pstate_e state_o,         // state the device is in
    output int      deny_count_o,
    output int      accept_count_o,
    output int      violations_o
);

  localparam int Delay = 2;

  logic    preq_meta;
  logic    preq_sync;
  int      wait_count;
  int      deny_run = 0;
  bit      do_deny;

  initial begin
    deny_count_o   = 0;
    accept_count_o = 0;
    violations_o   = 0;
  end

  assign do_deny = (mode_i == 1) && ((deny_limit_i < 0) || (deny_run < deny_limit_i));

  // The device takes PSTATE as its state while it is held in reset.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      preq_meta  <= 1'b0;
      preq_sync  <= 1'b0;
      paccept_o  <= 1'b0;
      pdeny_o    <= 1'b0;
      wait_count <= 0;
      state_o    <= pstate_i;
    end else begin
      preq_meta <= preq_i;
      preq_sync <= preq_meta;
      if (preq_sync && !paccept_o && !pdeny_o) begin
        // P_REQUEST
        if (wait_count < Delay) begin
          wait_count <= wait_count + 1;
        end else if (do_deny) begin
          pdeny_o      <= 1'b1;
          wait_count   <= 0;
          deny_count_o <= deny_count_o + 1;
          deny_run     <= deny_run + 1;
        end else if (mode_i != 2) begin
          paccept_o      <= 1'b1;
          state_o        <= pstate_i;
          wait_count     <= 0;
          accept_count_o <= accept_count_o + 1;
          deny_run       <= 0;
        end
      end else if (!preq_sync && (paccept_o || pdeny_o)) begin
        // P_COMPLETE or P_CONTINUE
        if (wait_count < Delay) begin
          wait_count <= wait_count + 1;
        end else begin
          paccept_o  <= 1'b0;
          pdeny_o    <= 1'b0;
          wait_count <= 0;
        end
      end else begin
        wait_count <= 0;
      end
    end
  end

  // PROTOCOL SEEN FROM THE DEVICE
  logic    preq_q;
  pstate_e pstate_q;
  logic    answer_q;

  always @(posedge clk_i) begin
    preq_q   <= preq_i;
    pstate_q <= pstate_i;
    answer_q <= paccept_o || pdeny_o;
    if (rst_ni) begin
      if ($isunknown({preq_i, pstate_i})) begin
        violations_o <= violations_o + 1;
        $error("%m: PREQ or PSTATE unknown");
      end
      if (pstate_i != pstate_q && (preq_q || answer_q)) begin
        violations_o <= violations_o + 1;
        $error("%m: PSTATE changed outside P_STABLE");
      end
      if (preq_i && !preq_q && answer_q) begin
        violations_o <= violations_o + 1;
        $error("%m: PREQ rose before PACCEPT or PDENY fell");
      end
      if (!preq_i && preq_q && !paccept_o && !pdeny_o) begin
        violations_o <= violations_o + 1;
        $error("%m: PREQ fell without PACCEPT or PDENY");
      end
      if (!(pstate_i inside {PST_OFF, PST_RET, PST_ON})) begin
        violations_o <= violations_o + 1;
        $error("%m: PSTATE %h is not a cluster state", pstate_i);
      end
    end
  end

endmodule
