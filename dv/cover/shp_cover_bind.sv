// Binds the cover point modules into the design.

bind shp_pd_ctl shp_cover_pd u_cover_pd (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .state_q    (state_q),
    .state_d    (state_d),
    .live_q     (live_q),
    .target_on_i(target_on_i)
);

bind shp_pd_sched shp_cover_sched u_cover_sched (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .fw_picked_i   (pick_fw),
    .any_picked_i  (pick_fw || pick_aon),
    .mode_busy_i   (mode_busy_i),
    .hot_shutdown_i(hot_shutdown_i),
    .reject_i      (reject),
    .refuse_i      (s2_refuse_q),
    .dep_fail_i    (s2_dep_fail_q),
    .aon_port_i    (s2_port_q == PORT_AON),
    .held_report_i (|held_send)
);

bind shp_aon_mode shp_cover_mode u_cover_mode (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .kind_i    (kind_q),
    .mode_i    (mode_q),
    .abort_i   (abort_q),
    .hot_i     (hot_q),
    .hot_idle_i(state_q == ModeHotIdle),
    .hot_off_i (state_q == ModeHotOff),
    .hot_boot_i(state_q == ModeHotBoot)
);

bind shp_prcm_top shp_cover_reset u_cover_reset (
    .ref_clk_i      (ref_clk_i),
    .sys_clk_i      (sys_clk_i),
    .por_ni         (por_ni),
    .aon_rst_ni     (aon_rst_n),
    .core_rst_ni    (core_rst_n),
    .cause_q_i      (u_rst.u_src.cause_q),
    .cause_d_i      (u_rst.u_src.cause_d),
    .core_release_i (u_rst.u_src.core_release_o),
    .cold_rst_i     (u_rst.u_src.cold_rst_o),
    .warm_req_i     (u_rst.u_src.warm_req_o),
    .wake_counted_i (u_aon_ctl.u_wake.counted),
    .wake_record_i  (u_aon_ctl.u_wake.record_i),
    .apb_sel_i      (psel_i),
    .aon_bus_valid_i(aon_bus_valid)
);

bind shp_dvfs_rail shp_cover_dvfs u_cover_dvfs (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .rail_i      (Rail),
    .finish_i    (state_q == DvfsDone && off_mode_q == OffNone && !aborting_q && !refused_q),
    .dst_i       (dst_q),
    .cur_i       (cur_q),
    .err_evt_i   (err_evt_o),
    .err_i       (err_o),
    .trim_start_i(state_q == DvfsIdle && state_d inside {DvfsTrimCode, DvfsTrimReq}),
    .pending_i   (start)
);

bind shp_clk_switch_ctl shp_cover_clk u_cover_clk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .switch_i       (start_switch || abort),
    .from_i         (req_q),
    .to_i           (tgt_i),
    .linger_i       (linger),
    .fail_i         (src_fail_i),
    .timeout_first_i(timeout_first),
    .kill_i         (kill_q)
);

bind shp_clk_div shp_cover_div u_cover_div (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .div_q_i     (cur_div_q),
    .div_d_i     (cur_div_d),
    .stop_i      (stop),
    .throttle_i  (throttle),
    .droop_i     (droop_i),
    .en_i        (droop_en_i),
    .droop_seen_i(droop_seen),
    .level_i     (stretch_level),
    .cap_i       (cap_level_i),
    .stretch_i   (stretch_o),
    .hush_ack_i  (hush_ack_o)
);

bind shp_therm shp_cover_therm u_cover_therm (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .warn_i        (|warn),
    .crit_i        (|crit),
    .fault_i       (|fault),
    .capped_i      (cap_q != {NUM_RAILS{NoCap}}),
    .throttle_i    (throttle_q),
    .cool_i        (cool_q),
    .hot_shutdown_i(hot_shutdown_q)
);

bind shp_qch_ctl shp_cover_lpi u_cover_lpi (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .p_channel_i  (1'b0),
    .denied_i     (denied_o),
    .wake_i       (wake_o),
    .timeout_evt_i(timeout_evt_o),
    .forced_evt_i (forced_evt_o)
);

bind shp_pch_ctl shp_cover_lpi u_cover_lpi (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .p_channel_i  (1'b1),
    .denied_i     (denied_o),
    .wake_i       (wake_o),
    .timeout_evt_i(timeout_evt_o),
    .forced_evt_i (forced_evt_o)
);

bind shp_clkmon_eval shp_cover_meter u_cover_meter (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .result_i      (valid3_q),
    .enable_i      (enable_i),
    .masked_i      (masked3_q),
    .zero_i        (zero3_q),
    .saturated_i   (full3_q),
    .out_of_range_i(out_of_range),
    .range_prev_i  (range_prev_q),
    .fail_evt_i    (fail_evt_o),
    .fail_clr_i    (fail_clr_i && fail_q)
);

bind shp_droop shp_cover_droop #(
    .MaskW(MaskW)
) u_cover_droop (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .caught_i   (caught),
    .normal_i   (normal),
    .clear_i    (cfg_i.cnt_clr),
    .count_i    (count_q),
    .stuck_i    (stuck_q),
    .fired_i    (fired_q),
    .running_i  (running),
    .rail_code_i(rail_code_i),
    .margin_i   (cfg_i.margin),
    .thresh_d_i (thresh_d),
    .thresh_q_i (thresh_q),
    .left_i     (left_q),
    .stretch_i  (stretch_i)
);

bind shp_pcap shp_cover_pcap u_cover_pcap (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .cfg_i         (cfg_i),
    .stat_i        (stat_o),
    .pd_state_i    (pd_state_i),
    .clk_running_i (clk_running_i),
    .rst_released_i(rst_released_i),
    .compute_busy_i(compute_busy_i),
    .throttle_i    (throttle_i),
    .stretch_i     (stretch_i),
    .act_req_i     (act_req_o),
    .act_ack_i     (act_ack_i),
    .cap_level_i   (cap_level_o)
);
