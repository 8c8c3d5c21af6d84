// Four-phase request/acknowledge crossing with held request and response data.
`include "shp_assert.svh"

module shp_cdc_handshake #(
  parameter int unsigned ReqWidth = 1,
  parameter int unsigned RspWidth = 1
) (
  // SOURCE SIDE
  input  logic                src_clk_i,
  input  logic                src_rst_ni,
  input  logic                src_valid_i,  // held with src_data_i until src_done_o
  input  logic [ReqWidth-1:0] src_data_i,
  output logic                src_done_o,   // one cycle, src_rsp_o valid
  output logic [RspWidth-1:0] src_rsp_o,
  // DESTINATION SIDE
  input  logic                dst_clk_i,
  input  logic                dst_rst_ni,
  output logic                dst_valid_o,  // held until dst_ready_i
  output logic [ReqWidth-1:0] dst_data_o,
  input  logic                dst_ready_i,  // one cycle, dst_rsp_i valid
  input  logic [RspWidth-1:0] dst_rsp_i
);

  typedef enum logic [1:0] {
    SrcIdle,
    SrcReq,
    SrcWaitAckLow
  } src_state_e;

  src_state_e        src_state_q;
  logic              src_req_q;
  logic [ReqWidth-1:0] src_data_q;
  logic              src_ack;

  logic              dst_req;
  logic              dst_ack_q;
  logic              dst_busy_q;
  logic [RspWidth-1:0] dst_rsp_q;

  // SOURCE
  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_state_q <= SrcIdle;
      src_req_q   <= 1'b0;
      src_data_q  <= '0;
    end else begin
      case (src_state_q)
        SrcIdle: begin
          if (src_valid_i && !src_ack) begin
            src_req_q   <= 1'b1;
            src_data_q  <= src_data_i;
            src_state_q <= SrcReq;
          end
        end
        SrcReq: begin
          if (src_ack) begin
            src_req_q   <= 1'b0;
            src_state_q <= SrcWaitAckLow;
          end
        end
        default: begin
          if (!src_ack) begin
            src_state_q <= SrcIdle;
          end
        end
      endcase
    end
  end

  shp_sync_2ff u_sync_ack (
    .clk_i  (src_clk_i),
    .rst_ni (src_rst_ni),
    .d_i    (dst_ack_q),
    .q_o    (src_ack)
  );

  // The response is stable from the acknowledge until the request drops.
  assign src_done_o = (src_state_q == SrcReq) && src_ack;
  assign src_rsp_o  = dst_rsp_q;

  // DESTINATION
  // The request also reads 0 while the source reset is asserted. In silicon that reset already
  // holds src_req_q at 0, but a simulation that starts the reset at 0 keeps the flop's start value
  // until the source clock runs, and that clock can itself wait for this crossing (SYS's target).
  logic src_req_out;

  assign src_req_out = src_req_q & src_rst_ni;

  shp_sync_2ff u_sync_req (
    .clk_i  (dst_clk_i),
    .rst_ni (dst_rst_ni),
    .d_i    (src_req_out),
    .q_o    (dst_req)
  );

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_ack_q  <= 1'b0;
      dst_busy_q <= 1'b0;
      dst_rsp_q  <= '0;
    end else begin
      if (dst_req && !dst_ack_q && !dst_busy_q) begin
        dst_busy_q <= 1'b1;
      end
      if (dst_busy_q && dst_ready_i) begin
        dst_busy_q <= 1'b0;
        dst_ack_q  <= 1'b1;
        dst_rsp_q  <= dst_rsp_i;
      end
      if (!dst_req && dst_ack_q) begin
        dst_ack_q <= 1'b0;
      end
    end
  end

  assign dst_valid_o = dst_busy_q;
  assign dst_data_o  = src_data_q;

  `SHP_ASSERT_DOMAIN(src_clk_i, src_rst_ni)
  `SHP_ASSERT_DOMAIN(dst_clk_i, dst_rst_ni)
  `SHP_ASSERT(SrcDataHeld_A, (src_state_q == SrcReq) && ($past(src_state_q) == SrcReq) |-> $stable(src_data_q),
              src_clk_i, src_rst_ni)
  `SHP_ASSERT(DstReadyOnlyWhenValid_A, dst_ready_i |-> dst_busy_q, dst_clk_i, dst_rst_ni)

endmodule
