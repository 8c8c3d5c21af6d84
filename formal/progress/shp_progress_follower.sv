// Formal model: an output that follows its input within 1 to 4 cycles.
module shp_progress_follower #(
    parameter logic ResetValue = 1'b0
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic move_i,
    input  logic d_i,
    output logic q_o
);

  localparam int unsigned MaxWait = 3;

  logic       q_q;
  logic [1:0] wait_q;

  // The answer comes early on move_i and at the latest on the fourth cycle.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      q_q    <= ResetValue;
      wait_q <= '0;
    end else if (q_q == d_i) begin
      wait_q <= '0;
    end else if (move_i || wait_q == 2'(MaxWait)) begin
      q_q    <= d_i;
      wait_q <= '0;
    end else begin
      wait_q <= wait_q + 2'd1;
    end
  end

  assign q_o = q_q;

endmodule
