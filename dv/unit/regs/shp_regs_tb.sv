// Self-checking testbench of the APB register block against the register map.
`timescale 1ns / 1ps

module shp_regs_tb;

  import shp_pkg::*;
  import shp_unit_pkg::*;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #2.5 clk = ~clk;
  end

  // DUT
  logic                          psel;
  logic                          penable;
  logic                          pwrite;
  logic         [APB_ADDR_W-1:0] paddr;
  logic         [APB_DATA_W-1:0] pwdata;
  logic         [           3:0] pstrb;
  logic                          pready;
  logic         [APB_DATA_W-1:0] prdata;
  logic                          pslverr;
  pd_cfg_t                       pd_cfg;
  pd_stat_t                      pd_stat;
  dom_vec_t                      pd_deny_evt;
  dom_vec_t                      pd_timeout_evt;
  req_src_e     [NUM_DOMAINS-1:0] pd_dom_src;
  logic                          chain_err_evt;
  logic         [ DOM_IDX_W-1:0] chain_err_dom;
  clk_cfg_t                      clk_cfg;
  slice_stat_t  [NUM_CLOCKS-1:0] slice_stat;
  mon_cfg_t                      mon_cfg;
  mon_stat_t                     mon_stat;
  dvfs_cfg_t                     dvfs_cfg;
  dvfs_stat_t                    dvfs_stat;
  therm_cfg_t                    therm_cfg;
  therm_stat_t                   therm_stat;
  logic                          aon_valid;
  aon_bus_req_t                  aon_req;
  logic                          aon_done;
  aon_bus_rsp_t                  aon_rsp;
  logic                          aon_irq_evt;
  logic                          mode_busy_in;
  logic                          mode_busy_out;
  avs_cfg_t                      avs_cfg;
  avs_stat_t                     avs_stat;
  trim_t     [NUM_AVS_RAILS-1:0] avs_trim;
  droop_cfg_t                    droop_cfg;
  droop_stat_t                   droop_stat;
  pcap_cfg_t                     pcap_cfg;
  pcap_stat_t                    pcap_stat;
  logic                          irq;

  shp_regs u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .psel_i          (psel),
      .penable_i       (penable),
      .pwrite_i        (pwrite),
      .paddr_i         (paddr),
      .pwdata_i        (pwdata),
      .pstrb_i         (pstrb),
      .pprot_i         (3'b000),
      .pready_o        (pready),
      .prdata_o        (prdata),
      .pslverr_o       (pslverr),
      .pd_cfg_o        (pd_cfg),
      .pd_stat_i       (pd_stat),
      .pd_deny_evt_i   (pd_deny_evt),
      .pd_timeout_evt_i(pd_timeout_evt),
      .pd_dom_src_i    (pd_dom_src),
      .chain_err_evt_i (chain_err_evt),
      .chain_err_dom_i (chain_err_dom),
      .clk_cfg_o       (clk_cfg),
      .slice_stat_i    (slice_stat),
      .mon_cfg_o       (mon_cfg),
      .mon_stat_i      (mon_stat),
      .dvfs_cfg_o      (dvfs_cfg),
      .dvfs_stat_i     (dvfs_stat),
      .therm_cfg_o     (therm_cfg),
      .therm_stat_i    (therm_stat),
      .aon_valid_o     (aon_valid),
      .aon_req_o       (aon_req),
      .aon_done_i      (aon_done),
      .aon_rsp_i       (aon_rsp),
      .aon_irq_evt_i   (aon_irq_evt),
      .mode_busy_i     (mode_busy_in),
      .mode_busy_o     (mode_busy_out),
      .avs_cfg_o       (avs_cfg),
      .avs_stat_i      (avs_stat),
      .avs_trim_i      (avs_trim),
      .droop_cfg_o     (droop_cfg),
      .droop_stat_i    (droop_stat),
      .pcap_cfg_o      (pcap_cfg),
      .pcap_stat_i     (pcap_stat),
      .irq_o           (irq)
  );

  // REFERENCE MAP
  // Written from the register specification: access type, reset value, writable bits, lock group.
  typedef enum {
    AccRW,
    AccRO,
    AccWO,
    AccW1C,
    AccW1S,
    AccStatus,
    AccClear   // reads status, any write clears it
  } acc_e;

  typedef struct {
    string       name;
    acc_e        acc;
    logic [31:0] reset;
    logic [31:0] mask;
    int          lock;   // LOCK bit or -1
    bit          aon;
  } reg_info_t;

  reg_info_t map[int];

  function automatic void add(input string name, input int addr, input acc_e acc,
                              input logic [31:0] reset, input logic [31:0] mask, input int lock,
                              input bit aon = 1'b0);
    reg_info_t r;
    r.name = name;
    r.acc = acc;
    r.reset = reset;
    r.mask = mask;
    r.lock = lock;
    r.aon = aon;
    map[addr] = r;
  endfunction

  function automatic void build_map();
    add("ID", 'h000, AccRO, 32'h5348_0100, 32'hFFFF_FFFF, -1);
    add("LOCK", 'h004, AccW1S, 0, 32'h7F, -1);
    add("IRQ_STATUS", 'h008, AccW1C, 0, 32'h1FFF, -1);
    add("IRQ_ENABLE", 'h00C, AccRW, 0, 32'h1FFF, -1);
    add("PD_REQ_SET", 'h040, AccWO, 0, 32'hFF_FFFF, -1);
    add("PD_REQ_CLR", 'h044, AccWO, 0, 32'hFF_FFFF, -1);
    add("PD_TARGET", 'h048, AccStatus, 0, 32'hFF_FFFF, -1);
    add("PD_ERR", 'h04C, AccW1C, 0, 32'h001F_031F, -1);
    add("PD_DONE", 'h050, AccW1C, 0, 32'hFF_FFFF, -1);
    add("PD_FAULT", 'h054, AccStatus, 0, 32'hFF_FFFF, -1);
    add("RUSH_LIMIT", 'h058, AccRW, 4, 32'h7, -1);
    add("PWRGOOD_CNT", 'h05C, AccRW, 'h40, 32'hFFFF, -1);
    add("SW_TIMEOUT", 'h060, AccRW, 'h32, 32'hFFFF, -1);
    add("DENY_BACKOFF", 'h064, AccRW, 'h100, 32'hFFFF, -1);
    add("LPI_TIMEOUT", 'h068, AccRW, 'h14, 32'hFFFF, -1);
    add("LPI_ERR", 'h06C, AccW1C, 0, 32'hFF_FFFF, -1);
    add("LPI_FORCED", 'h070, AccW1C, 0, 32'hFF_FFFF, -1);
    add("RET_EN", 'h074, AccRW, 0, 32'hFF_FFFF, -1);
    add("SRAM_OFF", 'h078, AccRW, 0, 32'hFF_FFFF, -1);
    for (int d = 0; d < 24; d++)
    add($sformatf("PD_STAT%0d", d), 'h080 + 4 * d, AccStatus, 0, 32'h10F, -1);

    add("RST_REQ", 'h100, AccWO, 0, 32'h3, -1, 1'b1);
    add("RST_CAUSE", 'h104, AccRO, 0, 32'h7, -1, 1'b1);
    add("RST_CFG", 'h108, AccRW, 0, 32'h3, 3, 1'b1);
    add("RST_STAGE_CYCLES", 'h10C, AccRW, 8, 32'hFF, 3, 1'b1);
    add("SYS_MODE", 'h140, AccRW, 0, 32'h3, -1, 1'b1);
    add("SYS_STAT", 'h144, AccRO, 0, 32'h11F, -1, 1'b1);
    add("IDLE_MASK", 'h148, AccRW, 0, 32'hFF_FFFF, -1, 1'b1);
    add("SLEEP_MASK", 'h14C, AccRW, 0, 32'hFF_FFFF, -1, 1'b1);
    add("WAKE_EN", 'h150, AccRW, 1, 32'hF, -1, 1'b1);
    add("AON_TIMER", 'h154, AccRW, 0, 32'hFFFF_FFFF, -1, 1'b1);
    add("OTP_STAT", 'h158, AccRO, 0, 32'hFF, -1, 1'b1);
    add("OTP_PDLIST", 'h15C, AccRO, 0, 32'hFF_FFFF, -1, 1'b1);
    add("RO_TRIM", 'h160, AccRW, 'h80, 32'hFF, 0, 1'b1);
    add("RO_DIV", 'h164, AccRW, 'h20, 32'h7F, 0, 1'b1);

    for (int c = 0; c < 40; c++) begin
      add($sformatf("CLK_CFG%0d", c), 'h200 + 4 * c, AccRW, 'h100, 32'h7F07, 0);
      add($sformatf("CLK_STAT%0d", c), 'h2A0 + 4 * c, AccStatus, 0, 32'hF_7F07, -1);
    end
    add("FAILOVER_DIV", 'h340, AccRW, 4, 32'h7F, 0);
    add("CLK_FAIL", 'h344, AccW1C, 0, 32'h3FFF, -1);
    add("CLKMON_EN", 'h348, AccRW, 0, 32'h1FFF, 0);
    for (int m = 0; m < 13; m++) begin
      add($sformatf("MON_WINDOW%0d", m), 'h380 + 16 * m, AccRW, 'h7D0, 32'hFFFF, 0);
      add($sformatf("MON_LIMIT%0d", m), 'h384 + 16 * m, AccRW, 32'hFFFF_0000, 32'hFFFF_FFFF, 0);
      add($sformatf("MON_COUNT%0d", m), 'h388 + 16 * m, AccStatus, 0, 32'h3_FFFF, -1);
    end

    for (int r = 0; r < 3; r++) begin
      add($sformatf("OPP_REQ%0d", r), 'h500 + 4 * r, AccRW, 0, 32'h7, -1);
      add($sformatf("OPP_STAT%0d", r), 'h510 + 4 * r, AccStatus, 0, 32'h377, -1);
      for (int e = 0; e < 8; e++) begin
        int base;
        int fbdiv;
        int vcode;
        base = 'h600 + 'h80 * r + 'h10 * e;
        // Reset table of the DVFS section: 50 MHz times fbdiv, limits 5 % about fbdiv * 1000
        fbdiv = (r == 2) ? 9 : e + 2;
        vcode = (r == 2) ? 40 + 5 * ((e > 5) ? 5 : e) : 30 + 5 * e;
        add($sformatf("OPP_VCODE%0d_%0d", r, e), base, AccRW, vcode, 32'hFF, 1);
        add($sformatf("OPP_PLL%0d_%0d", r, e), base + 4, AccRW, 32'h0200_0001 | (fbdiv << 8),
            32'h070F_FF3F, 1);
        add($sformatf("OPP_LIMIT%0d_%0d", r, e), base + 8, AccRW, ((fbdiv * 1050) << 16) | (fbdiv * 950),
            32'hFFFF_FFFF, 1);
      end
    end
    add("DVFS_ERR", 'h520, AccW1C, 0, 32'h7FFF, -1);
    add("DVFS_DONE", 'h524, AccW1C, 0, 32'h7, -1);
    add("PLL_LOCK_TIMEOUT", 'h528, AccRW, 'h64, 32'hFFFF, 1);
    add("VREG_TIMEOUT", 'h52C, AccRW, 'hC8, 32'hFFFF, 1);

    for (int s = 0; s < 8; s++) begin
      add($sformatf("THERM_TRIP%0d", s), 'h800 + 4 * s, AccRW, 32'h40E0_0C00, 32'hFFFF_FFFF, 2);
      add($sformatf("THERM_TEMP%0d", s), 'h840 + 4 * s, AccStatus, 0, 32'hFFF, -1);
    end
    add("THERM_MAP", 'h820, AccRW, 32'hFF_FFFF, 32'hFF_FFFF, 2);
    add("THERM_CAP", 'h824, AccRW, 32'h333, 32'h777, 2);
    add("THERM_STAT", 'h828, AccStatus, 0, 32'hFF_FFFF, -1);
    add("THERM_CFG", 'h82C, AccRW, 2, 32'h3, 2);
    add("THERM_RANGE", 'h830, AccRW, 32'h0FFF_0000, 32'h0FFF_0FFF, 2);
    add("THERM_STALE", 'h834, AccRW, 'h3E8, 32'hFFFF, 2);

    for (int r = 0; r < 2; r++) begin
      add($sformatf("AVS_CTRL%0d", r), 'h900 + 4 * r, AccRW, 32'h0204_0A00, 32'h070F_FF01, 4);
      add($sformatf("AVS_WIN%0d", r), 'h910 + 4 * r, AccRW, 32'h0020_1008, 32'h00FF_FFFF, 4);
      add($sformatf("AVS_LIMIT%0d", r), 'h920 + 4 * r, AccRW, 32'h0808, 32'h1F1F, 4);
      add($sformatf("AVS_STAT%0d", r), 'h940 + 4 * r, AccStatus, 0, 32'h33FF_FF3F, -1);
    end
    add("CPM_MASK", 'h930, AccRW, 0, 32'h3FF, 4);
    add("CPM_TIMEOUT", 'h934, AccRW, 4, 32'hFFFF, 4);
    add("AVS_ERR", 'h950, AccW1C, 0, 32'hFF, -1);

    add("DROOP_CTRL", 'hA00, AccRW, 32'h1010_0000, 32'hFFFF_01FF, 5);
    add("DROOP_LIMIT", 'hA04, AccRW, 'h32, 32'hFFFF, 5);
    add("DROOP_STAT", 'hA08, AccStatus, 0, 32'hFFFF, -1);
    add("DROOP_ERR", 'hA0C, AccW1C, 0, 32'hFF, -1);
    for (int n = 0; n < 8; n++) begin
      add($sformatf("DROOP_MARGIN%0d", n), 'hA20 + 4 * n, AccRW, 'h08, 32'hFF, 5);
      add($sformatf("DROOP_CNT%0d", n), 'hA40 + 4 * n, AccClear, 0, 32'hFFFF, -1);
    end

    add("PCAP_CTRL", 'hB00, AccRW, 32'h1444_0A00, 32'hFFFF_FFFF, 6);
    add("PCAP_ERR", 'hB04, AccW1C, 0, 32'hFF_FFFF, -1);
    for (int e = 0; e < 8; e++) add($sformatf("PCAP_ENERGY%0d", e), 'hB20 + 4 * e, AccRW, 'h10, 32'hFF, 6);
    for (int n = 0; n < 8; n++) begin
      add($sformatf("PCAP_BUDGET%0d", n), 'hB40 + 4 * n, AccRW, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 6);
      add($sformatf("PCAP_STAT%0d", n), 'hB60 + 4 * n, AccStatus, 0, 32'h1F7, -1);
      add($sformatf("PCAP_EST%0d", n), 'hB80 + 4 * n, AccStatus, 0, 32'hFFFF_FFFF, -1);
    end
  endfunction

  function automatic bit is_avs_ctrl(input int addr);
    return addr == 'h900 || addr == 'h904;
  endfunction

  function automatic bit is_avs_win(input int addr);
    return addr == 'h910 || addr == 'h914;
  endfunction

  function automatic bit is_droop_ctrl(input int addr);
    return addr == 'hA00;
  endfunction

  function automatic bit is_pcap_ctrl(input int addr);
    return addr == 'hB00;
  endfunction

  // A legal PCAP_CTRL: PERIOD, RELEASE_COUNT, HYST and TIMEOUT all above 0
  function automatic logic [31:0] pcap_ctrl_legal();
    return {8'($urandom_range(1, 255)), 4'($urandom_range(1, 15)), 4'($urandom_range(1, 15)),
            8'($urandom_range(1, 255)), 8'($urandom())};
  endfunction

  // A legal AVS_WIN: CRIT < LO < HI
  function automatic logic [31:0] avs_win_legal();
    int crit;
    int lo;
    int hi;
    crit = $urandom_range(0, 253);
    lo   = $urandom_range(crit + 1, 254);
    hi   = $urandom_range(lo + 1, 255);
    return {$urandom_range(0, 255), 8'(hi), 8'(lo), 8'(crit)};
  endfunction

  // Rail of each generated clock, from the clock table of the architecture.
  function automatic int clock_rail(input int c);
    if (c >= 1 && c <= 16) return 0;
    if (c >= 17 && c <= 24) return 1;
    return 2;
  endfunction

  function automatic bit src_allowed(input int c, input int src);
    case (src)
      0, 1:    return 1'b1;
      2, 3:    return clock_rail(c) == 0;
      4:       return clock_rail(c) == 1;
      5:       return clock_rail(c) == 2;
      default: return 1'b0;
    endcase
  endfunction

  int          busy_lag_set[] = '{0, 1, 2, 8, -1};
  int          stale_evt_lag = -1;  // SYS_MODE event of an earlier transition after the acknowledge
  logic [31:0] model_value[int];  // expected contents of RW registers outside the window
  logic [ 6:0] model_lock;  // LOCK bits the testbench has set since the last reset

  // Longest MON_WINDOW of each meter: the RO meter sees up to 1.5 GHz, the others 450 MHz
  function automatic int window_max(input int meter);
    return (meter == 0) ? 4368 : 14562;
  endfunction

  function automatic bit value_refused(input int addr, input logic [31:0] data);
    if (addr >= 'h200 && addr < 'h2A0) begin
      return data[14:8] == 0 || data[14:8] > 64 || !src_allowed((addr - 'h200) / 4, data[2:0]);
    end
    if (addr == 'h340) return data[6:0] == 0 || data > 64;
    if (addr == 'h164) return data < 4 || data > 64;
    if (addr == 'h058) return data > 4;
    if (addr >= 'h500 && addr < 'h50C) return data > 7;
    if (addr >= 'h380 && addr < 'h450 && ((addr - 'h380) % 16) == 0) begin
      return model_value['h348][(addr-'h380)/16] || data[15:0] > window_max((addr - 'h380) / 16);
    end
    if (addr >= 'h380 && addr < 'h450 && ((addr - 'h380) % 16) == 4) begin
      return model_value['h348][(addr-'h380)/16];
    end
    if (addr == 'h100) return data[1:0] == 3;
    if (is_avs_ctrl(addr)) return data[15:8] == 0 || data[19:16] == 0 || data[26:24] == 0;
    if (is_avs_win(addr)) return !(data[7:0] < data[15:8] && data[15:8] < data[23:16]);
    if (is_droop_ctrl(addr)) return data[31:24] < 8;
    if (addr == 'hA04) return data[15:0] == 0;
    if (is_pcap_ctrl(addr)) begin
      return data[15:8] == 0 || data[19:16] == 0 || data[23:20] == 0 || data[31:24] == 0;
    end
    return 1'b0;
  endfunction

  function automatic logic [31:0] model_of(input int addr);
    return model_value.exists(addr) ? model_value[addr] : map[addr].reset;
  endfunction

  // A write that a set LOCK bit refuses. Under the AVS lock AVS_CTRL still takes a write that
  // keeps PERIOD, DOWN_COUNT and STEP_UP and does not set EN from 0 to 1. Under the droop lock
  // DROOP_CTRL still takes a write that keeps HOLD and STEP and sets no EN bit that is clear.
  function automatic bit lock_refused(input int addr, input logic [31:0] data);
    logic [31:0] now;
    if (!map.exists(addr) || map[addr].lock < 0 || !model_lock[map[addr].lock]) return 1'b0;
    now = model_of(addr);
    if (is_avs_ctrl(addr)) begin
      return data[15:8] != now[15:8] || data[19:16] != now[19:16] || data[26:24] != now[26:24]
             || (data[0] && !now[0]);
    end
    if (is_droop_ctrl(addr)) begin
      return data[31:16] != now[31:16] || (data[7:0] & ~now[7:0]) != 0;
    end
    return 1'b1;
  endfunction

  // APB MASTER
  // Inputs change and outputs are sampled on the falling edge, away from the DUT's edge.
  task automatic apb(input bit write, input int addr, input logic [31:0] wdata,
                     output logic [31:0] rdata, output bit err, output int waits,
                     input logic [3:0] strb = 4'hF);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = APB_ADDR_W'(addr);
    pwdata  = wdata;
    pstrb   = strb;
    @(negedge clk);
    penable = 1'b1;
    waits   = 1;
    forever begin
      @(negedge clk);
      if (pready) break;
      waits++;
    end
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic apb_write(input int addr, input logic [31:0] wdata, output bit err,
                           input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    int          waits;
    apb(1'b1, addr, wdata, rdata, err, waits, strb);
    if (!err && map.exists(addr) && map[addr].acc == AccRW && !map[addr].aon) begin
      model_value[addr] = wdata & map[addr].mask;
    end
  endtask

  task automatic apb_read(input int addr, output logic [31:0] rdata, output bit err);
    int waits;
    apb(1'b0, addr, '0, rdata, err, waits);
  endtask

  // ALWAYS-ON SIDE STUB
  // Answers after a few cycles with data derived from the address and refuses RST_REQ = 3. A
  // SYS_MODE write is refused while mode_refuse is set. An accepted entry write raises the
  // crossed busy level busy_lag cycles after the answer, or never when busy_lag is negative (a
  // busy pulse too short for sys_clk).
  bit          mode_refuse = 1'b0;
  int          busy_lag = 0;
  int          aon_requests;
  logic [11:0] aon_last_addr;
  bit          aon_last_write;
  logic [31:0] aon_last_wdata;

  initial begin
    aon_done     = 1'b0;
    aon_rsp      = '0;
    aon_requests = 0;
    forever begin
      @(negedge clk);
      if (aon_valid && !aon_done) begin
        aon_requests++;
        aon_last_addr  = aon_req.addr;
        aon_last_write = aon_req.write;
        aon_last_wdata = aon_req.wdata;
        repeat (3 + aon_requests % 4) @(negedge clk);
        aon_rsp.rdata = {20'hA0A00, aon_req.addr};
        aon_rsp.err   = aon_req.write && aon_req.addr == REG_RST_REQ && aon_req.wdata[1:0] == 2'd3;
        if (aon_req.write && aon_req.addr == REG_SYS_MODE) begin
          aon_rsp.err = mode_refuse;
          if (!mode_refuse && aon_req.wdata[1:0] != 2'd0 && busy_lag >= 0) begin
            fork
              begin
                repeat (busy_lag) @(negedge clk);
                mode_busy_in = 1'b1;
              end
            join_none
          end
          if (!mode_refuse && aon_req.wdata[1:0] != 2'd0 && stale_evt_lag >= 0) begin
            fork
              begin
                repeat (stale_evt_lag + 1) @(negedge clk);
                aon_irq_evt = 1'b1;
                @(negedge clk);
                aon_irq_evt = 1'b0;
              end
            join_none
          end
        end
        aon_done      = 1'b1;
        @(negedge clk);
        aon_done = 1'b0;
      end
    end
  end

  // SCHEDULER STUB
  // Records the mode-busy level that shp_pd_sched would read in every cycle the request waits.
  int pd_requests;
  int pd_delay;
  bit pd_busy_all;
  bit pd_busy_any;

  initial begin
    pd_stat.rsp = '0;
    pd_requests = 0;
    pd_delay    = 5;
    forever begin
      @(negedge clk);
      if (pd_cfg.req.valid && !pd_stat.rsp.done) begin
        pd_requests++;
        pd_busy_all = mode_busy_out;
        pd_busy_any = mode_busy_out;
        repeat (pd_delay) begin
          @(negedge clk);
          pd_busy_all &= mode_busy_out;
          pd_busy_any |= mode_busy_out;
        end
        check(pd_cfg.req.valid, "power request held until answered");
        pd_stat.rsp.done     = 1'b1;
        pd_stat.rsp.accepted = 1'b1;
        @(negedge clk);
        pd_stat.rsp = '0;
      end
    end
  end

  // PULSE COUNTERS
  int clk_we_count;
  int opp_we_count;
  int avs_we_count[2];
  int cnt_clr_count[8];
  int cnt_clr_wide;  // cycles with more than one clear, or a clear two cycles long
  logic [NUM_METERS-1:0] fail_clr_seen;
  logic                  ref_fail_clr_seen;

  always @(posedge clk) begin
    if (rst_n && clk_cfg.cfg_we) clk_we_count++;
    if (rst_n && |dvfs_cfg.opp_we) opp_we_count++;
    for (int r = 0; r < 2; r++) if (rst_n && avs_cfg.ctrl_we[r]) avs_we_count[r]++;
    for (int n = 0; n < 8; n++) if (rst_n && droop_cfg.cnt_clr[n]) cnt_clr_count[n]++;
    if (rst_n && !$onehot0(droop_cfg.cnt_clr)) cnt_clr_wide++;
    if (rst_n) fail_clr_seen |= mon_cfg.fail_clr;
    if (rst_n) ref_fail_clr_seen |= mon_cfg.ref_fail_clr;
  end

  // TESTS
  logic [31:0] rdata;
  bit          err;
  int          waits;

  task automatic test_reset_values();
    foreach (map[a]) begin
      if (map[a].acc == AccWO || map[a].acc == AccStatus || map[a].aon) continue;
      apb_read(a, rdata, err);
      check(!err, $sformatf("%s read without error", map[a].name));
      check(rdata == map[a].reset, $sformatf(
            "%s reset value %h, expected %h", map[a].name, rdata, map[a].reset));
    end
    check(pcap_cfg.en == '0 && pcap_cfg.period_us == 8'd10 && pcap_cfg.release_count == 4'd4
          && pcap_cfg.hyst == 4'd4 && pcap_cfg.timeout_us == 8'd20, "power-capping outputs at reset");
    for (int i = 0; i < 8; i++) begin
      check(pcap_cfg.energy[i] == 8'h10 && pcap_cfg.budget[i] == 32'hFFFF_FFFF, $sformatf(
            "energy %0d and budget %0d at reset", i, i));
    end
    check(droop_cfg.en == '0 && !droop_cfg.evt_irq_en && droop_cfg.hold == 8'd16
          && droop_cfg.step == 8'd16 && droop_cfg.limit_us == 16'd50 && droop_cfg.cnt_clr == '0,
          "droop outputs at reset");
    for (int n = 0; n < 8; n++) begin
      check(droop_cfg.margin[n] == 8'd8, $sformatf("droop margin %0d at reset", n));
    end
  endtask

  task automatic test_wait_states();
    apb(1'b0, 'h000, '0, rdata, err, waits);
    check(waits == 3, $sformatf("read takes 3 wait states, saw %0d", waits));
    apb(1'b1, 'h00C, 32'h0, rdata, err, waits);
    check(waits == 3, $sformatf("write takes 3 wait states, saw %0d", waits));
  endtask

  task automatic test_read_write();
    logic [31:0] value;
    logic [31:0] expected;
    int          count_before;
    int          avs_count_before;
    foreach (map[a]) begin
      if (map[a].acc != AccRW || map[a].aon) continue;
      for (int pass = 0; pass < 3; pass++) begin
        value = $urandom();
        if (pass == 1) value = ~value;
        if (a >= 'h200 && a < 'h2A0 && pass == 2) begin
          value[14:8] = 7'($urandom_range(1, 64));
          value[2:0]  = 3'(clock_rail((a - 'h200) / 4) == 1 ? 4 : 1);
        end
        if (a >= 'h380 && a < 'h450 && ((a - 'h380) % 16) == 0 && pass == 2) begin
          value = $urandom_range(0, window_max((a - 'h380) / 16));
        end
        if ((a == 'h058 || (a >= 'h500 && a < 'h50C) || a == 'h340) && pass == 2) begin
          value = $urandom_range(1, a == 'h058 ? 4 : 7);
        end
        if (is_avs_ctrl(a) && pass == 2) begin
          value[15:8]  = 8'($urandom_range(1, 255));
          value[19:16] = 4'($urandom_range(1, 15));
          value[26:24] = 3'($urandom_range(1, 7));
        end
        if (is_avs_win(a) && pass == 2) value = avs_win_legal();
        if (is_droop_ctrl(a) && pass == 2) value[31:24] = 8'($urandom_range(8, 255));
        if (a == 'hA04 && pass == 2) value[15:0] = 16'($urandom_range(1, 'hFFFF));
        if (is_pcap_ctrl(a) && pass == 2) value = pcap_ctrl_legal();
        count_before = clk_we_count;
        avs_count_before = avs_we_count[(a - 'h900) / 4 % 2];
        apb_write(a, value, err);
        check(err == value_refused(a, value), $sformatf(
              "%s write %h error %0d", map[a].name, value, err));
        if (!err) model_value[a] = value & map[a].mask;
        expected = model_value.exists(a) ? model_value[a] : map[a].reset;
        apb_read(a, rdata, err);
        check(!err && rdata == expected, $sformatf(
              "%s reads %h, expected %h", map[a].name, rdata, expected));
        if (a >= 'h200 && a < 'h2A0) begin
          check(clk_we_count == count_before + (value_refused(a, value) ? 0 : 1), $sformatf(
                "%s pulses cfg_we once per accepted write", map[a].name));
        end
        if (is_avs_ctrl(a)) begin
          check(avs_we_count[(a-'h900)/4] == avs_count_before + (value_refused(a, value) ? 0 : 1),
                $sformatf("%s pulses ctrl_we once per accepted write", map[a].name));
        end
      end
    end
  endtask

  task automatic test_outputs();
    apb_write('h348, 32'h0, err);

    // CLK_CFG pulse fields
    apb_write('h200 + 4 * 18, 32'h0000_0304, err);
    check(!err, "CLK_CFG NOC_CFG takes PLL2");
    fork
      apb_write('h200 + 4 * 5, 32'h0000_2A03, err);
      begin
        @(posedge clk iff clk_cfg.cfg_we);
        check(clk_cfg.cfg_idx == 5 && clk_cfg.cfg_src == SRC_PLL1 && clk_cfg.cfg_div == 42,
              "cfg_we carries index, source and divider");
      end
    join
    apb_write('h200 + 4 * 25, 32'h0000_0102, err);
    check(err, "HOST slice refuses PLL0");
    apb_write('h200 + 4 * 1, 32'h0000_0105, err);
    check(err, "cluster slice refuses PLL3");
    apb_write('h200 + 4 * 1, 32'h0000_4100, err);
    check(err, "divider 65 refused");
    apb_write('h200 + 4 * 1, 32'h0000_0006, err);
    check(err, "source 6 and divider 0 refused");

    // boundaries of the refused values
    apb_write('h058, 32'h4, err);
    check(!err, "RUSH_LIMIT 4 accepted");
    apb_write('h058, 32'h5, err);
    check(err, "RUSH_LIMIT 5 refused");
    apb_write('h058, 32'h0, err);
    check(!err, "RUSH_LIMIT 0 accepted");
    apb_write('h058, 32'h4, err);
    apb_write('h508, 32'h7, err);
    check(!err, "OPP_REQ 7 accepted");
    apb_write('h340, 32'd64, err);
    check(!err, "FAILOVER_DIV 64 accepted");
    apb_write('h340, 32'd65, err);
    check(err, "FAILOVER_DIV 65 refused");
    apb_write('h340, 32'd0, err);
    check(err, "FAILOVER_DIV 0 refused");
    apb_write('h340, 32'd1, err);
    check(!err && clk_cfg.failover_div == 1, "FAILOVER_DIV 1 drives the clock generator");
    apb_write('h200 + 4 * 39, 32'h0000_4005, err);
    check(!err, "OBS slice takes PLL3 with divider 64");
    apb_write('h200 + 4 * 17, 32'h0000_0105, err);
    check(err, "NOC slice refuses PLL3");
    apb_write('h200 + 4 * 16, 32'h0000_0104, err);
    check(err, "last cluster memory slice refuses PLL2");
    apb_write('h200 + 4 * 24, 32'h0000_0104, err);
    check(!err, "DMA_CFG slice takes PLL2");
    apb_write('h200 + 4 * 0, 32'h0000_0103, err);
    check(err, "SYS slice refuses PLL1");

    // OPP request pulse
    fork
      apb_write('h504, 32'h6, err);
      begin
        @(posedge clk iff |dvfs_cfg.opp_we);
        check(dvfs_cfg.opp_we == 3'b010 && dvfs_cfg.opp_req[1] == 6, "opp_we for the NOC rail");
      end
    join
    apb_write('h500, 32'h8, err);
    check(err, "OPP_REQ 8 refused");
    apb_read('h500, rdata, err);
    check(rdata == model_value['h500], "refused OPP_REQ leaves the value");

    // configuration structs follow the registers
    apb_write('h05C, 32'h1234, err);
    check(pd_cfg.pwrgood_cnt == 16'h1234, "pwrgood_cnt drives the power units");
    apb_write('h604 + 'h80 * 2 + 'h10 * 3, 32'h0312_3415, err);
    check(
        dvfs_cfg.table_entry[2][3].pll.refdiv == 6'h15 && dvfs_cfg.table_entry[2][3].pll.fbdiv == 12'h234
          && dvfs_cfg.table_entry[2][3].pll.postdiv == 3'd3,
        "OPP_PLL fields reach the rail table");
    apb_write('h804 + 0, 32'h11_222_333, err);
    check(
        therm_cfg.trip[1].warn == 12'h333 && therm_cfg.trip[1].crit == 12'h222
          && therm_cfg.trip[1].hyst == 8'h11,
        "THERM_TRIP fields");
    apb_write('h820, 32'h00_0004, err);
    check(therm_cfg.map[0] == 3'b100 && therm_cfg.map[1] == 3'b000, "THERM_MAP sensor 0 to SOC");
    apb_write('h394, 32'h5555_4444, err);
    check(!err && mon_cfg.meter[1].lo == 16'h4444 && mon_cfg.meter[1].hi == 16'h5555, "MON_LIMIT1");
    apb_write('h348, 32'h0002, err);
    apb_write('h394, 32'h0, err);
    check(err, "MON_LIMIT of an enabled meter refused");
    apb_write('h384, 32'h0, err);
    check(!err, "MON_LIMIT of a disabled meter accepted");
    apb_write('h348, 32'h0, err);
  endtask

  task automatic test_errors();
    int addr;
    int unmapped;
    // unmapped and misaligned
    unmapped = 0;
    for (int i = 0; i < 200; i++) begin
      addr = $urandom_range(0, 'hFFF);
      if (i % 3 == 0) addr = addr & ~3;
      if (map.exists(addr)) continue;
      unmapped++;
      apb_read(addr, rdata, err);
      check(err && rdata == 0, $sformatf("read of unmapped %h fails", addr));
      apb_write(addr, $urandom(), err);
      check(err, $sformatf("write of unmapped %h fails", addr));
    end
    check(unmapped > 50, "enough unmapped addresses tried");
    check(aon_requests == 0, "nothing unmapped reached the window");

    // read-only
    foreach (map[a]) begin
      if (!(map[a].acc inside {AccRO, AccStatus}) || map[a].aon) continue;
      apb_write(a, 32'hFFFF_FFFF, err);
      check(err, $sformatf("write to read-only %s fails", map[a].name));
    end
    apb_read('h000, rdata, err);
    check(rdata == 32'h5348_0100, "ID unchanged");

    // strobes
    apb_write('h074, 32'hFFFF_FFFF, err, 4'h7);
    check(err, "partial strobe refused");
    apb_read('h074, rdata, err);
    check(rdata == (model_value.exists('h074) ? model_value['h074] : 0),
          "partial strobe changed nothing");
    apb_write('h040, 32'h1, err, 4'h1);
    check(err && !pd_cfg.req.valid, "partial strobe on PD_REQ_SET makes no request");

    // write-only reads 0
    apb_read('h040, rdata, err);
    check(!err && rdata == 0, "PD_REQ_SET reads 0");
  endtask

  // MON_WINDOW above the meter's longest window is refused, the limit itself is accepted
  task automatic test_mon_window_limit();
    logic [31:0] held;
    apb_write('h348, 32'h0, err);
    for (int m = 0; m < 13; m++) begin
      int addr;
      addr = 'h380 + 16 * m;
      apb_write(addr, window_max(m), err);
      check(!err, $sformatf("MON_WINDOW%0d at its longest window accepted", m));
      apb_read(addr, held, err);
      apb_write(addr, window_max(m) + 1, err);
      check(err, $sformatf("MON_WINDOW%0d one cycle longer refused", m));
      apb_write(addr, 32'hFFFF_0000 | (window_max(m) + 1), err);
      check(err, $sformatf("MON_WINDOW%0d refused on the field, upper bits ignored", m));
      apb_read(addr, rdata, err);
      check(rdata == held && rdata == window_max(m), $sformatf(
            "MON_WINDOW%0d keeps its value after a refusal", m));
      check(mon_cfg.meter[m].window == 16'(window_max(m)), $sformatf(
            "MON_WINDOW%0d output holds the accepted window", m));
      apb_write(addr, 32'h7D0, err);
      model_value[addr] = 32'h7D0;
    end
  endtask

  task automatic test_lock();
    int count_before;
    int avs_count_before;
    // LOCK is W1S and each group refuses writes
    apb_write('h004, 32'h1, err);
    apb_read('h004, rdata, err);
    check(rdata == 32'h1, "LOCK CLK set");
    apb_write('h004, 32'h0, err);
    apb_read('h004, rdata, err);
    check(rdata == 32'h1, "LOCK bits cannot be cleared");
    count_before = clk_we_count;
    apb_write('h204, 32'h0000_0201, err);
    check(err && clk_we_count == count_before, "locked CLK_CFG refused without a pulse");
    apb_write('h340, 32'h8, err);
    check(err, "locked FAILOVER_DIV refused");
    count_before = aon_requests;
    apb_write('h160, 32'h10, err);
    check(err && aon_requests == count_before, "locked RO_TRIM refused count_before the crossing");
    apb_write('h108, 32'h1, err);
    check(!err && aon_requests == count_before + 1, "RST_CFG still open");
    avs_count_before = avs_we_count[0];
    apb_write('h900, 32'h0101_0101, err);
    check(!err && avs_we_count[0] == avs_count_before + 1, "AVS_CTRL open while CLK is locked");
    model_value['h900] = 32'h0101_0101;
    apb_write('h004, 32'h10, err);
    apb_read('h004, rdata, err);
    check(rdata == 32'h11, "LOCK AVS set");
    avs_count_before = avs_we_count[0];
    apb_write('h900, 32'h0203_0405, err);
    check(err && avs_we_count[0] == avs_count_before, "locked AVS_CTRL refused without a pulse");
    check(avs_cfg.rail[0].en && avs_cfg.rail[0].period_us == 1 && avs_cfg.rail[0].down_count == 1
          && avs_cfg.rail[0].step_up == 1, "locked AVS_CTRL keeps its output");
    apb_write('h914, 32'h0030_2010, err);
    check(err, "locked AVS_WIN refused with a legal window");
    apb_write('h934, 32'h0000_0010, err);
    check(err && avs_cfg.cpm_timeout_us == 16'(model_value.exists('h934) ? model_value['h934] : 4),
          "locked CPM_TIMEOUT refused");
    apb_write('h950, 32'hFF, err);
    check(!err, "AVS_ERR is not in the lock group");
    apb_write('hA24, 32'h0000_0013, err);
    check(!err && droop_cfg.margin[1] == 8'h13, "DROOP_MARGIN open while CLK and AVS are locked");
    apb_write('h004, 32'h6E, err);
    apb_read('h004, rdata, err);
    check(rdata == 32'h7F, "every group locked");
    foreach (map[a]) begin
      if (map[a].lock < 0 || map[a].acc != AccRW) continue;
      count_before = aon_requests;
      apb_write(a, 32'h0000_0101, err);
      check(err, $sformatf("locked %s refused", map[a].name));
      check(aon_requests == count_before, $sformatf("locked %s not forwarded", map[a].name));
      if (!map[a].aon) begin
        apb_read(a, rdata, err);
        check(rdata == (model_value.exists(a) ? model_value[a] : map[a].reset), $sformatf(
              "locked %s unchanged", map[a].name));
      end
    end
    apb_write('h058, 32'h2, err);
    check(!err, "RUSH_LIMIT has no lock group");
    apb_write('h500, 32'h1, err);
    check(!err, "OPP_REQ has no lock group");
  endtask

  task automatic test_aon_window();
    int count_before;
    count_before = aon_requests;
    apb(1'b0, 'h144, '0, rdata, err, waits);
    check(!err && rdata == {20'hA0A00, 12'h144}, "window read returns the always-on data");
    check(aon_requests == count_before + 1 && !aon_last_write && aon_last_addr == 12'h144,
          "window read forwarded once");
    check(waits >= 6, $sformatf("window access waits for the crossing (%0d)", waits));
    apb_write('h154, 32'hCAFE_F00D, err);
    check(!err && aon_last_write && aon_last_addr == 12'h154 && aon_last_wdata == 32'hCAFE_F00D,
          "window write forwarded with its data");
    apb_write('h100, 32'h3, err);
    check(err, "always-on error returned as PSLVERR");
    count_before = aon_requests;
    apb_write('h144, 32'h1, err);
    check(err && aon_requests == count_before,
          "read-only window register refused count_before the crossing");
    apb_read('h110, rdata, err);
    check(err && aon_requests == count_before,
          "unmapped window offset refused count_before the crossing");
    apb_write('h14C, 32'h1, err, 4'hC);
    check(err && aon_requests == count_before, "window strobe refused count_before the crossing");
  endtask

  task automatic test_pd_request();
    int requests;
    requests = pd_requests;
    pd_delay = 12;
    apb(1'b1, 'h040, 32'h0100_0008, rdata, err, waits);
    check(!err && pd_requests == requests + 1, "PD_REQ_SET makes one request");
    check(waits >= 12 + 3, $sformatf("PREADY held until the scheduler answers (%0d)", waits));
    pd_delay = 3;
    fork
      apb_write('h044, 32'h00FF_0001, err);
      begin
        @(posedge clk iff pd_cfg.req.valid);
        check(!pd_cfg.req.power_off && !pd_cfg.req.exact && pd_cfg.req.mask == 24'hFF_0001,
              "PD_REQ_CLR request fields");
      end
    join
    fork
      apb_write('h040, 32'h0000_0300, err);
      begin
        @(posedge clk iff pd_cfg.req.valid);
        check(pd_cfg.req.power_off && !pd_cfg.req.exact && pd_cfg.req.mask == 24'h00_0300,
              "PD_REQ_SET request fields");
      end
    join
    @(negedge clk);
    check(!pd_cfg.req.valid, "request dropped after the answer");
  endtask

  // PD_REQ AGAINST SYS_MODE
  // One APB transfer whose setup phase is in the cycle after the call; returns in the cycle
  // PREADY is seen, so the next setup phase can follow in the next cycle.
  task automatic apb_back_to_back(input bit write, input int addr, input logic [31:0] wdata,
                                  output bit err);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = APB_ADDR_W'(addr);
    pwdata  = wdata;
    pstrb   = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    forever begin
      @(negedge clk);
      if (pready) break;
    end
    err = pslverr;
  endtask

  // SYS_MODE write, then PD_REQ_SET whose setup phase comes offset idle cycles after the end of
  // the SYS_MODE access phase. Returns the levels seen while the request waited.
  task automatic mode_then_request(input logic [1:0] mode, input int offset, output bit mode_err,
                                   output bit busy_all, output bit busy_any);
    bit pd_err;
    int requests;
    requests = pd_requests;
    @(negedge clk);
    apb_back_to_back(1'b1, 'h140, 32'(mode), mode_err);
    repeat (offset + 1) begin
      @(negedge clk);
      psel    = 1'b0;
      penable = 1'b0;
    end
    apb_back_to_back(1'b1, 'h040, 32'h0000_0010, pd_err);
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    check(!pd_err && pd_requests == requests + 1, "PD_REQ_SET after SYS_MODE makes one request");
    busy_all = pd_busy_all;
    busy_any = pd_busy_any;
  endtask

  // The FSM back in ACTIVE: the crossed level drops and the SYS_MODE event follows.
  task automatic mode_back_to_active();
    @(negedge clk);
    mode_busy_in = 1'b0;
    repeat (3) @(negedge clk);
    aon_irq_evt = 1'b1;
    @(negedge clk);
    aon_irq_evt = 1'b0;
    repeat (3) @(negedge clk);
  endtask

  task automatic test_mode_requests();
    bit mode_err;
    bit busy_all;
    bit busy_any;
    pd_delay = 4;

    // An accepted entry refuses every later request, whenever the crossed level arrives
    foreach (busy_lag_set[l]) begin
      for (int offset = 0; offset <= 4; offset++) begin
        for (int mode = 1; mode <= 3; mode++) begin
          busy_lag = busy_lag_set[l];
          mode_then_request(2'(mode), offset, mode_err, busy_all, busy_any);
          check(!mode_err && busy_all, $sformatf(
                "mode %0d, busy after %0d cycles: request at offset %0d seen while busy",
                mode, busy_lag, offset));
          if (busy_lag < 0) begin
            check(mode_busy_out, "hold kept while the busy level has not been seen");
          end
          mode_back_to_active();
          check(!mode_busy_out, $sformatf("mode %0d, busy after %0d cycles: hold ends in ACTIVE",
                                          mode, busy_lag));

          // Exit: the first request after the FSM is back in ACTIVE is taken
          mode_then_request(2'(0), 0, mode_err, busy_all, busy_any);
          check(!mode_err && !busy_any, $sformatf(
                "mode %0d: first request back in ACTIVE seen while busy", mode));
        end
      end
    end

    // A refused entry, or ACTIVE written in ACTIVE, refuses nothing
    busy_lag = 0;
    mode_refuse = 1'b1;
    for (int offset = 0; offset <= 4; offset++) begin
      mode_then_request(2'd3, offset, mode_err, busy_all, busy_any);
      check(mode_err && !busy_any, $sformatf("refused SYS_MODE, offset %0d: request refused",
                                             offset));
    end
    mode_refuse = 1'b0;
    for (int offset = 0; offset <= 4; offset++) begin
      mode_then_request(2'd0, offset, mode_err, busy_all, busy_any);
      check(!mode_err && !busy_any, $sformatf("ACTIVE in ACTIVE, offset %0d: request refused",
                                              offset));
    end

    // The hold ends on the level, and the refusal then follows the level alone
    busy_lag = 1;
    mode_then_request(2'd1, 0, mode_err, busy_all, busy_any);
    check(busy_all && mode_busy_out, "IDLE entry: refused");
    @(negedge clk);
    mode_busy_in = 1'b0;
    @(negedge clk);
    check(!mode_busy_out, "hold ended once the level was seen");
    aon_irq_evt = 1'b1;
    @(negedge clk);
    aon_irq_evt = 1'b0;

    // An event of an earlier transition that crosses after the acknowledge keeps the hold until
    // the busy level of the new entry is seen
    busy_lag = 6;
    for (int lag = 0; lag <= 2; lag++) begin
      stale_evt_lag = lag;
      mode_then_request(2'd1, 0, mode_err, busy_all, busy_any);
      check(!mode_err && busy_all, $sformatf(
            "event %0d cycles after the acknowledge: request seen while busy", lag));
      stale_evt_lag = -1;
      mode_back_to_active();
      check(!mode_busy_out, "hold ends in ACTIVE after an early event");
    end

    // An entry whose busy level is never seen ends its hold on its own event
    busy_lag = -1;
    mode_then_request(2'd2, 0, mode_err, busy_all, busy_any);
    check(!mode_err && busy_all, "unseen busy level: request refused");
    aon_irq_evt = 1'b1;
    @(negedge clk);
    aon_irq_evt = 1'b0;
    repeat (2) @(negedge clk);
    check(!mode_busy_out, "unseen busy level: hold ends on the event");
    pd_delay = 5;
  endtask

  task automatic pulse_events(input dom_vec_t done, input dom_vec_t deny, input dom_vec_t timeout);
    @(negedge clk);
    pd_stat.done_evt = done;
    pd_deny_evt      = deny;
    pd_timeout_evt   = timeout;
    @(negedge clk);
    pd_stat.done_evt = '0;
    pd_deny_evt      = '0;
    pd_timeout_evt   = '0;
    repeat (3) @(negedge clk);
  endtask

  task automatic test_events();
    apb_write('h00C, 32'h0, err);
    apb_write('h008, 32'h7FF, err);
    check(!irq, "no interrupt while disabled");

    // PD_DONE and its interrupt
    pulse_events(24'h00_0081, '0, '0);
    apb_read('h050, rdata, err);
    check(rdata == 32'h81, "PD_DONE flags set by done events");
    apb_read('h008, rdata, err);
    check(rdata == 32'h1, "IRQ_STATUS PD_DONE set");
    check(!irq, "disabled cause keeps irq low");
    apb_write('h00C, 32'h1, err);
    repeat (3) @(negedge clk);
    check(irq, "enabled cause raises irq");
    apb_write('h050, 32'h01, err);
    apb_read('h050, rdata, err);
    check(rdata == 32'h80, "PD_DONE W1C clears only written bits");
    check(irq, "clearing the unit flag keeps IRQ_STATUS");
    apb_write('h008, 32'h1, err);
    repeat (3) @(negedge clk);
    check(!irq, "W1C of IRQ_STATUS drops irq");

    // PD_ERR from domain controllers, lowest domain wins and brings its source
    for (int d = 0; d < NUM_DOMAINS; d++) pd_dom_src[d] = REQ_MODE;
    pd_dom_src[5] = REQ_HOT;
    pulse_events('0, 24'h10_0400, 24'h00_0020);
    apb_read('h04C, rdata, err);
    check(rdata == 32'h0005_030C, $sformatf(
          "PD_ERR deny and timeout, domain 5, src hot shutdown (%h)", rdata));
    pd_dom_src[5] = REQ_FW;
    pulse_events('0, 24'h00_0000, 24'h00_0020);
    apb_read('h04C, rdata, err);
    check(rdata == 32'h0005_000C, $sformatf("PD_ERR timeout, domain 5, src firmware (%h)", rdata));

    // Release chain timeout: CHAIN with the domain it waited for
    apb_write('h04C, 32'h1F, err);
    apb_write('h008, 32'h7FF, err);
    @(negedge clk);
    chain_err_evt = 1'b1;
    chain_err_dom = 5'd9;
    @(negedge clk);
    chain_err_evt = 1'b0;
    repeat (3) @(negedge clk);
    apb_read('h04C, rdata, err);
    check(rdata == 32'h0009_0210, $sformatf("PD_ERR CHAIN, domain 9, src system mode (%h)", rdata));
    apb_read('h008, rdata, err);
    check(rdata == 32'h2, $sformatf("IRQ_STATUS PD_ERR from the chain alone (%h)", rdata));
    // A domain controller event in the same cycle names its own domain
    @(negedge clk);
    chain_err_evt = 1'b1;
    chain_err_dom = 5'd12;
    pd_deny_evt   = 24'h00_0040;
    @(negedge clk);
    chain_err_evt = 1'b0;
    pd_deny_evt   = '0;
    repeat (3) @(negedge clk);
    apb_read('h04C, rdata, err);
    check(rdata == 32'h0006_0214, $sformatf("PD_ERR CHAIN and DENY, domain 6 (%h)", rdata));
    apb_write('h04C, 32'h10, err);
    apb_read('h04C, rdata, err);
    check(rdata == 32'h0006_0204, $sformatf("PD_ERR W1C of CHAIN alone (%h)", rdata));
    // scheduler event takes priority and sets the source
    @(negedge clk);
    pd_stat.err_evt     = 1'b1;
    pd_stat.err.dep     = 1'b1;
    pd_stat.err.state   = 1'b0;
    pd_stat.err.deny    = 1'b0;
    pd_stat.err.timeout = 1'b0;
    pd_stat.err.src     = REQ_BOOT;
    pd_stat.err.domain  = 5'd17;
    pd_deny_evt         = 24'h00_0001;
    @(negedge clk);
    pd_stat.err_evt = 1'b0;
    pd_deny_evt     = '0;
    repeat (3) @(negedge clk);
    apb_read('h04C, rdata, err);
    check(rdata == 32'h0011_0105, $sformatf(
          "PD_ERR dep from the scheduler, src boot, domain 17 (%h)", rdata));
    apb_write('h04C, 32'hFFFF_FFFF, err);
    apb_read('h04C, rdata, err);
    check(rdata == 32'h0011_0100, "PD_ERR W1C clears flags and keeps source and domain");
    apb_read('h008, rdata, err);
    check(rdata[1], "IRQ_STATUS PD_ERR set");

    // LPI, clock, DVFS, thermal and always-on causes
    @(negedge clk);
    pd_stat.lpi_timeout_evt = 24'h80_0000;
    pd_stat.lpi_forced_evt = 24'h00_0002;
    mon_stat.fail_evt = 13'h1001;
    mon_stat.ref_fail_evt = 1'b1;
    dvfs_stat.done_evt = 3'b100;
    dvfs_stat.err_evt = 3'b110;
    dvfs_stat.err[1] = '{
        switch_timeout: 1'b0,
        lock_timeout: 1'b0,
        lock_lost: 1'b1,
        vreg_timeout: 1'b1,
        refused: 1'b0
    };
    dvfs_stat.err[2] = '{
        switch_timeout: 1'b1,
        lock_timeout: 1'b0,
        lock_lost: 1'b0,
        vreg_timeout: 1'b0,
        refused: 1'b1
    };
    therm_stat.warn_evt = 1'b1;
    therm_stat.crit_evt = 1'b1;
    therm_stat.fault_evt = 1'b1;
    aon_irq_evt = 1'b1;
    @(negedge clk);
    pd_stat.lpi_timeout_evt = '0;
    pd_stat.lpi_forced_evt  = '0;
    mon_stat.fail_evt       = '0;
    mon_stat.ref_fail_evt   = 1'b0;
    dvfs_stat.done_evt      = '0;
    dvfs_stat.err_evt       = '0;
    therm_stat.warn_evt     = 1'b0;
    therm_stat.crit_evt     = 1'b0;
    therm_stat.fault_evt    = 1'b0;
    aon_irq_evt             = 1'b0;
    repeat (3) @(negedge clk);
    apb_read('h06C, rdata, err);
    check(rdata == 32'h80_0000, "LPI_ERR");
    apb_read('h070, rdata, err);
    check(rdata == 32'h2, "LPI_FORCED");
    apb_read('h344, rdata, err);
    check(rdata == 32'h3001, "CLK_FAIL with the reference-loss bit");
    apb_read('h524, rdata, err);
    check(rdata == 32'h4, "DVFS_DONE");
    apb_read('h520, rdata, err);
    check(rdata == 32'h4860, $sformatf(
          "DVFS_ERR rail 1 lost and regulator, rail 2 refused and switch timeout (%h)", rdata));
    apb_write('h520, 32'h4000, err);
    apb_read('h520, rdata, err);
    check(rdata == 32'h0860, $sformatf("DVFS_ERR W1C of SWITCH_TIMEOUT alone (%h)", rdata));
    apb_read('h008, rdata, err);
    check(rdata == 32'h3FE, $sformatf("IRQ_STATUS every other cause (%h)", rdata));
    fail_clr_seen = '0;
    ref_fail_clr_seen = 1'b0;
    apb_write('h344, 32'h1000, err);
    apb_read('h344, rdata, err);
    check(rdata == 32'h2001, "CLK_FAIL W1C");
    check(fail_clr_seen == 13'h1000, "CLK_FAIL W1C pulses fail_clr of that meter only");
    check(!ref_fail_clr_seen, "CLK_FAIL W1C of a meter leaves the reference flag");
    apb_write('h344, 32'h2000, err);
    apb_read('h344, rdata, err);
    check(rdata == 32'h0001, "CLK_FAIL W1C of the reference bit");
    check(ref_fail_clr_seen, "CLK_FAIL bit 13 pulses the reference-loss clear");
    apb_write('h00C, 32'h200, err);
    repeat (3) @(negedge clk);
    check(irq, "SYS_MODE cause raises irq");
    apb_write('h008, 32'h7FF, err);
    apb_write('h00C, 32'h0, err);

    // set wins over a clear in the same cycle
    fork
      apb_write('h050, 32'h80, err);
      begin
        @(posedge clk iff u_dut.apb_state_q == u_dut.ApbExec);
        @(negedge clk);
        pd_stat.done_evt = 24'h00_0080;
        @(negedge clk);
        pd_stat.done_evt = '0;
      end
    join
    repeat (3) @(negedge clk);
    apb_read('h050, rdata, err);
    check(rdata[7], "an event next to a W1C is kept");
  endtask

  // PD_ERR.TRIM
  // A scheduler event whose trim flag marks a power-up that a trim fault ended in FAULT.
  task automatic pulse_trim(input int domain, input req_src_e src, input dom_vec_t deny);
    @(negedge clk);
    pd_stat.err_evt = 1'b1;
    pd_stat.err = '{
        dep: 1'b0,
        state: 1'b0,
        deny: 1'b0,
        timeout: 1'b0,
        trim: 1'b1,
        src: src,
        domain: DOM_IDX_W'(domain)
    };
    pd_deny_evt = deny;
    @(negedge clk);
    pd_stat.err_evt = 1'b0;
    pd_stat.err     = '0;
    pd_deny_evt     = '0;
  endtask

  task automatic test_pd_err_trim();
    int offset;
    bit kept;
    apb_write('h04C, 32'hFF, err);
    apb_write('h008, 32'hFFF, err);
    apb_write('h00C, 32'h2, err);
    repeat (3) @(negedge clk);
    check(!irq, "PD_ERR cause clear, irq low");

    // Set, with the domain and source of the event, and the interrupt in the third cycle
    pulse_trim(13, REQ_MODE, '0);
    check(!irq, "irq low one cycle after the trim event");
    @(negedge clk);
    check(!irq, "irq low two cycles after the trim event");
    @(negedge clk);
    check(irq, "irq high in the third cycle after the trim event");
    apb_read('h04C, rdata, err);
    check(!err && rdata == 32'h000D_0220, $sformatf(
          "PD_ERR TRIM, domain 13, src system mode (%h)", rdata));
    apb_read('h008, rdata, err);
    check(rdata == 32'h2, $sformatf("IRQ_STATUS PD_ERR alone from the trim event (%h)", rdata));

    // W1C of the other flags leaves TRIM, W1C of TRIM keeps the domain and source
    apb_write('h04C, 32'hFFFF_FFDF, err);
    apb_read('h04C, rdata, err);
    check(rdata == 32'h000D_0220, $sformatf(
          "PD_ERR W1C of the other flags keeps TRIM (%h)", rdata));
    apb_write('h04C, 32'h20, err);
    apb_read('h04C, rdata, err);
    check(rdata == 32'h000D_0200, $sformatf(
          "PD_ERR W1C of TRIM keeps source and domain (%h)", rdata));
    check(irq, "clearing PD_ERR.TRIM keeps the interrupt");
    apb_write('h008, 32'h2, err);
    repeat (2) @(negedge clk);
    check(!irq, "W1C of the PD_ERR cause drops irq");

    // A domain controller deny in the same cycle sets DENY, and the scheduler event names the
    // domain and source
    for (int d = 0; d < NUM_DOMAINS; d++) pd_dom_src[d] = REQ_FW;
    pulse_trim(3, REQ_HOT, 24'h00_0004);
    repeat (3) @(negedge clk);
    apb_read('h04C, rdata, err);
    check(rdata == 32'h0003_0324, $sformatf("PD_ERR TRIM and DENY, domain 3, src hot (%h)", rdata));
    apb_write('h04C, 32'hFF, err);

    // Set wins. The event is driven offset falling edges after the fork, and the write is set up
    // at the first. The flag is set at the second rising edge after the event is driven, and the
    // write clears at the end of its second access cycle, the fourth rising edge after the fork.
    // The two meet at offset 2.
    for (offset = 0; offset < 6; offset++) begin
      apb_write('h04C, 32'hFF, err);
      apb_write('h008, 32'hFFF, err);
      fork
        apb_write('h04C, 32'h20, err);
        begin
          repeat (offset) @(negedge clk);
          pd_stat.err_evt = 1'b1;
          pd_stat.err = '{
              dep: 1'b0,
              state: 1'b0,
              deny: 1'b0,
              timeout: 1'b0,
              trim: 1'b1,
              src: REQ_BOOT,
              domain: DOM_IDX_W'(20)
          };
          @(negedge clk);
          pd_stat.err_evt = 1'b0;
          pd_stat.err     = '0;
        end
      join
      repeat (3) @(negedge clk);
      kept = offset >= 2;
      apb_read('h04C, rdata, err);
      check(rdata == (kept ? 32'h0014_0120 : 32'h0014_0100), $sformatf(
            "PD_ERR TRIM with the event at offset %0d reads %h, expected TRIM %0b", offset, rdata,
            kept));
      apb_read('h008, rdata, err);
      check(rdata == 32'h2, $sformatf("IRQ_STATUS PD_ERR at offset %0d (%h)", offset, rdata));
    end
    apb_write('h04C, 32'hFF, err);
    apb_write('h008, 32'hFFF, err);
    apb_write('h00C, 32'h0, err);
  endtask

  task automatic test_status();
    for (int c = 0; c < NUM_CLOCKS; c++) begin
      slice_stat[c].src      = clk_src_e'(c % 6);
      slice_stat[c].div      = DIV_W'(c + 1);
      slice_stat[c].busy     = c[0];
      slice_stat[c].failover = c[1];
      slice_stat[c].parked   = c[2];
      slice_stat[c].gated    = c[3];
    end
    for (int d = 0; d < NUM_DOMAINS; d++) pd_stat.state[d] = 4'(d % 15);
    pd_stat.target = 24'hA5_5A5A;
    for (int m = 0; m < NUM_METERS; m++) mon_stat.count[m] = 16'(m * 1000 + 7);
    mon_stat.fail = 13'h0003;
    mon_stat.lost = 13'h0002;
    for (int r = 0; r < NUM_RAILS; r++) begin
      dvfs_stat.rail[r] = '{cur: 3'(r + 1), target: 3'(r + 4), busy: r[0], active_pll: r[1]};
    end
    for (int s = 0; s < NUM_SENSORS; s++) therm_stat.temp[s] = 12'(s * 300 + 1);
    therm_stat.warn  = 8'h81;
    therm_stat.crit  = 8'h42;
    therm_stat.fault = 8'h24;
    @(negedge clk);
    for (int c = 0; c < NUM_CLOCKS; c += 7) begin
      apb_read('h2A0 + 4 * c, rdata, err);
      check(rdata == {12'h0, c[3], c[2], c[1], c[0], 1'b0, 7'(c + 1), 5'h0, 3'(c % 6)}, $sformatf(
            "CLK_STAT%0d %h", c, rdata));
    end
    for (int d = 0; d < NUM_DOMAINS; d += 5) begin
      apb_read('h080 + 4 * d, rdata, err);
      check(rdata == {23'h0, pd_stat.target[d], 4'h0, 4'(d % 15)}, $sformatf("PD_STAT%0d", d));
    end
    apb_read('h054, rdata, err);
    check(rdata == 32'h0000_4000, "PD_FAULT marks domains in FAULT");
    apb_read('h048, rdata, err);
    check(rdata == 32'hA5_5A5A, "PD_TARGET");
    apb_read('h388 + 16 * 1, rdata, err);
    check(rdata == {14'h0, 1'b1, 1'b1, 16'd1007}, "MON_COUNT1 with fail and lost");
    apb_read('h388 + 16 * 12, rdata, err);
    check(rdata == {16'h0, 16'd12007}, "MON_COUNT12");
    apb_read('h514, rdata, err);
    check(rdata == 32'h0000_0152, $sformatf("OPP_STAT1 (%h)", rdata));
    apb_read('h828, rdata, err);
    check(rdata == 32'h0024_4281, "THERM_STAT");
    apb_read('h84C, rdata, err);
    check(rdata == 32'd901, "THERM_TEMP3");
  endtask

  // AVS CONFIGURATION
  task automatic avs_ctrl_refused(input int rail, input logic [31:0] value, input string what);
    logic [31:0] previous;
    int          pulses;
    apb_read('h900 + 4 * rail, previous, err);
    pulses = avs_we_count[rail];
    apb_write('h900 + 4 * rail, value, err);
    check(err, $sformatf("AVS_CTRL%0d %s refused", rail, what));
    apb_read('h900 + 4 * rail, rdata, err);
    check(rdata == previous && avs_we_count[rail] == pulses, $sformatf(
          "refused AVS_CTRL%0d (%s) changes nothing and sends no pulse", rail, what));
  endtask

  task automatic avs_win_write(input int rail, input logic [7:0] crit, input logic [7:0] lo,
                               input logic [7:0] hi, input bit refused);
    logic [31:0] previous;
    apb_read('h910 + 4 * rail, previous, err);
    apb_write('h910 + 4 * rail, {8'hA5, hi, lo, crit}, err);
    check(err == refused, $sformatf(
          "AVS_WIN%0d crit %0d lo %0d hi %0d error %0d", rail, crit, lo, hi, err));
    apb_read('h910 + 4 * rail, rdata, err);
    if (refused) begin
      check(rdata == previous, $sformatf("refused AVS_WIN%0d changes nothing", rail));
    end else begin
      check(rdata == {8'h0, hi, lo, crit}, $sformatf("AVS_WIN%0d reads back %h", rail, rdata));
      check(avs_cfg.rail[rail].crit == crit && avs_cfg.rail[rail].lo == lo
            && avs_cfg.rail[rail].hi == hi, $sformatf("AVS_WIN%0d drives the loop", rail));
    end
  endtask

  task automatic test_avs_outputs();
    int pulses[2];
    for (int r = 0; r < 2; r++) begin
      // an accepted write pulses ctrl_we of its rail once, with the new values
      pulses = avs_we_count;
      fork
        apb_write('h900 + 4 * r, 32'hF509_3701, err);
        begin
          @(posedge clk iff avs_cfg.ctrl_we != '0);
          check(avs_cfg.ctrl_we == 2'(1 << r), $sformatf("ctrl_we of rail %0d alone", r));
          check(avs_cfg.rail[r].en && avs_cfg.rail[r].period_us == 8'h37
                && avs_cfg.rail[r].down_count == 4'd9 && avs_cfg.rail[r].step_up == 3'd5,
                $sformatf("ctrl_we of rail %0d carries the written AVS_CTRL", r));
          @(posedge clk);
          check(avs_cfg.ctrl_we == '0, "ctrl_we lasts one cycle");
        end
      join
      check(!err, $sformatf("AVS_CTRL%0d accepted", r));
      check(avs_we_count[r] == pulses[r] + 1 && avs_we_count[1-r] == pulses[1-r], $sformatf(
            "one ctrl_we pulse for AVS_CTRL%0d", r));
      apb_read('h900 + 4 * r, rdata, err);
      check(rdata == 32'h0509_3701, $sformatf("AVS_CTRL%0d reads back %h", r, rdata));

      // a zero field is refused
      avs_ctrl_refused(r, 32'h0509_0001, "PERIOD 0");
      avs_ctrl_refused(r, 32'h0500_3701, "DOWN_COUNT 0");
      avs_ctrl_refused(r, 32'h0009_3701, "STEP_UP 0");
      avs_ctrl_refused(r, 32'h0000_0000, "all zero");
      avs_ctrl_refused(r, 32'hF8F0_00FE, "all fields 0, other bits set");

      // the smallest and largest legal values
      apb_write('h900 + 4 * r, 32'h0101_0100, err);
      check(!err && avs_cfg.rail[r].period_us == 1 && avs_cfg.rail[r].down_count == 1
            && avs_cfg.rail[r].step_up == 1 && !avs_cfg.rail[r].en, $sformatf(
            "AVS_CTRL%0d takes 1 in every field", r));
      apb_write('h900 + 4 * r, 32'hFFFF_FFFF, err);
      apb_read('h900 + 4 * r, rdata, err);
      check(rdata == 32'h070F_FF01, $sformatf("AVS_CTRL%0d takes its largest fields", r));

      // windows
      pulses = avs_we_count;
      avs_win_write(r, 8'd0, 8'd1, 8'd2, 1'b0);
      avs_win_write(r, 8'd253, 8'd254, 8'd255, 1'b0);
      avs_win_write(r, 8'd5, 8'd5, 8'd9, 1'b1);
      avs_win_write(r, 8'd1, 8'd5, 8'd5, 1'b1);
      avs_win_write(r, 8'd9, 8'd5, 8'd20, 1'b1);
      avs_win_write(r, 8'd1, 8'd5, 8'd4, 1'b1);
      avs_win_write(r, 8'd0, 8'd0, 8'd0, 1'b1);
      avs_win_write(r, 8'd8, 8'd16, 8'd32, 1'b0);
      check(avs_we_count == pulses, "AVS_WIN writes send no ctrl_we");

      // limits
      apb_write('h920 + 4 * r, 32'hFFFF_FFFF, err);
      apb_read('h920 + 4 * r, rdata, err);
      check(!err && rdata == 32'h1F1F && avs_cfg.rail[r].max_down == 5'd31
            && avs_cfg.rail[r].max_up == 5'd31, $sformatf("AVS_LIMIT%0d at 31", r));
      apb_write('h920 + 4 * r, 32'h0000_0306, err);
      check(!err && avs_cfg.rail[r].max_down == 5'd6 && avs_cfg.rail[r].max_up == 5'd3,
            $sformatf("AVS_LIMIT%0d fields drive the loop", r));
      check(avs_we_count == pulses, "AVS_LIMIT writes send no ctrl_we");
    end
    check(avs_cfg.rail[0].period_us == 8'hFF && avs_cfg.rail[1].period_us == 8'hFF,
          "each rail keeps its own AVS_CTRL");

    apb_write('h930, 32'hFFFF_F2A5, err);
    check(!err && avs_cfg.cpm_mask == 10'h2A5, "CPM_MASK drives the monitor mask");
    apb_write('h934, 32'hABCD_1234, err);
    check(!err && avs_cfg.cpm_timeout_us == 16'h1234, "CPM_TIMEOUT drives the monitor timeout");
  endtask

  // AVS ERRORS AND INTERRUPT
  int       cycle_count;
  int       avs_clear_cycle;
  int       avs_set_cycle;
  int       droop_clear_cycle;
  int       droop_set_cycle;
  int       pcap_clear_cycle;
  int       pcap_set_cycle;

  always @(posedge clk) begin
    cycle_count++;
    if (u_dut.u_events.clear_avs_err && u_dut.u_events.wdata_i[0]) avs_clear_cycle = cycle_count;
    if (u_dut.u_events.avs_err_set[0]) avs_set_cycle = cycle_count;
    if (u_dut.u_droop.clear_err && u_dut.u_droop.wdata_i[2]) droop_clear_cycle = cycle_count;
    if (u_dut.u_droop.stuck_evt_q[2]) droop_set_cycle = cycle_count;
    if (u_dut.u_pcap.clear_err && u_dut.u_pcap.wdata_i[13]) pcap_clear_cycle = cycle_count;
    if (u_dut.u_pcap.err_evt_q[13]) pcap_set_cycle = cycle_count;
  end

  task automatic pulse_avs(input int rail, input avs_err_t cause);
    @(negedge clk);
    avs_stat.err_evt[rail] = cause;
    @(negedge clk);
    avs_stat.err_evt = '0;
  endtask

  task automatic test_avs_errors();
    avs_err_t cause;
    int       meets;
    apb_write('h00C, 32'h0, err);
    apb_write('h950, 32'hFF, err);
    apb_write('h008, 32'h7FF, err);

    // each cause sets its own bit, 4 r + {CRIT, CEILING, CPM_TIMEOUT, VREG_TIMEOUT}
    for (int b = 0; b < 8; b++) begin
      cause = '0;
      case (b % 4)
        0: cause.crit = 1'b1;
        1: cause.ceiling = 1'b1;
        2: cause.cpm_timeout = 1'b1;
        default: cause.vreg_timeout = 1'b1;
      endcase
      pulse_avs(b / 4, cause);
      repeat (3) @(negedge clk);
      apb_read('h950, rdata, err);
      check(!err && rdata == 32'(1 << b), $sformatf("AVS_ERR bit %0d alone (%h)", b, rdata));
      apb_read('h008, rdata, err);
      check(rdata == 32'h400, $sformatf("AVS_ERR bit %0d sets the AVS cause (%h)", b, rdata));
      apb_write('h950, 32'(1 << b), err);
      apb_read('h950, rdata, err);
      check(!err && rdata == 0, $sformatf("AVS_ERR bit %0d W1C", b));
      apb_read('h008, rdata, err);
      check(rdata == 32'h400, "clearing AVS_ERR keeps IRQ_STATUS");
      apb_write('h008, 32'h400, err);
    end

    // causes of both rails together, then a partial clear
    @(negedge clk);
    avs_stat.err_evt[0] = '{crit: 1'b1, ceiling: 1'b0, cpm_timeout: 1'b0, vreg_timeout: 1'b1};
    avs_stat.err_evt[1] = '{crit: 1'b0, ceiling: 1'b1, cpm_timeout: 1'b1, vreg_timeout: 1'b0};
    @(negedge clk);
    avs_stat.err_evt = '0;
    repeat (3) @(negedge clk);
    apb_read('h950, rdata, err);
    check(rdata == 32'h69, $sformatf("AVS_ERR of both rails (%h)", rdata));
    apb_write('h950, 32'hFFFF_FF09, err);
    apb_read('h950, rdata, err);
    check(rdata == 32'h60, $sformatf("AVS_ERR W1C clears only written bits (%h)", rdata));
    apb_write('h950, 32'h0, err);
    apb_read('h950, rdata, err);
    check(rdata == 32'h60, "AVS_ERR write of 0 clears nothing");

    // irq_o rises in the third cycle after the event and falls after the clear
    apb_write('h008, 32'h7FF, err);
    apb_write('h00C, 32'h400, err);
    repeat (3) @(negedge clk);
    check(!irq, "AVS cause clear, irq low");
    @(negedge clk);
    avs_stat.err_evt[1].cpm_timeout = 1'b1;
    @(negedge clk);
    avs_stat.err_evt = '0;
    check(!irq, "irq low one cycle after the event");
    @(negedge clk);
    check(!irq, "irq low two cycles after the event");
    @(negedge clk);
    check(irq, "irq high in the third cycle after the event");
    apb_write('h008, 32'h400, err);
    repeat (2) @(negedge clk);
    check(!irq, "W1C of the AVS cause drops irq");
    apb_write('h00C, 32'h0, err);

    // an event that meets a W1C of its bit is kept, one that comes before it is cleared
    meets = 0;
    for (int offset = 0; offset < 8; offset++) begin
      apb_write('h950, 32'hFF, err);
      repeat (3) @(negedge clk);
      avs_clear_cycle = -1;
      avs_set_cycle   = -1;
      fork
        apb_write('h950, 32'h1, err);
        begin
          repeat (offset) @(negedge clk);
          avs_stat.err_evt[0].crit = 1'b1;
          @(negedge clk);
          avs_stat.err_evt = '0;
        end
      join
      repeat (3) @(negedge clk);
      apb_read('h950, rdata, err);
      check(avs_clear_cycle > 0 && avs_set_cycle > 0, "clear and set both seen");
      if (avs_set_cycle == avs_clear_cycle) meets++;
      check(rdata[0] == (avs_set_cycle >= avs_clear_cycle), $sformatf(
            "AVS_ERR CRIT with the set %0d cycles from the clear reads %0d",
            avs_set_cycle - avs_clear_cycle, rdata[0]));
    end
    check(meets > 0, "a set met a clear in the same cycle");
    apb_write('h950, 32'hFF, err);
    apb_write('h008, 32'h7FF, err);
  endtask

  // AVS STATUS
  function automatic logic [31:0] avs_stat_word(input trim_t trim, input avs_rail_stat_t rail);
    return {2'b00, rail.hold, rail.busy, 2'b00, rail.live, rail.margin, 2'b00, trim};
  endfunction

  task automatic test_avs_status();
    avs_trim[0] = -6'sd5;
    avs_trim[1] = 6'sd7;
    avs_stat.rail[0] = '{margin: 8'h5A, live: 10'h0FF, busy: 1'b1, hold: 1'b0};
    avs_stat.rail[1] = '{margin: 8'hC3, live: 10'h300, busy: 1'b0, hold: 1'b1};
    @(negedge clk);
    apb_read('h940, rdata, err);
    check(!err && rdata == 32'h10FF_5A3B, $sformatf("AVS_STAT0 trim -5 (%h)", rdata));
    apb_read('h944, rdata, err);
    check(!err && rdata == 32'h2300_C307, $sformatf("AVS_STAT1 trim 7 (%h)", rdata));

    for (int i = 0; i < 20; i++) begin
      for (int r = 0; r < 2; r++) begin
        avs_trim[r] = trim_t'($urandom_range(0, 63));
        avs_stat.rail[r] = avs_rail_stat_t'($urandom());
      end
      @(negedge clk);
      for (int r = 0; r < 2; r++) begin
        apb_read('h940 + 4 * r, rdata, err);
        check(rdata == avs_stat_word(avs_trim[r], avs_stat.rail[r]), $sformatf(
              "AVS_STAT%0d reads %h", r, rdata));
      end
    end
    avs_trim = '0;
    avs_stat = '0;
  endtask

  // DROOP REGISTERS
  task automatic test_droop_outputs();
    logic [31:0] value;
    // DROOP_CTRL fields reach the droop unit
    apb_write('hA00, 32'hA5C3_01E7, err);
    check(!err && droop_cfg.en == 8'hE7 && droop_cfg.evt_irq_en && droop_cfg.hold == 8'hC3
          && droop_cfg.step == 8'hA5, "DROOP_CTRL fields drive the droop unit");
    apb_read('hA00, rdata, err);
    check(rdata == 32'hA5C3_01E7, $sformatf("DROOP_CTRL reads %h", rdata));
    apb_write('hA00, 32'hFFFF_FFFF, err);
    apb_read('hA00, rdata, err);
    check(!err && rdata == 32'hFFFF_01FF, $sformatf("DROOP_CTRL takes its largest fields (%h)",
                                                    rdata));

    // STEP below 8 is refused, 8 is taken
    for (int step = 0; step < 8; step++) begin
      apb_write('hA00, {8'(step), 8'h20, 8'h01, 8'h0F}, err);
      check(err, $sformatf("DROOP_CTRL STEP %0d refused", step));
      apb_read('hA00, rdata, err);
      check(rdata == 32'hFFFF_01FF && droop_cfg.step == 8'hFF, $sformatf(
            "refused DROOP_CTRL STEP %0d changes nothing", step));
    end
    apb_write('hA00, 32'h0820_010F, err);
    check(!err && droop_cfg.step == 8'd8 && droop_cfg.hold == 8'h20 && droop_cfg.en == 8'h0F,
          "DROOP_CTRL STEP 8 taken");
    apb_write('hA00, 32'h0800_0000, err);
    check(!err && droop_cfg.hold == 8'd0 && droop_cfg.en == '0 && !droop_cfg.evt_irq_en,
          "DROOP_CTRL HOLD 0 with every EN clear taken");

    // DROOP_LIMIT 0 is refused, judged on the field
    apb_write('hA04, 32'h0000_0001, err);
    check(!err && droop_cfg.limit_us == 16'd1, "DROOP_LIMIT 1 taken");
    apb_write('hA04, 32'h0000_0000, err);
    check(err && droop_cfg.limit_us == 16'd1, "DROOP_LIMIT 0 refused");
    apb_write('hA04, 32'hFFFF_0000, err);
    check(err && droop_cfg.limit_us == 16'd1, "DROOP_LIMIT 0 with upper bits set refused");
    apb_write('hA04, 32'h1234_FFFF, err);
    apb_read('hA04, rdata, err);
    check(rdata == 32'hFFFF && droop_cfg.limit_us == 16'hFFFF, "DROOP_LIMIT takes its field");

    // margins, each to its own cluster
    for (int n = 0; n < 8; n++) apb_write('hA20 + 4 * n, 32'hFFFF_FF00 | (8'h31 + n), err);
    for (int n = 0; n < 8; n++) begin
      apb_read('hA20 + 4 * n, rdata, err);
      check(!err && rdata == 32'(8'h31 + n) && droop_cfg.margin[n] == 8'h31 + n, $sformatf(
            "DROOP_MARGIN%0d reads %h", n, rdata));
    end

    // read-only status and strobes
    apb_write('hA08, 32'h0, err);
    check(err, "DROOP_STAT write refused");
    value = droop_cfg.margin[3];
    apb_write('hA2C, 32'h0000_0077, err, 4'h1);
    check(err && droop_cfg.margin[3] == value[7:0], "DROOP_MARGIN partial strobe refused");
    apb_write('hA00, 32'h1010_0000, err);
    apb_write('hA04, 32'h32, err);
    for (int n = 0; n < 8; n++) apb_write('hA20 + 4 * n, 32'h08, err);
  endtask

  task automatic test_droop_status();
    logic [15:0] counts[8];
    // the count read mux, every cluster on its own index
    for (int i = 0; i < 6; i++) begin
      for (int n = 0; n < 8; n++) begin
        counts[n] = (i == 0) ? 16'hFFFF : (i == 1) ? 16'h0000 : 16'($urandom());
        droop_stat.count[n] = counts[n];
      end
      droop_stat.stretching = 8'($urandom());
      droop_stat.level      = 8'($urandom());
      @(negedge clk);
      for (int n = 0; n < 8; n++) begin
        apb_read('hA40 + 4 * n, rdata, err);
        check(!err && rdata == {16'h0, counts[n]}, $sformatf(
              "DROOP_CNT%0d reads %h, expected %h", n, rdata, counts[n]));
      end
      apb_read('hA08, rdata, err);
      check(!err && rdata == {16'h0, droop_stat.level, droop_stat.stretching}, $sformatf(
            "DROOP_STAT reads %h", rdata));
    end

    // any write of DROOP_CNT pulses one clear of its cluster for one cycle
    cnt_clr_wide = 0;
    for (int n = 0; n < 8; n++) begin
      int clears_before[8];
      clears_before = cnt_clr_count;
      apb_write('hA40 + 4 * n, (n % 2) ? 32'h0 : $urandom(), err);
      check(!err, $sformatf("DROOP_CNT%0d write taken", n));
      for (int k = 0; k < 8; k++) begin
        check(cnt_clr_count[k] == clears_before[k] + (k == n ? 1 : 0), $sformatf(
              "DROOP_CNT%0d write: %0d clears of cluster %0d", n,
              cnt_clr_count[k] - clears_before[k], k));
      end
      apb_read('hA40 + 4 * n, rdata, err);
      apb_write('hA40 + 4 * n, 32'hFFFF_FFFF, err, 4'h3);
      check(err, $sformatf("DROOP_CNT%0d partial strobe refused", n));
      check(cnt_clr_count[n] == clears_before[n] + 1, $sformatf(
            "DROOP_CNT%0d: no clear on a read or a refused write", n));
    end
    check(cnt_clr_wide == 0, "every clear lasts one cycle and names one cluster");

    // the clear leaves in the cycle after the write takes effect
    fork
      apb_write('hA48, 32'h1, err);
      begin
        @(posedge clk iff u_dut.apb_state_q == u_dut.ApbExec);
        @(negedge clk);
        check(droop_cfg.cnt_clr == 8'h04, "cnt_clr of cluster 2 in the cycle after the write");
        @(negedge clk);
        check(droop_cfg.cnt_clr == 8'h00, "cnt_clr lasts one cycle");
      end
    join
    droop_stat = '0;
  endtask

  task automatic pulse_droop(input cl_vec_t stuck, input bit event_irq);
    @(negedge clk);
    droop_stat.stuck_evt = stuck;
    droop_stat.irq_evt   = event_irq;
    @(negedge clk);
    droop_stat.stuck_evt = '0;
    droop_stat.irq_evt   = 1'b0;
  endtask

  task automatic test_droop_errors();
    int meets;
    apb_write('h00C, 32'h0, err);
    apb_write('hA0C, 32'hFF, err);
    apb_write('h008, 32'hFFF, err);

    // each STUCK bit alone, with the droop cause
    for (int n = 0; n < 8; n++) begin
      pulse_droop(cl_vec_t'(1 << n), 1'b0);
      repeat (3) @(negedge clk);
      apb_read('hA0C, rdata, err);
      check(!err && rdata == 32'(1 << n), $sformatf("DROOP_ERR STUCK %0d alone (%h)", n, rdata));
      apb_read('h008, rdata, err);
      check(rdata == 32'h800, $sformatf("STUCK %0d sets cause 11 alone (%h)", n, rdata));
      apb_write('hA0C, 32'(1 << n), err);
      apb_read('hA0C, rdata, err);
      check(!err && rdata == 0, $sformatf("DROOP_ERR STUCK %0d W1C", n));
      apb_read('h008, rdata, err);
      check(rdata == 32'h800, "clearing DROOP_ERR keeps IRQ_STATUS");
      apb_write('h008, 32'h800, err);
      apb_read('h008, rdata, err);
      check(rdata == 32'h0, "IRQ_STATUS droop cause W1C");
    end

    // a counted event sets the cause and no flag
    pulse_droop('0, 1'b1);
    repeat (3) @(negedge clk);
    apb_read('h008, rdata, err);
    check(rdata == 32'h800, $sformatf("droop event sets cause 11 (%h)", rdata));
    apb_read('hA0C, rdata, err);
    check(rdata == 32'h0, "droop event sets no DROOP_ERR bit");
    apb_write('h008, 32'h800, err);

    // several clusters, then a partial clear
    pulse_droop(8'hA5, 1'b0);
    repeat (3) @(negedge clk);
    apb_read('hA0C, rdata, err);
    check(rdata == 32'hA5, $sformatf("DROOP_ERR of several clusters (%h)", rdata));
    apb_write('hA0C, 32'hFFFF_FF81, err);
    apb_read('hA0C, rdata, err);
    check(rdata == 32'h24, $sformatf("DROOP_ERR W1C clears only written bits (%h)", rdata));
    apb_write('hA0C, 32'h0, err);
    apb_read('hA0C, rdata, err);
    check(rdata == 32'h24, "DROOP_ERR write of 0 clears nothing");

    // irq_o rises in the third cycle after the event and falls after the clear
    apb_write('h008, 32'hFFF, err);
    apb_write('h00C, 32'h800, err);
    repeat (3) @(negedge clk);
    check(!irq, "droop cause clear, irq low");
    @(negedge clk);
    droop_stat.irq_evt = 1'b1;
    @(negedge clk);
    droop_stat.irq_evt = 1'b0;
    check(!irq, "irq low one cycle after the droop event");
    @(negedge clk);
    check(!irq, "irq low two cycles after the droop event");
    @(negedge clk);
    check(irq, "irq high in the third cycle after the droop event");
    apb_write('h008, 32'h800, err);
    repeat (2) @(negedge clk);
    check(!irq, "W1C of the droop cause drops irq");
    apb_write('h00C, 32'h7FF, err);
    pulse_droop(8'h01, 1'b1);
    repeat (4) @(negedge clk);
    check(!irq, "droop cause disabled, irq low");
    apb_write('h00C, 32'h0, err);

    // a STUCK set that meets a W1C of its bit is kept, one before it is cleared
    meets = 0;
    for (int offset = 0; offset < 8; offset++) begin
      apb_write('hA0C, 32'hFF, err);
      repeat (3) @(negedge clk);
      droop_clear_cycle = -1;
      droop_set_cycle   = -1;
      fork
        apb_write('hA0C, 32'h4, err);
        begin
          repeat (offset) @(negedge clk);
          droop_stat.stuck_evt[2] = 1'b1;
          @(negedge clk);
          droop_stat.stuck_evt = '0;
        end
      join
      repeat (3) @(negedge clk);
      apb_read('hA0C, rdata, err);
      check(droop_clear_cycle > 0 && droop_set_cycle > 0, "droop clear and set both seen");
      if (droop_set_cycle == droop_clear_cycle) meets++;
      check(rdata[2] == (droop_set_cycle >= droop_clear_cycle), $sformatf(
            "DROOP_ERR STUCK 2 with the set %0d cycles from the clear reads %0d",
            droop_set_cycle - droop_clear_cycle, rdata[2]));
    end
    check(meets > 0, "a STUCK set met a clear in the same cycle");
    apb_write('hA0C, 32'hFF, err);
    apb_write('h008, 32'hFFF, err);
  endtask

  // DROOP LOCK
  task automatic droop_ctrl_model_write(input logic [31:0] value, input bit taken,
                                        input string what);
    logic [31:0] expected;
    check(taken == !(lock_refused('hA00, value) || value_refused('hA00, value)), $sformatf(
          "DROOP_CTRL %s: case agrees with the lock rule", what));
    model_write('hA00, value, $sformatf("DROOP_CTRL %s", what));
    expected = model_of('hA00);
    check(droop_cfg.en == expected[7:0] && droop_cfg.evt_irq_en == expected[8]
          && droop_cfg.hold == expected[23:16] && droop_cfg.step == expected[31:24], $sformatf(
          "DROOP_CTRL %s: the droop unit sees the expected value", what));
  endtask

  task automatic test_droop_lock();
    logic [31:0] now;
    logic [31:0] value;
    bit          expect_taken;
    int          taken;
    int          refused;
    int          clears_before[8];
    reset_dut();

    model_write('hA00, 32'h2A30_0196, "before the lock");
    model_write('hA04, 32'h0000_0123, "before the lock");
    for (int n = 0; n < 8; n++) model_write('hA20 + 4 * n, 32'h10 + n, "before the lock");
    model_write('h900, 32'h0304_0501, "before the lock");

    apb_write('h004, 32'h20, err);
    model_lock[5] = 1'b1;
    apb_read('h004, rdata, err);
    check(!err && rdata == 32'h20, "LOCK DROOP alone set");

    now = model_of('hA00);
    droop_ctrl_model_write(now, 1'b1, "same value");
    droop_ctrl_model_write(now | 32'h0000_FE00, 1'b1, "same fields, other bits set");
    droop_ctrl_model_write({now[31:9], 1'b0, now[7:0]}, 1'b1, "EVT_IE cleared");
    droop_ctrl_model_write({now[31:9], 1'b1, now[7:0]}, 1'b1, "EVT_IE set");
    droop_ctrl_model_write({now[31:8], now[7:0] & 8'h14}, 1'b1, "EN bits 1 and 7 cleared");
    droop_ctrl_model_write({now[31:8], 8'h14}, 1'b1, "EN rewritten");
    droop_ctrl_model_write({now[31:8], 8'h15}, 1'b0, "EN 0 set");
    droop_ctrl_model_write({now[31:8], 8'h94}, 1'b0, "EN 7 set again");
    droop_ctrl_model_write({now[31:24], 8'h31, now[15:8], 8'h14}, 1'b0, "HOLD changed");
    droop_ctrl_model_write({8'h2B, now[23:8], 8'h14}, 1'b0, "STEP changed");
    droop_ctrl_model_write({8'h07, now[23:8], 8'h14}, 1'b0, "STEP 7");
    droop_ctrl_model_write({8'hFF, now[23:8], 8'h00}, 1'b0, "STEP changed and every EN cleared");
    droop_ctrl_model_write({now[31:8], 8'h00}, 1'b1, "every EN cleared");
    droop_ctrl_model_write({now[31:8], 8'h00}, 1'b1, "same value with every EN clear");

    model_write('hA04, 32'h0000_0456, "DROOP_LIMIT locked");
    model_write('hA04, model_of('hA04), "DROOP_LIMIT same value");
    model_write('hA04, 32'h0, "DROOP_LIMIT 0");
    check(droop_cfg.limit_us == 16'h123, "DROOP_LIMIT held");
    for (int n = 0; n < 8; n++) begin
      model_write('hA20 + 4 * n, 32'h40 + n, $sformatf("DROOP_MARGIN%0d locked", n));
      check(droop_cfg.margin[n] == 8'h10 + n, $sformatf("DROOP_MARGIN%0d held", n));
    end

    // counts and stuck flags stay writable
    clears_before = cnt_clr_count;
    apb(1'b1, 'hA4C, 32'h0, rdata, err, waits);
    check(!err && cnt_clr_count[3] == clears_before[3] + 1, "DROOP_CNT clear taken under the lock");
    pulse_droop(8'h40, 1'b0);
    repeat (3) @(negedge clk);
    apb(1'b1, 'hA0C, 32'h40, rdata, err, waits);
    check(!err, "DROOP_ERR clear taken under the lock");
    apb_read('hA0C, rdata, err);
    check(rdata == 32'h0, "DROOP_ERR cleared under the lock");
    apb_write('h008, 32'hFFF, err);

    // random DROOP_CTRL writes from every EN set, most of them keeping HOLD and STEP
    reset_dut();
    model_write('hA00, 32'h1020_01FF, "before the lock");
    apb_write('h004, 32'h20, err);
    model_lock[5] = 1'b1;
    taken   = 0;
    refused = 0;
    for (int i = 0; i < 80; i++) begin
      now   = model_of('hA00);
      value = $urandom();
      if (i % 4 != 0) value = {now[31:16], value[15:8], value[7:0] & (i % 2 ? now[7:0] : 8'hFF)};
      expect_taken = !(lock_refused('hA00, value) || value_refused('hA00, value));
      if (expect_taken) taken++;
      else refused++;
      droop_ctrl_model_write(value, expect_taken, "random");
    end
    check(taken > 10 && refused > 10, $sformatf("random writes: %0d taken, %0d refused", taken,
                                                refused));

    // the AVS group stays open
    model_write('h900, 32'h0203_0400, "AVS_CTRL with only DROOP locked");
    check(avs_cfg.rail[0].period_us == 8'h04, "AVS_CTRL taken with only DROOP locked");
  endtask

  // AVS LOCK
  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    model_value.delete();
    model_lock = '0;
  endtask

  // One write against the lock and value rules, expected outcome from the model above
  task automatic model_write(input int addr, input logic [31:0] value, input string what);
    bit refused;
    refused = lock_refused(addr, value) || value_refused(addr, value);
    apb(1'b1, addr, value, rdata, err, waits);
    check(err == refused, $sformatf("%s: %s write %h error %0d, expected %0d", what,
                                    map[addr].name, value, err, refused));
    if (!refused && map[addr].acc == AccRW) model_value[addr] = value & map[addr].mask;
    if (map[addr].acc == AccRW) begin
      apb_read(addr, rdata, err);
      check(!err && rdata == model_of(addr), $sformatf(
            "%s: %s reads %h, expected %h", what, map[addr].name, rdata, model_of(addr)));
    end
  endtask

  task automatic avs_ctrl_model_write(input int rail, input logic [31:0] value, input bit taken,
                                      input string what);
    int          addr;
    int          pulses;
    logic [31:0] expected;
    addr   = 'h900 + 4 * rail;
    pulses = avs_we_count[rail];
    check(taken == !(lock_refused(addr, value) || value_refused(addr, value)), $sformatf(
          "AVS_CTRL%0d %s: case agrees with the lock rule", rail, what));
    model_write(addr, value, $sformatf("AVS_CTRL%0d %s", rail, what));
    expected = model_of(addr);
    check(avs_we_count[rail] == pulses + (taken ? 1 : 0), $sformatf(
          "AVS_CTRL%0d %s: %0d ctrl_we pulses", rail, what, avs_we_count[rail] - pulses));
    check(avs_cfg.rail[rail].en == expected[0] && avs_cfg.rail[rail].period_us == expected[15:8]
          && avs_cfg.rail[rail].down_count == expected[19:16]
          && avs_cfg.rail[rail].step_up == expected[26:24], $sformatf(
          "AVS_CTRL%0d %s: the loop sees the expected value", rail, what));
  endtask

  task automatic test_avs_lock();
    logic [31:0] now;
    logic [31:0] value;
    int          rail;
    bit          expect_taken;
    int          taken;
    int          refused;
    reset_dut();

    // settings away from their reset values, EN set on both rails
    for (int r = 0; r < 2; r++) begin
      value = {5'h0, 3'($urandom_range(1, 7)), 4'h0, 4'($urandom_range(1, 15)),
               8'($urandom_range(1, 255)), 8'h01};
      model_write('h900 + 4 * r, value, "before the lock");
      model_write('h910 + 4 * r, 32'h0040_2010, "before the lock");
      model_write('h920 + 4 * r, 32'h0000_0A05, "before the lock");
    end
    model_write('h930, 32'h0000_0155, "before the lock");
    model_write('h934, 32'h0000_0020, "before the lock");

    apb_write('h004, 32'h10, err);
    model_lock[4] = 1'b1;
    apb_read('h004, rdata, err);
    check(!err && rdata == 32'h10, "LOCK AVS alone set");

    for (int r = 0; r < 2; r++) begin
      now = model_of('h900 + 4 * r);
      avs_ctrl_model_write(r, now, 1'b1, "same value with EN set");
      avs_ctrl_model_write(r, now | 32'hF8F0_00FE, 1'b1, "same fields, other bits set");
      avs_ctrl_model_write(r, {now[31:16], 8'((now[15:8] % 255) + 1), now[7:0]}, 1'b0,
                           "PERIOD changed");
      avs_ctrl_model_write(r, {now[31:20], 4'((now[19:16] % 15) + 1), now[15:0]}, 1'b0,
                           "DOWN_COUNT changed");
      avs_ctrl_model_write(r, {now[31:27], 3'((now[26:24] % 7) + 1), now[23:0]}, 1'b0,
                           "STEP_UP changed");
      avs_ctrl_model_write(r, {now[31:16], 8'h00, now[7:0]}, 1'b0, "PERIOD 0");
      avs_ctrl_model_write(r, {now[31:1], 1'b0}, 1'b1, "EN cleared");
      avs_ctrl_model_write(r, {now[31:1], 1'b0}, 1'b1, "same value with EN clear");
      avs_ctrl_model_write(r, now, 1'b0, "EN set from 0");
      avs_ctrl_model_write(r, {now[31:27], 3'((now[26:24] % 7) + 1), now[23:1], 1'b1}, 1'b0,
                           "EN set with STEP_UP changed");
      avs_ctrl_model_write(r, {now[31:27], 3'((now[26:24] % 7) + 1), now[23:1], 1'b0}, 1'b0,
                           "EN clear with STEP_UP changed");
      check(avs_cfg.rail[1-r].en == model_of('h900 + 4 * (1 - r))
            [0], $sformatf("AVS_CTRL%0d writes leave the other rail", r));

      model_write('h910 + 4 * r, 32'h0050_3020, $sformatf("AVS_WIN%0d locked", r));
      model_write('h910 + 4 * r, model_of('h910 + 4 * r), $sformatf("AVS_WIN%0d same value", r));
      model_write('h910 + 4 * r, 32'h0000_0000, $sformatf("AVS_WIN%0d broken window", r));
      model_write('h920 + 4 * r, 32'h0000_0306, $sformatf("AVS_LIMIT%0d locked", r));
      model_write('h920 + 4 * r, model_of('h920 + 4 * r), $sformatf("AVS_LIMIT%0d same value",
                                                                   r));
      check(avs_cfg.rail[r].crit == 8'h10 && avs_cfg.rail[r].lo == 8'h20
            && avs_cfg.rail[r].hi == 8'h40 && avs_cfg.rail[r].max_down == 5'd5
            && avs_cfg.rail[r].max_up == 5'd10, $sformatf("AVS_WIN%0d and AVS_LIMIT%0d held", r,
                                                           r));
    end
    model_write('h930, 32'h0000_00AA, "CPM_MASK locked");
    model_write('h934, 32'h0000_0001, "CPM_TIMEOUT locked");
    check(avs_cfg.cpm_mask == 10'h155 && avs_cfg.cpm_timeout_us == 16'h20,
          "CPM_MASK and CPM_TIMEOUT held");

    // AVS_ERR stays writable
    pulse_avs(1, '{crit: 1'b0, ceiling: 1'b0, cpm_timeout: 1'b0, vreg_timeout: 1'b1});
    repeat (3) @(negedge clk);
    apb_read('h950, rdata, err);
    check(rdata == 32'h80, $sformatf("AVS_ERR VREG_TIMEOUT of rail 1 under the lock (%h)", rdata));
    apb(1'b1, 'h950, 32'h80, rdata, err, waits);
    check(!err, "AVS_ERR clear taken under the lock");
    apb_read('h950, rdata, err);
    check(rdata == 32'h0, "AVS_ERR cleared under the lock");
    apb_write('h008, 32'hFFF, err);

    // random AVS_CTRL writes, half of them keeping the fields
    taken   = 0;
    refused = 0;
    for (int i = 0; i < 80; i++) begin
      rail  = $urandom_range(0, 1);
      now   = model_of('h900 + 4 * rail);
      value = $urandom();
      if (i % 2 == 0) value = {value[31:27], now[26:24], value[23:20], now[19:8], value[7:0]};
      expect_taken = !(lock_refused('h900 + 4 * rail, value)
                       || value_refused('h900 + 4 * rail, value));
      if (expect_taken) taken++;
      else refused++;
      avs_ctrl_model_write(rail, value, expect_taken, "random");
    end
    check(taken > 10 && refused > 10, $sformatf("random writes: %0d taken, %0d refused", taken,
                                                refused));

    // other groups stay open
    model_write('h820, 32'h00_0123, "THERM_MAP with only AVS locked");
    check(therm_cfg.map[0] == 3'b011, "THERM_MAP taken with only AVS locked");
    model_write('hA04, 32'h0000_0077, "DROOP_LIMIT with only AVS locked");
    check(droop_cfg.limit_us == 16'h77, "DROOP_LIMIT taken with only AVS locked");
  endtask

  // POWER-CAPPING REGISTERS
  task automatic pcap_ctrl_refused(input logic [31:0] value, input string what);
    logic [31:0] kept;
    apb_read('hB00, kept, err);
    apb_write('hB00, value, err);
    check(err, $sformatf("PCAP_CTRL %s refused", what));
    apb_read('hB00, rdata, err);
    check(rdata == kept && pcap_cfg.en == kept[7:0] && pcap_cfg.period_us == kept[15:8]
          && pcap_cfg.release_count == kept[19:16] && pcap_cfg.hyst == kept[23:20]
          && pcap_cfg.timeout_us == kept[31:24], $sformatf(
          "refused PCAP_CTRL %s changes nothing", what));
  endtask

  task automatic test_pcap_outputs();
    logic [31:0] value;

    // PCAP_CTRL fields reach the unit
    apb_write('hB00, 32'h9C7E_2A5A, err);
    check(!err && pcap_cfg.en == 8'h5A && pcap_cfg.period_us == 8'h2A
          && pcap_cfg.release_count == 4'hE && pcap_cfg.hyst == 4'h7 && pcap_cfg.timeout_us == 8'h9C,
          "PCAP_CTRL fields drive the power-capping unit");
    apb_write('hB00, 32'hFFFF_FFFF, err);
    apb_read('hB00, rdata, err);
    check(!err && rdata == 32'hFFFF_FFFF && pcap_cfg.period_us == 8'hFF
          && pcap_cfg.release_count == 4'hF && pcap_cfg.hyst == 4'hF && pcap_cfg.timeout_us == 8'hFF,
          $sformatf("PCAP_CTRL takes its largest fields (%h)", rdata));
    apb_write('hB00, 32'h0111_0100, err);
    check(!err && pcap_cfg.en == '0 && pcap_cfg.period_us == 8'd1 && pcap_cfg.release_count == 4'd1
          && pcap_cfg.hyst == 4'd1 && pcap_cfg.timeout_us == 8'd1,
          "PCAP_CTRL takes 1 in every field with every EN clear");

    // a 0 in any one of the four fields is refused, whatever the others hold
    for (int i = 0; i < 12; i++) begin
      value = pcap_ctrl_legal();
      case (i % 4)
        0: value[15:8] = 8'h00;
        1: value[19:16] = 4'h0;
        2: value[23:20] = 4'h0;
        default: value[31:24] = 8'h00;
      endcase
      pcap_ctrl_refused(value, $sformatf("with field %0d at 0 (%h)", i % 4, value));
    end
    pcap_ctrl_refused(32'h0000_00FF, "of zeros with every EN set");

    // energies and budgets, one element at a time
    for (int e = 0; e < 8; e++) begin
      apb_write('hB20 + 4 * e, 32'hABCD_EF00 | (8'h21 + e), err);
      apb_read('hB20 + 4 * e, rdata, err);
      check(!err && rdata == 32'(8'h21 + e) && pcap_cfg.energy[e] == 8'h21 + e, $sformatf(
            "PCAP_ENERGY%0d reads %h and drives the unit", e, rdata));
    end
    for (int e = 0; e < 8; e++) begin
      check(pcap_cfg.energy[e] == 8'h21 + e, $sformatf("PCAP_ENERGY%0d kept its own value", e));
    end
    apb_write('hB20, 32'h0, err);
    check(!err && pcap_cfg.energy[0] == 8'h00, "PCAP_ENERGY 0 accepted");
    for (int n = 0; n < 8; n++) begin
      value = $urandom();
      apb_write('hB40 + 4 * n, value, err);
      apb_read('hB40 + 4 * n, rdata, err);
      check(!err && rdata == value && pcap_cfg.budget[n] == value, $sformatf(
            "PCAP_BUDGET%0d reads %h and drives the unit", n, rdata));
    end
    apb_write('hB44, 32'h0, err);
    check(!err && pcap_cfg.budget[1] == 32'h0, "PCAP_BUDGET 0 accepted");

    // partial strobes change nothing
    value = pcap_cfg.budget[2];
    apb_write('hB48, 32'h1234_5678, err, 4'h3);
    check(err && pcap_cfg.budget[2] == value, "PCAP_BUDGET partial strobe refused");
    apb_write('hB00, 32'h1444_0AFF, err, 4'hE);
    check(err && pcap_cfg.en == '0, "PCAP_CTRL partial strobe refused");

    // back to the reset values for the tests that follow
    apb_write('hB00, 32'h1444_0A00, err);
    for (int i = 0; i < 8; i++) begin
      apb_write('hB20 + 4 * i, 32'h10, err);
      apb_write('hB40 + 4 * i, 32'hFFFF_FFFF, err);
    end
  endtask

  task automatic test_pcap_status();
    for (int i = 0; i < 10; i++) begin
      for (int n = 0; n < 8; n++) begin
        pcap_stat.cl[n]       = pcap_cl_stat_t'($urandom());
        pcap_stat.estimate[n] = $urandom();
      end
      @(negedge clk);
      for (int n = 0; n < 8; n++) begin
        apb_read('hB60 + 4 * n, rdata, err);
        check(!err && rdata == {23'h0, pcap_stat.cl[n].busy, pcap_stat.cl[n].run, 1'b0,
                                pcap_stat.cl[n].level}, $sformatf("PCAP_STAT%0d reads %h", n, rdata));
        apb_read('hB80 + 4 * n, rdata, err);
        check(!err && rdata == pcap_stat.estimate[n], $sformatf("PCAP_EST%0d reads %h", n, rdata));
      end
    end
    apb_write('hB60, 32'h0, err);
    check(err, "PCAP_STAT write refused");
    apb_write('hB9C, 32'h0, err);
    check(err, "PCAP_EST write refused");
    pcap_stat = '0;
  endtask

  task automatic pulse_pcap(input cl_vec_t ceiling, input cl_vec_t timeout, input cl_vec_t overrun);
    @(negedge clk);
    for (int n = 0; n < 8; n++) begin
      pcap_stat.err_evt[n] = '{ceiling: ceiling[n], timeout: timeout[n], overrun: overrun[n]};
    end
    @(negedge clk);
    pcap_stat.err_evt = '0;
  endtask

  task automatic test_pcap_errors();
    int meets;
    apb_write('h00C, 32'h0, err);
    apb_write('hB04, 32'hFF_FFFF, err);
    apb_write('h008, 32'h1FFF, err);

    // each cause of each cluster sets its own bit and the PCAP cause, and nothing else
    for (int n = 0; n < 8; n++) begin
      for (int cause = 0; cause < 3; cause++) begin
        pulse_pcap(cause == 0 ? cl_vec_t'(1 << n) : '0, cause == 1 ? cl_vec_t'(1 << n) : '0,
                   cause == 2 ? cl_vec_t'(1 << n) : '0);
        repeat (2) @(negedge clk);
        apb_read('hB04, rdata, err);
        check(!err && rdata == 32'(1 << (8 * cause + n)), $sformatf(
              "PCAP_ERR cause %0d of cluster %0d alone (%h)", cause, n, rdata));
        apb_read('h008, rdata, err);
        check(rdata == 32'h1000, $sformatf("cause %0d of cluster %0d sets IRQ cause 12 (%h)",
                                           cause, n, rdata));
        apb_write('hB04, 32'(1 << (8 * cause + n)), err);
        apb_read('hB04, rdata, err);
        check(!err && rdata == 0, $sformatf("PCAP_ERR cause %0d of cluster %0d W1C", cause, n));
        apb_read('h008, rdata, err);
        check(rdata == 32'h1000, "clearing PCAP_ERR keeps IRQ_STATUS");
        apb_write('h008, 32'h1000, err);
        apb_read('h008, rdata, err);
        check(rdata == 32'h0, "IRQ_STATUS PCAP cause W1C");
      end
    end

    // several bits at once, W1C of some of them
    pulse_pcap(8'h81, 8'h42, 8'h24);
    repeat (2) @(negedge clk);
    apb_read('hB04, rdata, err);
    check(rdata == 32'h24_4281, $sformatf("PCAP_ERR of several clusters and causes (%h)", rdata));
    apb_write('h008, 32'h1000, err);
    apb_read('hB04, rdata, err);
    check(rdata == 32'h24_4281, "clearing the PCAP cause of IRQ_STATUS keeps PCAP_ERR");
    apb_write('hB04, 32'hFF20_4001, err);
    apb_read('hB04, rdata, err);
    check(rdata == 32'h04_0280, $sformatf("PCAP_ERR W1C clears only written bits (%h)", rdata));
    apb_write('hB04, 32'h0, err);
    apb_read('hB04, rdata, err);
    check(rdata == 32'h04_0280, "PCAP_ERR write of 0 clears nothing");
    apb_write('hB04, 32'hFF_FFFF, err);
    apb_write('h008, 32'h1FFF, err);

    // irq in the third cycle after the event, only when enabled
    apb_write('h00C, 32'h1000, err);
    @(negedge clk);
    check(!irq, "PCAP cause clear, irq low");
    pcap_stat.err_evt[6].overrun = 1'b1;
    @(negedge clk);
    pcap_stat.err_evt = '0;
    check(!irq, "irq low one cycle after the power-capping event");
    @(negedge clk);
    check(!irq, "irq low two cycles after the power-capping event");
    @(negedge clk);
    check(irq, "irq high in the third cycle after the power-capping event");
    apb_write('h008, 32'h1000, err);
    repeat (2) @(negedge clk);
    check(!irq, "W1C of the PCAP cause drops irq");
    apb_write('h00C, 32'h0FFF, err);
    pulse_pcap(8'h00, 8'h10, 8'h00);
    repeat (4) @(negedge clk);
    check(!irq, "PCAP cause disabled, irq low");
    apb_write('h00C, 32'h0, err);

    // a set that meets a W1C of its bit is kept, one before it is cleared
    meets = 0;
    for (int offset = 0; offset < 8; offset++) begin
      apb_write('hB04, 32'hFF_FFFF, err);
      repeat (3) @(negedge clk);
      pcap_clear_cycle = -1;
      pcap_set_cycle   = -1;
      fork
        apb_write('hB04, 32'h2000, err);
        begin
          repeat (offset) @(negedge clk);
          pcap_stat.err_evt[5].timeout = 1'b1;
          @(negedge clk);
          pcap_stat.err_evt = '0;
        end
      join
      repeat (3) @(negedge clk);
      apb_read('hB04, rdata, err);
      check(pcap_clear_cycle > 0 && pcap_set_cycle > 0, "PCAP_ERR clear and set both seen");
      if (pcap_set_cycle == pcap_clear_cycle) meets++;
      check(rdata[13] == (pcap_set_cycle >= pcap_clear_cycle), $sformatf(
            "PCAP_ERR TIMEOUT 5 with the set %0d cycles from the clear reads %0d",
            pcap_set_cycle - pcap_clear_cycle, rdata[13]));
    end
    check(meets > 0, "a PCAP_ERR set met a clear in the same cycle");
    apb_write('hB04, 32'hFF_FFFF, err);
    apb_write('h008, 32'h1FFF, err);
  endtask

  // POWER-CAPPING LOCK
  task automatic test_pcap_lock();
    logic [31:0] value;
    pcap_cfg_t   held;
    reset_dut();

    model_write('hB00, 32'h3567_14FF, "before the lock");
    for (int e = 0; e < 8; e++) model_write('hB20 + 4 * e, 32'h30 + e, "before the lock");
    for (int n = 0; n < 8; n++) model_write('hB40 + 4 * n, 32'h1000_0000 * (n + 1), "before the lock");

    apb_write('h004, 32'h40, err);
    model_lock[6] = 1'b1;
    apb_read('h004, rdata, err);
    check(!err && rdata == 32'h40, "LOCK PCAP alone set");
    held = pcap_cfg;

    // every PCAP_CTRL write is refused, the same value and an EN clear included
    value = model_of('hB00);
    model_write('hB00, value, "PCAP_CTRL same value");
    model_write('hB00, {value[31:8], 8'h00}, "PCAP_CTRL every EN cleared");
    model_write('hB00, {value[31:8], 8'h7F}, "PCAP_CTRL EN 7 cleared");
    model_write('hB00, {value[31:16], 8'h20, value[7:0]}, "PCAP_CTRL PERIOD changed");
    model_write('hB00, {value[31:16], 8'h00, value[7:0]}, "PCAP_CTRL PERIOD 0");
    for (int i = 0; i < 20; i++) model_write('hB00, $urandom(), "PCAP_CTRL random");
    for (int e = 0; e < 8; e++) begin
      model_write('hB20 + 4 * e, 32'h30 + e, $sformatf("PCAP_ENERGY%0d same value", e));
      model_write('hB20 + 4 * e, $urandom(), $sformatf("PCAP_ENERGY%0d locked", e));
    end
    for (int n = 0; n < 8; n++) begin
      model_write('hB40 + 4 * n, model_of('hB40 + 4 * n), $sformatf("PCAP_BUDGET%0d same value", n));
      model_write('hB40 + 4 * n, $urandom(), $sformatf("PCAP_BUDGET%0d locked", n));
    end
    check(pcap_cfg == held, "the power-capping unit sees no change under the lock");

    // PCAP_ERR stays writable
    pulse_pcap(8'h00, 8'h00, 8'h08);
    repeat (3) @(negedge clk);
    apb_read('hB04, rdata, err);
    check(rdata == 32'h08_0000, $sformatf("PCAP_ERR OVERRUN of cluster 3 under the lock (%h)", rdata));
    apb(1'b1, 'hB04, 32'h08_0000, rdata, err, waits);
    check(!err, "PCAP_ERR clear taken under the lock");
    apb_read('hB04, rdata, err);
    check(rdata == 32'h0, "PCAP_ERR cleared under the lock");
    apb_write('h008, 32'h1FFF, err);

    // other groups stay open, and the other groups' locks leave PCAP open
    model_write('hA24, 32'h0000_0055, "DROOP_MARGIN with only PCAP locked");
    check(droop_cfg.margin[1] == 8'h55, "DROOP_MARGIN taken with only PCAP locked");
    reset_dut();
    apb_write('h004, 32'h3F, err);
    model_lock[5:0] = '1;
    model_write('hB00, 32'h0213_0405, "PCAP_CTRL with every other group locked");
    model_write('hB28, 32'h0000_0077, "PCAP_ENERGY with every other group locked");
    model_write('hB5C, 32'hCAFE_0001, "PCAP_BUDGET with every other group locked");
    check(pcap_cfg.en == 8'h05 && pcap_cfg.period_us == 8'h04 && pcap_cfg.energy[2] == 8'h77
          && pcap_cfg.budget[7] == 32'hCAFE_0001, "PCAP registers taken with every other group locked");
    reset_dut();
  endtask

  task automatic test_reset_during_transfer();
    int cycles;
    // an access that starts during reset completes after release
    @(negedge clk);
    rst_n = 1'b0;
    fork
      apb(1'b0, 'h058, '0, rdata, err, waits);
      begin
        repeat (10) begin
          @(negedge clk);
          check(!pready, "PREADY low in reset");
        end
        rst_n = 1'b1;
      end
    join
    check(!err && rdata == 32'h4,
          "access started in reset completes after release with reset data");
    model_value.delete();

    // a reset in the middle of a transfer abandons it
    fork
      apb(1'b1, 'h05C, 32'h55, rdata, err, waits);
      begin
        @(posedge clk iff u_dut.apb_state_q == u_dut.ApbExec);
        #1 rst_n = 1'b0;
        repeat (4) begin
          @(negedge clk);
          check(!pready, "PREADY low in reset mid-transfer");
        end
        rst_n = 1'b1;
      end
    join
    apb_read('h05C, rdata, err);
    check(rdata == 32'h55, "the held transfer is performed once after release");
    apb_read('h004, rdata, err);
    check(rdata == 0, "LOCK cleared by reset");

    // first cycle after release
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    apb(1'b0, 'h000, '0, rdata, err, waits);
    check(rdata == 32'h5348_0100 && waits == 3, "access right after release");
    cycles = 0;
  endtask

  initial begin
    int seed;
    errors = 0;
    checks = 0;
    clk_we_count = 0;
    opp_we_count = 0;
    fail_clr_seen = '0;
    avs_we_count = '{0, 0};
    avs_stat = '0;
    avs_trim = '0;
    droop_stat = '0;
    pcap_stat = '0;
    cnt_clr_count = '{default: 0};
    cnt_clr_wide = 0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = 4'hF;
    pd_stat = '0;
    pd_deny_evt = '0;
    pd_timeout_evt = '0;
    pd_dom_src = '0;
    chain_err_evt = 1'b0;
    chain_err_dom = '0;
    slice_stat = '0;
    mon_stat = '0;
    dvfs_stat = '0;
    therm_stat = '0;
    aon_irq_evt = 1'b0;
    mode_busy_in = 1'b0;
    build_map();
    model_lock = '0;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    test_reset_values();
    test_wait_states();
    test_read_write();
    test_outputs();
    test_errors();
    test_mon_window_limit();
    test_aon_window();
    test_pd_request();
    test_mode_requests();
    test_events();
    test_pd_err_trim();
    test_status();
    test_avs_outputs();
    test_avs_errors();
    test_avs_status();
    test_lock();
    test_reset_during_transfer();
    test_avs_lock();
    test_droop_outputs();
    test_droop_status();
    test_droop_errors();
    test_droop_lock();
    test_pcap_outputs();
    test_pcap_status();
    test_pcap_errors();
    test_pcap_lock();

    report("regs");
    $finish;
  end

  initial begin
    #2ms;
    $display("TEST FAILED regs (watchdog)");
    $finish;
  end

endmodule
