// Placeholder body: outputs tied off until the unit is written.
`include "shp_assert.svh"

module shp_pd_ctl
  import shp_pkg::*;
#(
  parameter logic HasRetention = 1'b1
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic                      us_tick_i,
  input  logic                      target_on_i,
  input  logic                      token_i,
  input  logic                      children_off_i,
  input  logic                      parents_normal_i,
  input  logic                      hold_off_i,
  input  logic                      force_i,
  input  logic [CNT_W-1:0]          pwrgood_cnt_i,
  input  logic [CNT_W-1:0]          sw_timeout_us_i,
  input  logic [CNT_W-1:0]          deny_backoff_i,
  input  logic                      ret_en_i,
  input  logic                      sram_off_i,
  input  logic                      sw_trickle_ack_i,
  input  logic                      sw_main_ack_i,
  input  logic                      q_stopped_i,
  input  logic                      q_denied_i,
  input  logic                      q_running_i,
  input  logic                      clk_stopped_i,
  input  logic                      clk_running_i,
  input  logic                      rst_released_i,
  output pd_state_e                 state_o,
  output logic                      token_hold_o,
  output logic                      powering_up_o,
  output logic                      sw_trickle_en_o,
  output logic                      sw_main_en_o,
  output logic                      iso_en_o,
  output logic                      ret_save_o,
  output logic                      ret_restore_o,
  output sram_pm_e                  sram_pm_o,
  output logic                      q_stop_req_o,
  output logic                      clk_stop_req_o,
  output logic                      clk_stop_arm_o,
  output logic                      soft_rst_hold_o,
  output logic                      done_evt_o,
  output logic                      deny_evt_o,
  output logic                      timeout_evt_o
);

  assign state_o = PD_OFF;
  assign token_hold_o = '0;
  assign powering_up_o = '0;
  assign sw_trickle_en_o = '0;
  assign sw_main_en_o = '0;
  assign iso_en_o = '0;
  assign ret_save_o = '0;
  assign ret_restore_o = '0;
  assign sram_pm_o = SRAM_OFF;
  assign q_stop_req_o = '0;
  assign clk_stop_req_o = '0;
  assign clk_stop_arm_o = '0;
  assign soft_rst_hold_o = '0;
  assign done_evt_o = '0;
  assign deny_evt_o = '0;
  assign timeout_evt_o = '0;

endmodule
