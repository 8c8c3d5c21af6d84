// Cycle-level stand-ins for the switch chain, Q-Channel, clock and reset units of one domain.
`timescale 1ns / 1ps

module shp_pd_stub (
    input logic clk_i,
    input logic rst_ni,
    // switch chain
    input logic trickle_en_i,
    input logic main_en_i,
    output logic trickle_ack_o,
    output logic main_ack_o,
    // Q-Channel controller and device
    input logic q_stop_req_i,
    input logic force_i,
    output logic q_stopped_o,
    output logic q_denied_o,
    output logic q_running_o,
    // clock generator
    input logic clk_stop_req_i,
    input logic clk_stop_arm_i,
    output logic clk_stopped_o,
    output logic clk_running_o,
    // reset unit
    input logic soft_rst_hold_i,
    output logic rst_released_o,
    // P-Channel controller and device
    input shp_pkg::pstate_e p_req_state_i,
    output logic p_done_o,
    output logic p_denied_o,
    // settings
    input int trickle_delay,
    input int main_delay,
    input logic trickle_dead,
    input logic main_dead,
    input int quiesce_time,  // QREQn fall to QACCEPTn fall
    input int deny_limit,  // deny until this many denies were given
    input int clk_delay,
    input int rst_delay,
    input int p_time,  // request change to the device's answer
    input int p_deny_limit,  // deny until this many P denies were given
    input logic q_held,  // request never answered, controller forced the channel to Q_STOPPED
    // device view for the checks
    output int denies_given_o,
    output int p_denies_given_o,
    output int p_moves_o,
    output logic device_running_o,
    output logic device_accepted_o
);

  // SWITCH CHAIN
  int trickle_count;
  int main_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trickle_ack_o <= 1'b0;
      main_ack_o    <= 1'b0;
      trickle_count <= 0;
      main_count    <= 0;
    end else begin
      if (trickle_en_i == trickle_ack_o || (trickle_en_i && trickle_dead)) begin
        trickle_count <= 0;
      end else if (trickle_count + 1 >= trickle_delay) begin
        trickle_ack_o <= trickle_en_i;
        trickle_count <= 0;
      end else begin
        trickle_count <= trickle_count + 1;
      end
      if (main_en_i == main_ack_o || (main_en_i && main_dead)) begin
        main_count <= 0;
      end else if (main_count + 1 >= main_delay) begin
        main_ack_o <= main_en_i;
        main_count <= 0;
      end else begin
        main_count <= main_count + 1;
      end
    end
  end

  // Q-CHANNEL AND DEVICE
  typedef enum logic [2:0] {
    Q_RUN,
    Q_REQUEST,
    Q_STOPPED,
    Q_EXIT,
    Q_BLOCKED
  } q_state_e;

  q_state_e q_state;
  int q_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q_state           <= Q_STOPPED;
      q_count           <= 0;
      q_denied_o        <= 1'b0;
      denies_given_o    <= 0;
      device_accepted_o <= 1'b1;
    end else begin
      q_denied_o <= 1'b0;
      if (!rst_released_o) begin
        q_state           <= Q_STOPPED;
        device_accepted_o <= 1'b1;
      end else if (q_held) begin
        q_state <= Q_STOPPED;
      end else begin
        unique case (q_state)
          Q_RUN: begin
            if (q_stop_req_i) begin
              q_state <= Q_REQUEST;
              q_count <= 0;
            end
          end
          // QREQn falls one cycle after the request, the device answers after
          // quiesce_time and the answer is seen three cycles later.
          Q_REQUEST: begin
            q_count <= q_count + 1;
            if (q_count == quiesce_time && denies_given_o >= deny_limit) begin
              device_accepted_o <= 1'b1;
            end
            if (q_count == quiesce_time + 3) begin
              if (denies_given_o < deny_limit) begin
                denies_given_o <= denies_given_o + 1;
                q_denied_o <= 1'b1;
                q_count    <= 0;
                if (!force_i) begin
                  q_state <= Q_BLOCKED;
                end
              end else begin
                q_state <= Q_STOPPED;
              end
            end
          end
          Q_BLOCKED: begin
            if (!q_stop_req_i) begin
              q_state <= Q_EXIT;
              q_count <= 0;
            end
          end
          Q_STOPPED: begin
            if (!q_stop_req_i) begin
              q_state <= Q_EXIT;
              q_count <= 0;
            end
          end
          default: begin
            q_count <= q_count + 1;
            if (q_count == 3) begin
              device_accepted_o <= 1'b0;
            end
            if (q_count == 5) begin
              q_state <= Q_RUN;
            end
          end
        endcase
      end
    end
  end

  assign q_stopped_o      = q_state == Q_STOPPED;
  assign q_running_o      = q_state == Q_RUN;
  assign device_running_o = q_state == Q_RUN;

  // CLOCK GENERATOR
  // With the arm set, the gate closes from the device's accept, as the slices do.
  logic gate_wanted;
  logic clocks_on;
  int   clk_count;

  assign gate_wanted = clk_stop_req_i || (clk_stop_arm_i && device_accepted_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clocks_on <= 1'b0;
      clk_count <= 0;
    end else if (gate_wanted != clocks_on) begin
      clk_count <= 0;
    end else if (clk_count + 1 >= clk_delay) begin
      clocks_on <= !gate_wanted;
      clk_count <= 0;
    end else begin
      clk_count <= clk_count + 1;
    end
  end

  assign clk_running_o = clocks_on;
  assign clk_stopped_o = !clocks_on;

  // RESET UNIT
  // The output synchronizers run on the undivided slice clock, so a release
  // does not wait for the gate.
  int rst_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rst_released_o <= 1'b0;
      rst_count      <= 0;
    end else if (soft_rst_hold_i) begin
      rst_released_o <= 1'b0;
      rst_count      <= 0;
    end else if (!rst_released_o) begin
      if (rst_count + 1 >= rst_delay) begin
        rst_released_o <= 1'b1;
      end else begin
        rst_count <= rst_count + 1;
      end
    end
  end

  // P-CHANNEL
  // A new request clears both answers. The device answers after p_time
  // cycles. Under force_i a deny is held for four cycles and then the
  // channel is forced, as shp_lpi does after LPI_TIMEOUT.
  shp_pkg::pstate_e p_seen;
  int p_count;
  int p_deny_hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_seen           <= shp_pkg::PST_OFF;
      p_done_o         <= 1'b0;
      p_denied_o       <= 1'b0;
      p_count          <= 0;
      p_deny_hold      <= 0;
      p_denies_given_o <= 0;
      p_moves_o        <= 0;
    end else if (p_req_state_i != p_seen) begin
      p_seen      <= p_req_state_i;
      p_done_o    <= 1'b0;
      p_denied_o  <= 1'b0;
      p_count     <= 0;
      p_deny_hold <= 0;
    end else if (!p_done_o && !p_denied_o) begin
      p_count <= p_count + 1;
      if (p_count + 1 >= p_time) begin
        if (p_denies_given_o < p_deny_limit) begin
          p_denied_o       <= 1'b1;
          p_denies_given_o <= p_denies_given_o + 1;
        end else begin
          p_done_o  <= 1'b1;
          p_moves_o <= p_moves_o + 1;
        end
      end
    end else if (p_denied_o && force_i) begin
      p_deny_hold <= p_deny_hold + 1;
      if (p_deny_hold == 3) begin
        p_denied_o <= 1'b0;
        p_done_o   <= 1'b1;
        p_moves_o  <= p_moves_o + 1;
      end
    end
  end

endmodule
