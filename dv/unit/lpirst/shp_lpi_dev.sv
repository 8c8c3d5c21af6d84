// Behavioral Q-Channel device for the shp_lpi unit testbench.
`timescale 1ns / 1ps

module shp_lpi_dev (
    input  logic clk_i,
    input  logic rst_ni,
    input  int   mode_i,          // 0 accept, 1 deny, 2 stall
    input  int   deny_limit_i,    // denies before an accept, negative for ever
    input  logic qreqn_i,
    output logic qacceptn_o,
    output logic qdeny_o,
    output int   deny_count_o,
    output int   accept_count_o,
    output int   violations_o
);

  localparam int Delay = 2;

  int wait_count;
  int deny_run = 0;
  bit do_deny;

  initial begin
    deny_count_o   = 0;
    accept_count_o = 0;
    violations_o   = 0;
  end

  assign do_deny = (mode_i == 1) && ((deny_limit_i < 0) || (deny_run < deny_limit_i));

  // The device reset puts it in Q_STOPPED: QACCEPTn low, QDENY low.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qacceptn_o <= 1'b0;
      qdeny_o    <= 1'b0;
      wait_count <= 0;
    end else begin
      if (qacceptn_o && !qdeny_o && !qreqn_i) begin
        // Q_REQUEST
        if (wait_count < Delay) begin
          wait_count <= wait_count + 1;
        end else if (do_deny) begin
          qdeny_o      <= 1'b1;
          wait_count   <= 0;
          deny_count_o <= deny_count_o + 1;
          deny_run     <= deny_run + 1;
        end else if (mode_i != 2) begin
          qacceptn_o     <= 1'b0;
          wait_count     <= 0;
          accept_count_o <= accept_count_o + 1;
          deny_run       <= 0;
        end
      end else if (!qacceptn_o && qreqn_i) begin
        // Q_EXIT
        if (wait_count < Delay) begin
          wait_count <= wait_count + 1;
        end else begin
          qacceptn_o <= 1'b1;
          wait_count <= 0;
        end
      end else if (qdeny_o && qreqn_i) begin
        // Q_CONTINUE
        if (wait_count < Delay) begin
          wait_count <= wait_count + 1;
        end else begin
          qdeny_o    <= 1'b0;
          wait_count <= 0;
        end
      end else begin
        wait_count <= 0;
      end
    end
  end

  // PROTOCOL SEEN FROM THE DEVICE
  logic qreqn_q;

  always @(posedge clk_i) begin
    qreqn_q <= qreqn_i;
    if (rst_ni && $isunknown(qreqn_i)) begin
      violations_o <= violations_o + 1;
      $error("%m: QREQn unknown");
    end
    if (rst_ni && qreqn_i && !qreqn_q && qacceptn_o && !qdeny_o) begin
      violations_o <= violations_o + 1;
      $error("%m: QREQn rose in Q_REQUEST without accept or deny");
    end
  end

endmodule
