+incdir+${SHP_ROOT}/rtl/pkg
${SHP_ROOT}/rtl/pkg/shp_pkg.sv
${SHP_ROOT}/dv/unit/shp_unit_pkg.sv
${SHP_ROOT}/rtl/cells/shp_sync_2ff.sv
${SHP_ROOT}/rtl/cells/shp_pulse_catch.sv
${SHP_ROOT}/rtl/cells/shp_rst_sync.sv
${SHP_ROOT}/rtl/cells/shp_rst_release.sv
${SHP_ROOT}/rtl/cells/shp_cdc_handshake.sv
${SHP_ROOT}/rtl/cells/shp_clk_and.sv
${SHP_ROOT}/rtl/cells/shp_clk_or.sv
${SHP_ROOT}/rtl/cells/shp_rst_comb.sv
${SHP_ROOT}/rtl/cells/shp_clk_gate.sv
${SHP_ROOT}/rtl/cells/shp_clk_mux_gate.sv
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
${SHP_ROOT}/dv/unit/clkdiv/shp_stretch_model.sv
${SHP_ROOT}/dv/cover/shp_cover_clk.sv
${SHP_ROOT}/dv/cover/shp_cover_div.sv
${SHP_ROOT}/dv/cover/shp_cover_bind.sv
${SHP_ROOT}/dv/unit/clkgen/shp_clkgen_tb.sv
