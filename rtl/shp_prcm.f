+incdir+${SHP_ROOT}/rtl/pkg
${SHP_ROOT}/rtl/pkg/shp_pkg.sv
${SHP_ROOT}/rtl/cells/shp_sync_2ff.sv
${SHP_ROOT}/rtl/cells/shp_pulse_sync.sv
${SHP_ROOT}/rtl/cells/shp_cdc_handshake.sv
${SHP_ROOT}/rtl/cells/shp_gray_sync.sv
${SHP_ROOT}/rtl/cells/shp_rst_sync.sv
${SHP_ROOT}/rtl/cells/shp_rst_sync_en.sv
${SHP_ROOT}/rtl/cells/shp_rst_release.sv
${SHP_ROOT}/rtl/cells/shp_pulse_catch.sv
${SHP_ROOT}/rtl/cells/shp_clk_and.sv
${SHP_ROOT}/rtl/cells/shp_clk_or.sv
${SHP_ROOT}/rtl/cells/shp_rst_comb.sv
${SHP_ROOT}/rtl/cells/shp_clk_gate.sv
${SHP_ROOT}/rtl/cells/shp_clk_mux_gate.sv
${SHP_ROOT}/rtl/aon/shp_aon_boot.sv
${SHP_ROOT}/rtl/aon/shp_aon_wake.sv
${SHP_ROOT}/rtl/aon/shp_aon_mode_cdc.sv
${SHP_ROOT}/rtl/aon/shp_aon_mode.sv
${SHP_ROOT}/rtl/aon/shp_aon_ctl.sv
${SHP_ROOT}/rtl/rst/shp_rst_src.sv
${SHP_ROOT}/rtl/rst/shp_rst_chain.sv
${SHP_ROOT}/rtl/rst/shp_rst.sv
${SHP_ROOT}/rtl/power/shp_pd_sched.sv
${SHP_ROOT}/rtl/power/shp_pd_ctl.sv
${SHP_ROOT}/rtl/lpi/shp_qch_ctl.sv
${SHP_ROOT}/rtl/lpi/shp_pch_ctl.sv
${SHP_ROOT}/rtl/lpi/shp_lpi.sv
${SHP_ROOT}/rtl/clk/shp_ro_prediv.sv
${SHP_ROOT}/rtl/clk/shp_clk_glitchfree_mux.sv
${SHP_ROOT}/rtl/clk/shp_clk_stretch.sv
${SHP_ROOT}/rtl/clk/shp_clk_div.sv
${SHP_ROOT}/rtl/clk/shp_clk_timer.sv
${SHP_ROOT}/rtl/clk/shp_clk_watch.sv
${SHP_ROOT}/rtl/clk/shp_clk_switch_ctl.sv
${SHP_ROOT}/rtl/clk/shp_clk_switch_hold.sv
${SHP_ROOT}/rtl/clk/shp_clk_seq_clock.sv
${SHP_ROOT}/rtl/clk/shp_clk_slice.sv
${SHP_ROOT}/rtl/clk/shp_clkgen.sv
${SHP_ROOT}/rtl/clk/shp_clkmon_meter.sv
${SHP_ROOT}/rtl/clk/shp_clkmon_eval.sv
${SHP_ROOT}/rtl/clk/shp_clkmon_refwd.sv
${SHP_ROOT}/rtl/clk/shp_clkmon.sv
${SHP_ROOT}/rtl/dvfs/shp_dvfs_pkg.sv
${SHP_ROOT}/rtl/dvfs/shp_dvfs_vreg.sv
${SHP_ROOT}/rtl/dvfs/shp_dvfs_pll.sv
${SHP_ROOT}/rtl/dvfs/shp_dvfs_slices.sv
${SHP_ROOT}/rtl/dvfs/shp_dvfs_voltage_check.sv
${SHP_ROOT}/rtl/dvfs/shp_dvfs_rail.sv
${SHP_ROOT}/rtl/dvfs/shp_dvfs.sv
${SHP_ROOT}/rtl/avs/shp_avs_cpm.sv
${SHP_ROOT}/rtl/avs/shp_avs_loop.sv
${SHP_ROOT}/rtl/avs/shp_avs.sv
${SHP_ROOT}/rtl/therm/shp_therm_chan.sv
${SHP_ROOT}/rtl/therm/shp_therm.sv
${SHP_ROOT}/rtl/droop/shp_droop.sv
${SHP_ROOT}/rtl/pcap/shp_pcap.sv
${SHP_ROOT}/rtl/regs/shp_regs_pkg.sv
${SHP_ROOT}/rtl/regs/shp_regs_events.sv
${SHP_ROOT}/rtl/regs/shp_regs_tables.sv
${SHP_ROOT}/rtl/regs/shp_regs_check.sv
${SHP_ROOT}/rtl/regs/shp_regs_droop.sv
${SHP_ROOT}/rtl/regs/shp_regs_mode_hold.sv
${SHP_ROOT}/rtl/regs/shp_regs.sv
${SHP_ROOT}/rtl/top/shp_prcm_top.sv
