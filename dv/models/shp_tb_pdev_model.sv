// P-Channel devices of the eight clusters, each running in its cluster's core clock.
`timescale 1ns / 1ps

module shp_tb_pdev_model
  import shp_pkg::*;
(
  input  logic [NUM_CLUSTERS-1:0]                clk_i,       // CLn_CORE
  input  logic [NUM_CLUSTERS-1:0]                rst_ni,      // fabric and core resets released
  input  logic [NUM_CLUSTERS-1:0]                iso_en_i,
  input  logic [NUM_CLUSTERS-1:0]                powered_i,   // main switch ack
  input  logic                                   check_en_i,
  input  logic [NUM_CLUSTERS-1:0]                preq_i,
  input  logic [NUM_CLUSTERS-1:0][PSTATE_W-1:0]  pstate_i,
  output logic [NUM_CLUSTERS-1:0]                paccept_o,
  output logic [NUM_CLUSTERS-1:0]                pdeny_o,
  output logic [NUM_CLUSTERS-1:0][PACTIVE_W-1:0] pactive_o
);

  import shp_tb_pkg::*;

  typedef enum int {
    PDEV_ACCEPT,
    PDEV_DENY,
    PDEV_STALL
  } pdev_mode_e;

  typedef enum int {
    PEV_REQ,       // PREQ rise, with the PSTATE it carries
    PEV_ACCEPT,
    PEV_DENY,
    PEV_RELEASE,   // PREQ fall
    PEV_END,       // PACCEPT or PDENY fall, the end of the handshake
    PEV_RESET      // device reset, state taken from PSTATE
  } pdev_event_e;

  typedef struct {
    pdev_event_e kind;
    logic [PSTATE_W-1:0] pstate;
    realtime     time_ns;
    longint      sys_cycle;
  } pdev_entry_t;

  localparam int unsigned TRAFFIC_PERIOD = 4;

  // SETTINGS (per cluster, set by the tests)
  pdev_mode_e           mode[NUM_CLUSTERS];
  int unsigned          delay_cycles[NUM_CLUSTERS];   // device clock cycles before the answer
  logic [PACTIVE_W-1:0] pactive_value[NUM_CLUSTERS];
  bit                   traffic_en[NUM_CLUSTERS];
  bit                   allow_forced[NUM_CLUSTERS];   // reset or isolation without an accept is expected
  int                   deny_on[NUM_CLUSTERS];        // PST_ON requests still to deny, or -1 for ever
  int unsigned          deny_on_percent[NUM_CLUSTERS]; // chance in percent once the count is spent

  // RESULTS
  logic [PSTATE_W-1:0]  state[NUM_CLUSTERS];          // state the device has accepted
  int unsigned          requests[NUM_CLUSTERS];
  int unsigned          accepts[NUM_CLUSTERS];
  int unsigned          denies[NUM_CLUSTERS];
  int unsigned          on_denies[NUM_CLUSTERS];      // PST_ON requests denied
  int unsigned          traffic[NUM_CLUSTERS];
  int unsigned          violations;
  pdev_entry_t          log_q[NUM_CLUSTERS][$];

  initial begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      mode[c]            = PDEV_ACCEPT;
      delay_cycles[c]    = 2;
      pactive_value[c]   = '0;
      traffic_en[c]      = 1'b1;
      allow_forced[c]    = 1'b0;
      deny_on[c]         = 0;
      deny_on_percent[c] = 0;
      state[c]           = PST_OFF;
    end
  end

  function automatic void flag(int c, string message);
    if (!models_armed || !check_en_i) return;
    violations++;
    fail($sformatf("P-Channel device CL%0d: %s", c, message));
  endfunction

  function automatic bit forced(int c);
    return allow_forced[c] || qdev_allow_forced[D_CL0 + c];
  endfunction

  // A PST_ON request is denied while the count lasts, then by chance. The random draw is made
  // only with a chance set, so that the other tests keep their random sequence.
  function automatic bit deny_on_now(int c);
    if (deny_on[c] != 0) begin
      if (deny_on[c] > 0) deny_on[c]--;
      return 1'b1;
    end
    return deny_on_percent[c] != 0 && $urandom_range(99, 0) < deny_on_percent[c];
  endfunction

  function automatic void add(int c, pdev_event_e kind, logic [PSTATE_W-1:0] pstate);
    pdev_entry_t entry;
    entry.kind      = kind;
    entry.pstate    = pstate;
    entry.time_ns   = $realtime;
    entry.sys_cycle = sys_cycles;
    log_q[c].push_back(entry);
    if (verbose) note($sformatf("CL%0d P-Channel %s PSTATE 'h%0h", c, kind.name(), pstate));
  endfunction

  function automatic void clear_log(int c);
    log_q[c].delete();
  endfunction

  function automatic string log_string(int c);
    string text;
    text = "";
    for (int i = 0; i < log_q[c].size(); i++) text = {text, $sformatf(" %s(%0h)", log_q[c][i].kind.name(), log_q[c][i].pstate)};
    return text;
  endfunction

  // Time of the last event of a kind carrying a state, or -1
  function automatic realtime event_time(int c, pdev_event_e kind, int pstate = -1);
    realtime found;
    found = -1.0;
    for (int i = 0; i < log_q[c].size(); i++) begin
      if (log_q[c][i].kind == kind && (pstate < 0 || int'(log_q[c][i].pstate) == pstate)) begin
        found = log_q[c][i].time_ns;
      end
    end
    return found;
  endfunction

  function automatic realtime first_time(int c, pdev_event_e kind, int pstate = -1);
    for (int i = 0; i < log_q[c].size(); i++) begin
      if (log_q[c][i].kind == kind && (pstate < 0 || int'(log_q[c][i].pstate) == pstate)) begin
        return log_q[c][i].time_ns;
      end
    end
    return -1.0;
  endfunction

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_dev

    typedef enum int {
      DEV_IDLE,
      DEV_WAIT,
      DEV_ACCEPTED,
      DEV_DENIED
    } dev_state_e;

    dev_state_e          dev_state;
    logic                preq_meta;
    logic                preq_sync;
    logic [PSTATE_W-1:0] req_pstate;
    logic                paccept_q;
    logic                pdeny_q;
    int unsigned         wait_count;
    int unsigned         traffic_count;
    bit                  live;

    // Outputs of an isolated or unpowered cluster are clamped low
    assign live         = iso_en_i[c] === 1'b0 && powered_i[c] === 1'b1;
    assign paccept_o[c] = live ? paccept_q : 1'b0;
    assign pdeny_o[c]   = live ? pdeny_q : 1'b0;
    assign pactive_o[c] = live ? pactive_value[c] : '0;

    initial begin
      dev_state = DEV_IDLE;
      paccept_q = 1'b0;
      pdeny_q   = 1'b0;
      preq_meta = 1'b0;
      preq_sync = 1'b0;
    end

    // DEVICE STATE MACHINE
    // The device takes the PSTATE on its inputs as its state while it is held in reset.
    always @(posedge clk_i[c] or negedge rst_ni[c] or negedge powered_i[c]) begin
      if (rst_ni[c] !== 1'b1 || powered_i[c] !== 1'b1) begin
        if (dev_state != DEV_IDLE || state[c] !== pstate_i[c]) add(c, PEV_RESET, pstate_i[c]);
        dev_state     <= DEV_IDLE;
        paccept_q     <= 1'b0;
        pdeny_q       <= 1'b0;
        preq_meta     <= 1'b0;
        preq_sync     <= 1'b0;
        wait_count    <= 0;
        traffic_count <= 0;
        state[c]       = pstate_i[c];
      end else begin
        preq_meta <= preq_i[c];
        preq_sync <= preq_meta;

        case (dev_state)
          DEV_IDLE: begin
            if (preq_sync === 1'b1) begin
              dev_state  <= DEV_WAIT;
              wait_count <= 0;
              req_pstate <= pstate_i[c];
            end
          end
          DEV_WAIT: begin
            if (preq_sync !== 1'b1) begin
              dev_state <= DEV_IDLE;
            end else if (wait_count + 1 >= delay_cycles[c] && mode[c] == PDEV_ACCEPT
                         && req_pstate == PST_ON && deny_on_now(c)) begin
              dev_state <= DEV_DENIED;
              pdeny_q   <= 1'b1;
              denies[c]++;
              on_denies[c]++;
              add(c, PEV_DENY, req_pstate);
            end else if (wait_count + 1 >= delay_cycles[c]) begin
              case (mode[c])
                PDEV_ACCEPT: begin
                  dev_state <= DEV_ACCEPTED;
                  paccept_q <= 1'b1;
                  state[c]   = req_pstate;
                  accepts[c]++;
                  add(c, PEV_ACCEPT, req_pstate);
                end
                PDEV_DENY: begin
                  dev_state <= DEV_DENIED;
                  pdeny_q   <= 1'b1;
                  denies[c]++;
                  if (req_pstate == PST_ON) on_denies[c]++;
                  add(c, PEV_DENY, req_pstate);
                end
                default: ;
              endcase
            end else begin
              wait_count <= wait_count + 1;
            end
          end
          default: begin
            if (preq_sync !== 1'b1) begin
              dev_state <= DEV_IDLE;
              paccept_q <= 1'b0;
              pdeny_q   <= 1'b0;
              add(c, PEV_END, req_pstate);
            end
          end
        endcase

        // bus traffic while the device is on
        if (state[c] == PST_ON && traffic_en[c]) begin
          traffic_count <= traffic_count + 1;
          if (traffic_count % TRAFFIC_PERIOD == 0) begin
            traffic[c]++;
            if (!forced(c) && iso_en_i[c] !== 1'b0) flag(c, "bus traffic while isolated");
          end
        end
      end
    end

    // PROTOCOL SEEN AT THE PINS
    logic                prev_preq;
    logic [PSTATE_W-1:0] prev_pstate;
    bit                  prev_live;

    always @(posedge clk_i[c]) begin
      bit running;
      running = live && rst_ni[c] === 1'b1;
      if (running && prev_live) begin
        if (prev_preq === 1'b1 && preq_i[c] === 1'b1 && pstate_i[c] !== prev_pstate) begin
          flag(c, $sformatf("PSTATE changed from 'h%0h to 'h%0h while PREQ is high", prev_pstate,
                            pstate_i[c]));
        end
        if (prev_preq === 1'b0 && preq_i[c] === 1'b1 && (paccept_q || pdeny_q)) begin
          flag(c, "PREQ raised before PACCEPT and PDENY returned low");
        end
        if (prev_preq === 1'b1 && preq_i[c] === 1'b0 && !paccept_q && !pdeny_q
            && !forced(c)) begin
          flag(c, "PREQ withdrawn before an accept or a deny");
        end
        if (prev_preq === 1'b0 && preq_i[c] === 1'b0 && (paccept_q || pdeny_q)
            && pstate_i[c] !== prev_pstate) begin
          flag(c, "PSTATE changed before PACCEPT and PDENY returned low");
        end
      end
      if (check_en_i && models_armed && ($isunknown(preq_i[c]) || $isunknown(pstate_i[c]))) begin
        flag(c, "PREQ or PSTATE unknown");
      end
      prev_live   = running;
      prev_preq   = preq_i[c];
      prev_pstate = pstate_i[c];
    end

    always @(posedge preq_i[c]) begin
      if (check_en_i) begin
        requests[c]++;
        add(c, PEV_REQ, pstate_i[c]);
      end
    end
    always @(negedge preq_i[c]) if (check_en_i) add(c, PEV_RELEASE, pstate_i[c]);

    // Isolation of a device that was never moved off
    // A cold reset raises isolation and asserts the resets in the same time step, so the
    // check looks once the step has settled. A test that expects the cluster's Q-Channel to
    // be forced expects the same of its P-Channel.
    always @(posedge iso_en_i[c]) begin
      #1ps;
      if (powered_i[c] === 1'b1 && state[c] == PST_ON && rst_ni[c] === 1'b1 && iso_en_i[c] === 1'b1
          && !forced(c)) begin
        flag(c, "isolation raised while the device was on");
      end
    end

  end

endmodule
