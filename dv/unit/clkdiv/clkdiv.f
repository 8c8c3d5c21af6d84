+incdir+${SHP_ROOT}/rtl/pkg
${SHP_ROOT}/rtl/pkg/shp_pkg.sv
${SHP_ROOT}/dv/unit/shp_unit_pkg.sv
${SHP_ROOT}/rtl/cells/shp_sync_2ff.sv
${SHP_ROOT}/rtl/cells/shp_pulse_catch.sv
${SHP_ROOT}/rtl/cells/shp_clk_or.sv
${SHP_ROOT}/rtl/cells/shp_clk_gate.sv
${SHP_ROOT}/rtl/clk/shp_clk_stretch.sv
${SHP_ROOT}/rtl/clk/shp_clk_div.sv
${SHP_ROOT}/dv/unit/clkdiv/shp_stretch_model.sv
${SHP_ROOT}/dv/cover/shp_cover_div.sv
${SHP_ROOT}/dv/cover/shp_cover_bind.sv
${SHP_ROOT}/dv/unit/clkdiv/shp_clkdiv_tb.sv
