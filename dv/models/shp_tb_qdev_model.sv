// Q-Channel device of one domain, running in the domain's own generated clock.
`timescale 1ns / 1ps

module shp_tb_qdev_model #(
  parameter int Domain = 0
) (
  input  logic clk_i,         // the domain's generated clock
  input  logic rst_ni,        // the domain's functional reset
  input  logic iso_en_i,
  input  logic powered_i,     // main switch ack
  input  logic qreqn_i,
  output logic qacceptn_o,
  output logic qdeny_o,
  output logic qactive_o
);

  import shp_tb_pkg::*;

  typedef enum int {
    DEV_RUN,
    DEV_REQUEST,
    DEV_STOPPED,
    DEV_DENIED
  } dev_state_e;

  localparam int unsigned TRAFFIC_PERIOD = 4;

  dev_state_e  state;
  logic        qreqn_meta;
  logic        qreqn_sync;
  logic        qacceptn_q;
  logic        qdeny_q;
  int unsigned wait_count = 0;
  int unsigned traffic_count = 0;
  logic        prev_qreqn;
  bit          prev_live = 1'b0;
  bit          reset_seen = 1'b0;
  int unsigned violations = 0;

  // Outputs of an isolated or unpowered domain are clamped low
  assign qacceptn_o = (iso_en_i === 1'b0 && powered_i === 1'b1) ? qacceptn_q : 1'b0;
  assign qdeny_o    = (iso_en_i === 1'b0 && powered_i === 1'b1) ? qdeny_q : 1'b0;
  assign qactive_o  = (iso_en_i === 1'b0 && powered_i === 1'b1) ? qdev_qactive[Domain] : 1'b0;

  initial begin
    state      = DEV_STOPPED;
    qacceptn_q = 1'b0;
    qdeny_q    = 1'b0;
    qreqn_meta = 1'b0;
    qreqn_sync = 1'b0;
  end

  function automatic void flag(string message);
    if (!models_armed) return;
    violations++;
    fail($sformatf("device %s: %s", dom_name(Domain), message));
  endfunction

  // DEVICE STATE MACHINE
  always @(posedge clk_i or negedge rst_ni or negedge powered_i) begin
    if (rst_ni !== 1'b1 || powered_i !== 1'b1) begin
      state         <= DEV_STOPPED;
      qacceptn_q    <= 1'b0;
      qdeny_q       <= 1'b0;
      qreqn_meta    <= 1'b0;
      qreqn_sync    <= 1'b0;
      wait_count    <= 0;
      traffic_count <= 0;
      reset_seen    <= 1'b1;
    end else begin
      qreqn_meta <= qreqn_i;
      qreqn_sync <= qreqn_meta;

      // first cycle after reset: the port must already be powered and out of isolation
      if (reset_seen && models_armed) begin
        reset_seen <= 1'b0;
        qdev_first_access[Domain]++;
        check(iso_en_i === 1'b0 && powered_i === 1'b1,
              $sformatf("device %s: first cycle after reset seen isolated or unpowered",
                        dom_name(Domain)));
      end

      case (state)
        DEV_RUN: begin
          if (qreqn_sync === 1'b0) begin
            state      <= DEV_REQUEST;
            wait_count <= 0;
          end
        end
        DEV_REQUEST: begin
          if (qreqn_sync === 1'b1) begin
            state <= DEV_RUN;
          end else if (wait_count + 1 >= qdev_delay_cycles[Domain]) begin
            case (qdev_mode[Domain])
              QDEV_ACCEPT: begin
                state      <= DEV_STOPPED;
                qacceptn_q <= 1'b0;
                qdev_accepts[Domain]++;
              end
              QDEV_DENY: begin
                if (qdev_deny_budget[Domain] == 0) begin
                  state      <= DEV_STOPPED;
                  qacceptn_q <= 1'b0;
                  qdev_accepts[Domain]++;
                end else begin
                  state   <= DEV_DENIED;
                  qdeny_q <= 1'b1;
                  qdev_denies[Domain]++;
                  if (qdev_deny_budget[Domain] > 0) qdev_deny_budget[Domain]--;
                end
              end
              default: ;
            endcase
          end else begin
            wait_count <= wait_count + 1;
          end
        end
        DEV_STOPPED: begin
          if (qreqn_sync === 1'b1) begin
            state      <= DEV_RUN;
            qacceptn_q <= 1'b1;
          end
        end
        default: begin
          if (qreqn_sync === 1'b1) begin
            state   <= DEV_RUN;
            qdeny_q <= 1'b0;
          end
        end
      endcase

      // bus traffic while running or finishing before an answer
      if ((state == DEV_RUN || state == DEV_REQUEST) && qdev_traffic_en[Domain]) begin
        traffic_count <= traffic_count + 1;
        if (traffic_count % TRAFFIC_PERIOD == 0) begin
          qdev_traffic[Domain]++;
          if (!qdev_allow_forced[Domain] && iso_en_i !== 1'b0) flag("bus traffic while isolated");
        end
      end
    end
  end

  // PROTOCOL ORDER SEEN FROM THE DEVICE
  always @(posedge clk_i) begin
    bit live;
    live = rst_ni === 1'b1 && powered_i === 1'b1 && iso_en_i === 1'b0;
    if (live && prev_live && !qdev_allow_forced[Domain]) begin
      if (prev_qreqn === 1'b0 && qreqn_i === 1'b1 && qacceptn_q && !qdeny_q) begin
        flag("QREQn withdrawn before an accept or a deny");
      end
      if (prev_qreqn === 1'b1 && qreqn_i === 1'b0 && !qacceptn_q) begin
        flag("QREQn lowered before QACCEPTn returned high");
      end
      if (prev_qreqn === 1'b1 && qreqn_i === 1'b0 && qdeny_q) begin
        flag("QREQn lowered before QDENY returned low");
      end
    end
    if (live && $isunknown(qreqn_i)) flag("QREQn unknown");
    prev_live  = live;
    prev_qreqn = qreqn_i;
  end

  // A transfer into a domain being reset or switched off without an accept
  always @(negedge rst_ni) begin
    if (powered_i === 1'b1 && iso_en_i === 1'b0 && qacceptn_q && state == DEV_RUN
        && !qdev_allow_forced[Domain] && qdev_traffic_en[Domain]) begin
      flag("reset asserted while the device was running");
    end
  end

  always @(posedge iso_en_i) begin
    if (powered_i === 1'b1 && qacceptn_q && !qdev_allow_forced[Domain]) begin
      flag("isolation raised while the device had not accepted");
    end
  end

endmodule
