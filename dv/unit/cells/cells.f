+incdir+${SHP_ROOT}/rtl/pkg
${SHP_ROOT}/rtl/pkg/shp_pkg.sv
${SHP_ROOT}/dv/unit/shp_unit_pkg.sv
${SHP_ROOT}/rtl/cells/shp_sync_2ff.sv
${SHP_ROOT}/rtl/cells/shp_pulse_sync.sv
${SHP_ROOT}/rtl/cells/shp_cdc_handshake.sv
${SHP_ROOT}/rtl/cells/shp_gray_sync.sv
${SHP_ROOT}/rtl/cells/shp_rst_sync.sv
${SHP_ROOT}/rtl/cells/shp_rst_release.sv
${SHP_ROOT}/rtl/cells/shp_clk_and.sv
${SHP_ROOT}/rtl/cells/shp_clk_or.sv
${SHP_ROOT}/rtl/cells/shp_rst_comb.sv
${SHP_ROOT}/rtl/cells/shp_clk_gate.sv
${SHP_ROOT}/rtl/cells/shp_clk_mux_gate.sv
${SHP_ROOT}/dv/unit/cells/shp_cells_tb.sv
