// OTP word read port with per-word read errors, missing acks and an ack delay.
`timescale 1ns / 1ps

module shp_tb_otp_model
  import shp_pkg::*;
(
  input  logic                  clk_i,
  input  logic                  req_i,
  input  logic [OTP_ADDR_W-1:0] addr_i,
  output logic                  ack_o,
  output logic [31:0]           rdata_o,
  output logic                  err_o
);

  int unsigned violations = 0;
  int unsigned answered = 0;

  initial begin
    ack_o   = 1'b0;
    rdata_o = '0;
    err_o   = 1'b0;
  end

  // READ PORT
  initial begin
    forever begin
      logic [OTP_ADDR_W-1:0] addr;
      @(posedge clk_i iff req_i === 1'b1);
      addr = addr_i;
      shp_tb_pkg::otp_reads[addr]++;
      if (shp_tb_pkg::otp_no_ack[addr]) begin
        @(posedge clk_i iff req_i !== 1'b1);
      end else begin
        repeat (shp_tb_pkg::otp_delay_cycles) begin
          @(posedge clk_i);
          if (addr_i !== addr && req_i === 1'b1) begin
            violations++;
            shp_tb_pkg::fail("OTP: address changed while the request was open");
          end
        end
        ack_o   <= 1'b1;
        rdata_o <= shp_tb_pkg::otp_read_err[addr] ? 32'hDEAD_BEEF : shp_tb_pkg::otp_word[addr];
        err_o   <= shp_tb_pkg::otp_read_err[addr];
        answered++;
        @(posedge clk_i);
        ack_o   <= 1'b0;
        err_o   <= 1'b0;
        rdata_o <= $urandom();
        // The request drops after the ack; one more cycle is allowed for the drop to be seen
        @(posedge clk_i);
        if (req_i === 1'b1) begin
          @(posedge clk_i);
          if (req_i === 1'b1) begin
            violations++;
            shp_tb_pkg::fail("OTP: request still high two cycles after the ack");
            @(posedge clk_i iff req_i !== 1'b1);
          end
        end
      end
    end
  end

endmodule
