// APB4 master with random idle cycles and a protocol monitor.
`timescale 1ns / 1ps

module shp_tb_apb_master
  import shp_pkg::*;
(
  input  logic                  pclk_i,
  input  logic                  monitor_en_i,
  output logic                  psel_o,
  output logic                  penable_o,
  output logic                  pwrite_o,
  output logic [APB_ADDR_W-1:0] paddr_o,
  output logic [APB_DATA_W-1:0] pwdata_o,
  output logic [3:0]            pstrb_o,
  output logic [2:0]            pprot_o,
  input  logic                  pready_i,
  input  logic [APB_DATA_W-1:0] prdata_i,
  input  logic                  pslverr_i
);

  // SETTINGS AND STATISTICS
  int unsigned max_idle = 3;
  int unsigned transfers = 0;
  int unsigned protocol_errors = 0;
  int unsigned last_wait_cycles = 0;   // PCLK cycles from the access phase to PREADY
  realtime     last_setup_time;
  longint      last_setup_cycle = 0;   // sys cycle count in the setup cycle
  realtime     last_done_time;
  bit          busy = 1'b0;
  bit          trace = 1'b0;

  initial trace = $test$plusargs("APB_TRACE");

  initial begin
    psel_o    = 1'b0;
    penable_o = 1'b0;
    pwrite_o  = 1'b0;
    paddr_o   = '0;
    pwdata_o  = '0;
    pstrb_o   = '0;
    pprot_o   = '0;
  end

  // REQUEST SLOT
  // Callers fill the slot and wait; one process runs the bus. Keeping the bus sequence in a
  // single process also keeps the compiled testbench small, because a task body is copied
  // into every caller.
  bit                    req_pending = 1'b0;
  int unsigned           req_seq = 0;     // requests posted
  int unsigned           done_seq = 0;    // requests answered
  bit                    req_write;
  logic [APB_ADDR_W-1:0] req_addr;
  logic [APB_DATA_W-1:0] req_wdata;
  logic [3:0]            req_strb;
  int unsigned           req_idle;
  logic [APB_DATA_W-1:0] rsp_rdata;
  bit                    rsp_err;

  task automatic transfer(input bit write, input logic [APB_ADDR_W-1:0] addr,
                          input logic [APB_DATA_W-1:0] wdata, input logic [3:0] strb,
                          input int unsigned idle, output logic [APB_DATA_W-1:0] rdata,
                          output bit err);
    while (busy) @(posedge pclk_i);
    busy        = 1'b1;
    req_write   = write;
    req_addr    = addr;
    req_wdata   = wdata;
    req_strb    = strb;
    req_idle    = idle;
    // The slot flag and the done count move by nonblocking assignment, so the edge at which
    // the bus process takes a request, and the caller its answer, never depends on process
    // order. The count also covers a caller that wakes on an edge of its own time step.
    req_seq++;
    req_pending <= 1'b1;
    do @(posedge pclk_i); while (done_seq != req_seq);
    rdata = rsp_rdata;
    err   = rsp_err;
    busy  = 1'b0;
  endtask

  // FOLLOW-ON WRITE
  // Armed before a transfer, so that a write can follow it back to back or after a set number
  // of idle cycles
  bit                    follow_armed = 1'b0;
  int unsigned           follow_gap;
  logic [APB_ADDR_W-1:0] follow_addr;
  logic [APB_DATA_W-1:0] follow_wdata;
  bit                    follow_err;
  longint                follow_setup_cycle;
  int unsigned           follow_done = 0;

  // BUS PROCESS
  initial begin
    forever begin
      // Polled on the clock, because a level wait across scopes is not seen by every simulator.
      // No iff here, because Verilator would then commit the nonblocking assignments of this
      // process only on edges with req_pending high, and the follow-on write runs with it low.
      do @(posedge pclk_i); while (!req_pending);
      repeat (req_idle) @(posedge pclk_i);
      psel_o    <= 1'b1;
      penable_o <= 1'b0;
      pwrite_o  <= req_write;
      paddr_o   <= req_addr;
      pwdata_o  <= req_write ? req_wdata : $urandom();
      pstrb_o   <= req_write ? req_strb : 4'h0;
      pprot_o   <= 3'($urandom_range(0, 7));
      last_setup_time  = $realtime;
      last_setup_cycle = shp_tb_pkg::sys_cycles;
      @(posedge pclk_i);
      penable_o <= 1'b1;
      last_wait_cycles = 0;
      do begin
        @(posedge pclk_i);
        last_wait_cycles++;
      end while (pready_i !== 1'b1);
      rsp_rdata      = prdata_i;
      rsp_err        = pslverr_i;
      if (trace) begin
        $display("%t APB %s 'h%03h = 'h%08h%s", $realtime, req_write ? "write" : "read ", req_addr,
                 req_write ? req_wdata : prdata_i, pslverr_i === 1'b1 ? " PSLVERR" : "");
      end
      last_done_time = $realtime;
      psel_o    <= 1'b0;
      penable_o <= 1'b0;
      transfers++;
      req_pending <= 1'b0;
      done_seq    <= req_seq;

      // a queued follow-on write starts follow_gap cycles after this access phase, at 0 with
      // PSEL kept high
      if (follow_armed) begin
        follow_armed = 1'b0;
        repeat (follow_gap) @(posedge pclk_i);
        psel_o    <= 1'b1;
        penable_o <= 1'b0;
        pwrite_o  <= 1'b1;
        paddr_o   <= follow_addr;
        pwdata_o  <= follow_wdata;
        pstrb_o   <= 4'hF;
        follow_setup_cycle = shp_tb_pkg::sys_cycles;
        @(posedge pclk_i);
        penable_o <= 1'b1;
        do @(posedge pclk_i); while (pready_i !== 1'b1);
        follow_err = pslverr_i;
        psel_o    <= 1'b0;
        penable_o <= 1'b0;
        transfers++;
        follow_done++;
      end
    end
  end

  function automatic int unsigned pick_idle();
    return $urandom_range(0, max_idle);
  endfunction

  // TASK SET
  task automatic write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                       output bit err);
    logic [APB_DATA_W-1:0] unused;
    transfer(1'b1, addr, data, 4'hF, pick_idle(), unused, err);
  endtask

  task automatic write_strb(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                            input logic [3:0] strb, output bit err);
    logic [APB_DATA_W-1:0] unused;
    transfer(1'b1, addr, data, strb, pick_idle(), unused, err);
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                      output bit err);
    transfer(1'b0, addr, '0, 4'h0, pick_idle(), data, err);
  endtask

  // Start in the next cycle, without idle cycles
  task automatic read_now(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                          output bit err);
    transfer(1'b0, addr, '0, 4'h0, 0, data, err);
  endtask

  task automatic rmw(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] mask,
                     input logic [APB_DATA_W-1:0] value, output bit err);
    logic [APB_DATA_W-1:0] data;
    bit                    read_err;
    read(addr, data, read_err);
    write(addr, (data & ~mask) | (value & mask), err);
    err = err | read_err;
  endtask

  // PROTOCOL MONITOR
  always @(posedge pclk_i) begin
    if (monitor_en_i) begin
      if (pslverr_i === 1'b1 && pready_i !== 1'b1) begin
        protocol_errors++;
        shp_tb_pkg::fail("APB: PSLVERR high without PREADY");
      end
      if (psel_o && penable_o && $isunknown(pready_i)) begin
        protocol_errors++;
        shp_tb_pkg::fail("APB: PREADY unknown in the access phase");
      end
      if (psel_o && penable_o && pready_i === 1'b1 && !pwrite_o && $isunknown(prdata_i)) begin
        protocol_errors++;
        shp_tb_pkg::fail("APB: PRDATA unknown when a read completes");
      end
      if (psel_o && penable_o && pready_i === 1'b1 && $isunknown(pslverr_i)) begin
        protocol_errors++;
        shp_tb_pkg::fail("APB: PSLVERR unknown when a transfer completes");
      end
    end
  end

endmodule
