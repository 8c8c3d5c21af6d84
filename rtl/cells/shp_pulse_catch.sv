// Asynchronous capture of a request pin, held until seen in the clock domain.
`include "shp_assert.svh"

module shp_pulse_catch (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic req_i,   // asynchronous, any width
    output logic seen_o   // synchronized level, one rise per capture
);

  logic held_q;
  logic held_sync;
  logic clear_q;

  // The pin sets the catch flop asynchronously. It is cleared in clk_i once
  // the synchronized copy has been high for a cycle and the pin is low, so a
  // pin held high counts once. The clear starts at 1 under rst_ni, which
  // also empties the flop during reset.
  always_ff @(posedge clk_i or posedge req_i) begin
    if (req_i) begin
      held_q <= 1'b1;
    end else if (clear_q) begin
      held_q <= 1'b0;
    end
  end

  shp_sync_2ff u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (held_q),
      .q_o   (held_sync)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= 1'b1;
    end else begin
      clear_q <= held_sync;
    end
  end

  assign seen_o = held_sync;

  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_ASSERT_KNOWN(SeenKnown_A, seen_o, clk_i, rst_ni)

endmodule
