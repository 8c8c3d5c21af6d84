// Wake sources of the system mode FSM and their sticky cause bits.
`include "shp_assert.svh"

module shp_aon_wake
  import shp_pkg::*;
(
    input  logic                        clk_i,          // ref_clk
    input  logic                        rst_ni,
    input  logic                        wake_pin_i,     // async
    input  logic                        host_wake_i,    // async
    input  logic                        timer_evt_i,    // AON_TIMER reached 0
    input  dom_vec_t                    device_i,       // lpi_wake_i, sys_clk level
    input  dom_vec_t                    device_mask_i,
    input  logic     [WAKE_SRC_NUM-1:0] enable_i,
    input  logic                        record_i,       // FSM outside ACTIVE
    input  logic     [WAKE_SRC_NUM-1:0] cause_clr_i,    // W1C write of WAKE_CAUSE
    output logic                        wake_o,         // a counted event this cycle
    output logic     [WAKE_SRC_NUM-1:0] cause_o
);

  // SYNCHRONIZERS
  logic     [1:0] pins;
  logic     [1:0] pins_q;
  dom_vec_t       device;

  shp_sync_2ff #(
      .Width(2)
  ) u_pin_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   ({host_wake_i, wake_pin_i}),
      .q_o   (pins)
  );

  shp_sync_2ff #(
      .Width(NUM_DOMAINS)
  ) u_device_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (device_i),
      .q_o   (device)
  );

  // EVENTS
  // The edge flops start high, so a pin that is already high after reset is not an edge.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pins_q <= 2'b11;
    end else begin
      pins_q <= pins;
    end
  end

  logic [WAKE_SRC_NUM-1:0] raw;
  logic [WAKE_SRC_NUM-1:0] counted;

  always_comb begin
    raw                  = '0;
    raw[WAKE_SRC_PIN]    = pins[0] && !pins_q[0];
    raw[WAKE_SRC_HOST]   = pins[1] && !pins_q[1];
    raw[WAKE_SRC_TIMER]  = timer_evt_i;
    raw[WAKE_SRC_DEVICE] = |(device & device_mask_i);
    counted              = raw & enable_i;
  end

  assign wake_o = |counted;

  // STICKY CAUSE
  logic [WAKE_SRC_NUM-1:0] cause_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cause_q <= '0;
    end else begin
      cause_q <= (cause_q & ~cause_clr_i) | (record_i ? counted : '0);
    end
  end

  assign cause_o = cause_q;

  // ASSERTIONS
  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_ASSERT(CauseOnlyWhenRecording_A, !record_i |=> (cause_o & ~$past(cause_o)) == '0, clk_i,
              rst_ni)
  `SHP_ASSERT(CountedOnlyEnabled_A, (counted & ~enable_i) == '0, clk_i, rst_ni)

endmodule
