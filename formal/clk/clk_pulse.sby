[tasks]
bmc
prove
stretch
switch
cover

[options]
bmc: mode bmc
bmc: depth 60
prove: mode prove
prove: depth 60
stretch: mode prove
stretch: depth 60
switch: mode prove
switch: depth 60
cover: mode cover
cover: depth 72
multiclock on

[engines]
bmc: smtbmc yices
prove: abc pdr
stretch: abc pdr
switch: abc pdr
cover: smtbmc yices

[script]
bmc: read_slang -DSYNTHESIS -DPULSE -I . --top shp_clk_pulse_fv shp_pkg.sv shp_sync_2ff.sv shp_pulse_catch.sv shp_rst_sync.sv shp_rst_comb.sv shp_clk_and.sv shp_clk_or.sv shp_clk_gate.sv shp_clk_mux_gate.sv shp_clk_glitchfree_mux.sv shp_clk_stretch.sv shp_clk_div.sv shp_clk_timer.sv shp_clk_switch_ctl.sv shp_clk_switch_hold.sv shp_clk_fv_monitor.sv shp_clk_pulse_fv.sv
prove: read_slang -DSYNTHESIS -DPULSE -I . --top shp_clk_pulse_fv shp_pkg.sv shp_sync_2ff.sv shp_pulse_catch.sv shp_rst_sync.sv shp_rst_comb.sv shp_clk_and.sv shp_clk_or.sv shp_clk_gate.sv shp_clk_mux_gate.sv shp_clk_glitchfree_mux.sv shp_clk_stretch.sv shp_clk_div.sv shp_clk_timer.sv shp_clk_switch_ctl.sv shp_clk_switch_hold.sv shp_clk_fv_monitor.sv shp_clk_pulse_fv.sv
cover: read_slang -DSYNTHESIS -DPULSE -I . --top shp_clk_pulse_fv shp_pkg.sv shp_sync_2ff.sv shp_pulse_catch.sv shp_rst_sync.sv shp_rst_comb.sv shp_clk_and.sv shp_clk_or.sv shp_clk_gate.sv shp_clk_mux_gate.sv shp_clk_glitchfree_mux.sv shp_clk_stretch.sv shp_clk_div.sv shp_clk_timer.sv shp_clk_switch_ctl.sv shp_clk_switch_hold.sv shp_clk_fv_monitor.sv shp_clk_pulse_fv.sv
stretch: read_slang -DSYNTHESIS -DSTRETCH -I . --top shp_clk_pulse_fv shp_pkg.sv shp_sync_2ff.sv shp_pulse_catch.sv shp_rst_sync.sv shp_rst_comb.sv shp_clk_and.sv shp_clk_or.sv shp_clk_gate.sv shp_clk_mux_gate.sv shp_clk_glitchfree_mux.sv shp_clk_stretch.sv shp_clk_div.sv shp_clk_timer.sv shp_clk_switch_ctl.sv shp_clk_switch_hold.sv shp_clk_fv_monitor.sv shp_clk_pulse_fv.sv
switch: read_slang -DSYNTHESIS -DSWITCH -I . --top shp_clk_pulse_fv shp_pkg.sv shp_sync_2ff.sv shp_pulse_catch.sv shp_rst_sync.sv shp_rst_comb.sv shp_clk_and.sv shp_clk_or.sv shp_clk_gate.sv shp_clk_mux_gate.sv shp_clk_glitchfree_mux.sv shp_clk_stretch.sv shp_clk_div.sv shp_clk_timer.sv shp_clk_switch_ctl.sv shp_clk_switch_hold.sv shp_clk_fv_monitor.sv shp_clk_pulse_fv.sv
prep -top shp_clk_pulse_fv
formalff -clk2ff c:*u_monitor.*

[files]
../../rtl/pkg/shp_pkg.sv
../../rtl/pkg/shp_assert.svh
../../rtl/cells/shp_sync_2ff.sv
../../rtl/cells/shp_pulse_catch.sv
../../rtl/cells/shp_rst_sync.sv
../../rtl/cells/shp_rst_comb.sv
../../rtl/cells/shp_clk_and.sv
../../rtl/cells/shp_clk_or.sv
../../rtl/cells/shp_clk_gate.sv
../../rtl/cells/shp_clk_mux_gate.sv
../../rtl/clk/shp_clk_glitchfree_mux.sv
../../rtl/clk/shp_clk_stretch.sv
../../rtl/clk/shp_clk_div.sv
../../rtl/clk/shp_clk_timer.sv
../../rtl/clk/shp_clk_switch_ctl.sv
../../rtl/clk/shp_clk_switch_hold.sv
shp_clk_fv_monitor.sv
shp_clk_pulse_fv.sv
