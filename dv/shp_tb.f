+incdir+${SHP_ROOT}/dv/tb
+incdir+${SHP_ROOT}/dv/tests
${SHP_ROOT}/dv/tb/shp_tb_pkg.sv
${SHP_ROOT}/dv/model/shp_ref_model.sv
${SHP_ROOT}/dv/model/shp_ref_clock.sv
${SHP_ROOT}/dv/model/shp_ref_system.sv
${SHP_ROOT}/dv/model/shp_ref_modes.sv
${SHP_ROOT}/dv/model/shp_ref_avs.sv
${SHP_ROOT}/dv/model/shp_ref_droop.sv
${SHP_ROOT}/dv/model/shp_ref_pcap.sv
${SHP_ROOT}/dv/models/shp_tb_ro_model.sv
${SHP_ROOT}/dv/models/shp_tb_pll_model.sv
${SHP_ROOT}/dv/models/shp_tb_vreg_model.sv
${SHP_ROOT}/dv/models/shp_tb_cpm_model.sv
${SHP_ROOT}/dv/models/shp_tb_droop_model.sv
${SHP_ROOT}/dv/models/shp_tb_act_model.sv
${SHP_ROOT}/dv/models/shp_tb_period_checker.sv
${SHP_ROOT}/dv/models/shp_tb_tsens_model.sv
${SHP_ROOT}/dv/models/shp_tb_clk_checker.sv
${SHP_ROOT}/dv/models/shp_tb_apb_master.sv
${SHP_ROOT}/dv/models/shp_tb_switch_chain.sv
${SHP_ROOT}/dv/models/shp_tb_otp_model.sv
${SHP_ROOT}/dv/models/shp_tb_qdev_model.sv
${SHP_ROOT}/dv/models/shp_tb_pdev_model.sv
${SHP_ROOT}/dv/models/shp_tb_ret_model.sv
${SHP_ROOT}/dv/cover/shp_cover_pd.sv
${SHP_ROOT}/dv/cover/shp_cover_sched.sv
${SHP_ROOT}/dv/cover/shp_cover_mode.sv
${SHP_ROOT}/dv/cover/shp_cover_reset.sv
${SHP_ROOT}/dv/cover/shp_cover_dvfs.sv
${SHP_ROOT}/dv/cover/shp_cover_clk.sv
${SHP_ROOT}/dv/cover/shp_cover_div.sv
${SHP_ROOT}/dv/cover/shp_cover_therm.sv
${SHP_ROOT}/dv/cover/shp_cover_lpi.sv
${SHP_ROOT}/dv/cover/shp_cover_meter.sv
${SHP_ROOT}/dv/cover/shp_cover_avs.sv
${SHP_ROOT}/dv/cover/shp_cover_droop.sv
${SHP_ROOT}/dv/cover/shp_cover_pcap.sv
${SHP_ROOT}/dv/cover/shp_cover_bind.sv
${SHP_ROOT}/dv/tb/shp_tb.sv
