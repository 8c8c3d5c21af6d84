// Boot sequence of the always-on controller: OTP load, RO setup, core release and boot requests.
`include "shp_assert.svh"

module shp_aon_boot
  import shp_pkg::*;
(
    input logic clk_i,  // ref_clk
    input logic rst_ni,

    // OTP READ PORT
    output logic                  otp_req_o,
    output logic [OTP_ADDR_W-1:0] otp_addr_o,
    input  logic                  otp_ack_i,
    input  logic [          31:0] otp_rdata_i,
    input  logic                  otp_err_i,

    // RING OSCILLATOR
    output logic                 ro_apply_o,        // one cycle, ro_trim_o and ro_div_o valid
    output logic [RO_TRIM_W-1:0] ro_trim_o,
    output logic [ RO_DIV_W-1:0] ro_div_o,
    input  logic                 ro_div_reloaded_i,

    // RESET CONTROL
    output logic boot_release_o,
    input  logic cold_rst_i,
    input  logic mgmt_released_i,

    // POWER REQUEST, held until answered
    output logic    req_valid_o,
    output pd_req_t req_o,
    input  logic    req_done_i,
    input  logic    req_accepted_i,

    // STATUS
    output logic     [7:0] otp_stat_o,
    output dom_vec_t       otp_list_o,
    output logic           boot_done_o
);

  localparam int unsigned OTP_TIMEOUT = 64;
  localparam int unsigned RELOAD_WAIT = 16;
  localparam int unsigned COUNT_W = 6;
  localparam int unsigned TRIM_LSB = 0;
  localparam int unsigned BOOT_DIV_LSB = 8;
  localparam logic [RO_DIV_W-1:0] DIV_MIN = 7'd4;
  localparam logic [RO_DIV_W-1:0] DIV_MAX = 7'd64;

  // OTP_STAT bits
  localparam int unsigned STAT_DONE = 0;
  localparam int unsigned STAT_CLOCK_ERR = 1;
  localparam int unsigned STAT_CLOCK_TIMEOUT = 2;
  localparam int unsigned STAT_LIST_ERR = 3;
  localparam int unsigned STAT_LIST_TIMEOUT = 4;
  localparam int unsigned STAT_BLANK = 5;
  localparam int unsigned STAT_DIV_INVALID = 6;
  localparam int unsigned STAT_LIST_REJECTED = 7;

  typedef enum logic [3:0] {
    BootWaitRo,
    BootOtpClock,
    BootOtpGap,
    BootOtpList,
    BootApply,
    BootSettle,
    BootReload,
    BootAllOn,
    BootWaitAllOn,
    BootWaitMgmt,
    BootWaitList,
    BootRun,
    BootCold
  } boot_state_e;

  boot_state_e                 state_q;
  logic        [  COUNT_W-1:0] count_q;
  logic        [RO_TRIM_W-1:0] trim_q;
  logic        [ RO_DIV_W-1:0] div_q;
  dom_vec_t                    list_q;
  logic        [          7:0] stat_q;
  logic                        apply_q;
  logic                        release_q;
  logic                        req_valid_q;
  pd_req_t                     req_q;
  logic                        boot_done_q;

  // OTP WORD DECODE
  logic        [ RO_DIV_W-1:0] otp_div;
  logic                        otp_div_bad;
  logic                        otp_timeout;
  logic                        started;

  assign otp_div = otp_rdata_i[BOOT_DIV_LSB+:RO_DIV_W];
  assign otp_div_bad = (otp_div < DIV_MIN) || (otp_div > DIV_MAX);
  assign otp_timeout = count_q == COUNT_W'(OTP_TIMEOUT - 1);
  assign started = state_q inside {BootAllOn, BootWaitAllOn, BootWaitMgmt, BootWaitList, BootRun};

  // SEQUENCE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= BootWaitRo;
      count_q     <= '0;
      trim_q      <= RO_TRIM_DEFAULT;
      div_q       <= RO_DIV_DEFAULT;
      list_q      <= '0;
      stat_q      <= '0;
      apply_q     <= 1'b0;
      release_q   <= 1'b0;
      req_valid_q <= 1'b0;
      req_q       <= '0;
      boot_done_q <= 1'b0;
    end else begin
      apply_q <= 1'b0;

      // The request is held until answered, whatever the sequence does meanwhile.
      if (req_valid_q && req_done_i) begin
        req_valid_q <= 1'b0;
      end

      if (started && cold_rst_i) begin
        state_q     <= BootCold;
        boot_done_q <= 1'b0;
      end else begin
        case (state_q)
          BootWaitRo: begin
            count_q <= '0;
            if (ro_div_reloaded_i) state_q <= BootOtpClock;
          end

          BootOtpClock: begin
            count_q <= count_q + COUNT_W'(1);
            if (otp_ack_i) begin
              count_q <= '0;
              if (otp_err_i) begin
                stat_q[STAT_CLOCK_ERR] <= 1'b1;
                state_q                <= BootOtpGap;
              end else if (!otp_rdata_i[OTP_PROGRAMMED_BIT]) begin
                stat_q[STAT_BLANK] <= 1'b1;
                state_q            <= BootApply;
              end else begin
                trim_q <= otp_rdata_i[TRIM_LSB+:RO_TRIM_W];
                if (otp_div_bad) begin
                  stat_q[STAT_DIV_INVALID] <= 1'b1;
                end else begin
                  div_q <= otp_div;
                end
                state_q <= BootOtpGap;
              end
            end else if (otp_timeout) begin
              count_q                    <= '0;
              stat_q[STAT_CLOCK_TIMEOUT] <= 1'b1;
              state_q                    <= BootOtpGap;
            end
          end

          BootOtpGap: begin
            state_q <= BootOtpList;
          end

          BootOtpList: begin
            count_q <= count_q + COUNT_W'(1);
            if (otp_ack_i) begin
              count_q <= '0;
              if (otp_err_i) begin
                stat_q[STAT_LIST_ERR] <= 1'b1;
              end else begin
                list_q <= otp_rdata_i[NUM_DOMAINS-1:0];
              end
              state_q <= BootApply;
            end else if (otp_timeout) begin
              count_q                   <= '0;
              stat_q[STAT_LIST_TIMEOUT] <= 1'b1;
              state_q                   <= BootApply;
            end
          end

          BootApply: begin
            apply_q           <= 1'b1;
            stat_q[STAT_DONE] <= 1'b1;
            count_q           <= '0;
            state_q           <= BootSettle;
          end

          // The clock generator reports a new divider only after its synchronizers,
          // so a reload flag that is still high from the old value is not trusted.
          BootSettle: begin
            count_q <= count_q + COUNT_W'(1);
            if (!ro_div_reloaded_i || count_q == COUNT_W'(RELOAD_WAIT - 1)) begin
              count_q <= '0;
              state_q <= BootReload;
            end
          end

          BootReload: begin
            if (ro_div_reloaded_i) begin
              release_q <= 1'b1;
              state_q   <= BootAllOn;
            end
          end

          BootAllOn: begin
            if (!req_valid_q) begin
              req_valid_q     <= 1'b1;
              req_q.valid     <= 1'b1;
              req_q.power_off <= 1'b0;
              req_q.exact     <= 1'b1;
              req_q.mask      <= DOM_ALL;
              state_q         <= BootWaitAllOn;
            end
          end

          BootWaitAllOn: begin
            if (req_done_i) state_q <= BootWaitMgmt;
          end

          BootWaitMgmt: begin
            if (mgmt_released_i) begin
              if (list_q != '0) begin
                req_valid_q     <= 1'b1;
                req_q.valid     <= 1'b1;
                req_q.power_off <= 1'b1;
                req_q.exact     <= 1'b0;
                req_q.mask      <= list_q;
                state_q         <= BootWaitList;
              end else begin
                boot_done_q <= 1'b1;
                state_q     <= BootRun;
              end
            end
          end

          BootWaitList: begin
            if (req_done_i) begin
              stat_q[STAT_LIST_REJECTED] <= !req_accepted_i;
              boot_done_q                <= 1'b1;
              state_q                    <= BootRun;
            end
          end

          BootRun: ;

          // Back to the core release step once the reset is over and the crossing is free.
          default: begin
            if (!cold_rst_i && !req_valid_q) state_q <= BootAllOn;
          end
        endcase
      end
    end
  end

  // OUTPUTS
  assign otp_req_o      = state_q == BootOtpClock || state_q == BootOtpList;
  assign otp_addr_o     = state_q == BootOtpList ? OTP_WORD_PDLIST : OTP_WORD_CLOCK;
  assign ro_apply_o     = apply_q;
  assign ro_trim_o      = trim_q;
  assign ro_div_o       = div_q;
  assign boot_release_o = release_q;
  assign req_valid_o    = req_valid_q;
  assign req_o          = req_q;
  assign otp_stat_o     = stat_q;
  assign otp_list_o     = list_q;
  assign boot_done_o    = boot_done_q;

  logic unused_otp_bits;
  assign unused_otp_bits = ^otp_rdata_i[30:BOOT_DIV_LSB+RO_DIV_W];

  // ASSERTIONS
  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_ASSERT(ReqHeldUntilDone_A, req_valid_o && !req_done_i |=> req_valid_o && $stable(req_o),
              clk_i, rst_ni)
  `SHP_ASSERT(ReleaseStays_A, $past(release_q) |-> release_q, clk_i, rst_ni)
  `SHP_ASSERT(OtpAddrStable_A, otp_req_o && !otp_ack_i |=> !otp_req_o || $stable(otp_addr_o),
              clk_i, rst_ni)
  `SHP_ASSERT(OtpReqDropsAfterAck_A, otp_req_o && otp_ack_i |=> !otp_req_o, clk_i, rst_ni)
  `SHP_ASSERT(DivLegal_A, ro_div_o >= DIV_MIN && ro_div_o <= DIV_MAX, clk_i, rst_ni)
  `SHP_ASSERT(NoRequestBeforeRelease_A, req_valid_o |-> release_q, clk_i, rst_ni)
  `SHP_COVER(ColdReboot_C, state_q == BootCold, clk_i, rst_ni)

endmodule
