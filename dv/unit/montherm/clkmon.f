+incdir+${SHP_ROOT}/rtl/pkg
${SHP_ROOT}/rtl/pkg/shp_pkg.sv
${SHP_ROOT}/dv/unit/shp_unit_pkg.sv
${SHP_ROOT}/rtl/cells/shp_sync_2ff.sv
${SHP_ROOT}/rtl/cells/shp_pulse_sync.sv
${SHP_ROOT}/rtl/cells/shp_gray_sync.sv
${SHP_ROOT}/rtl/cells/shp_rst_sync.sv
${SHP_ROOT}/rtl/clk/shp_clkmon_meter.sv
${SHP_ROOT}/rtl/clk/shp_clkmon_eval.sv
${SHP_ROOT}/rtl/clk/shp_clkmon_refwd.sv
${SHP_ROOT}/rtl/clk/shp_clkmon.sv
${SHP_ROOT}/dv/unit/montherm/shp_clkmon_tb.sv
