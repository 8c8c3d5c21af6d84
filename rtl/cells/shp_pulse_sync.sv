// Toggle-based pulse synchronizer between two clock domains.
`include "shp_assert.svh"

module shp_pulse_sync (
  input  logic src_clk_i,
  input  logic src_rst_ni,
  input  logic src_pulse_i,
  output logic src_busy_o,
  input  logic dst_clk_i,
  input  logic dst_rst_ni,
  output logic dst_pulse_o
);

  logic src_toggle_q;
  logic dst_toggle;
  logic dst_toggle_q;
  logic src_echo;

  // SOURCE TOGGLE
  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_toggle_q <= 1'b0;
    end else if (src_pulse_i) begin
      src_toggle_q <= ~src_toggle_q;
    end
  end

  shp_sync_2ff u_sync_dst (
    .clk_i  (dst_clk_i),
    .rst_ni (dst_rst_ni),
    .d_i    (src_toggle_q),
    .q_o    (dst_toggle)
  );

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_toggle_q <= 1'b0;
    end else begin
      dst_toggle_q <= dst_toggle;
    end
  end

  assign dst_pulse_o = dst_toggle ^ dst_toggle_q;

  // BUSY UNTIL THE TOGGLE HAS ARRIVED
  shp_sync_2ff u_sync_echo (
    .clk_i  (src_clk_i),
    .rst_ni (src_rst_ni),
    .d_i    (dst_toggle_q),
    .q_o    (src_echo)
  );

  assign src_busy_o = src_toggle_q ^ src_echo;

  `SHP_ASSERT_DOMAIN(src_clk_i, src_rst_ni)
  // A pulse while the previous one is in flight would be lost.
  `SHP_ASSERT(PulseNotWhileBusy_A, !(src_pulse_i && src_busy_o), src_clk_i, src_rst_ni)

endmodule
