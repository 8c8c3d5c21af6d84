+incdir+${SHP_ROOT}/rtl/pkg
${SHP_ROOT}/rtl/pkg/shp_pkg.sv
${SHP_ROOT}/dv/unit/shp_unit_pkg.sv
${SHP_ROOT}/rtl/cells/shp_sync_2ff.sv
${SHP_ROOT}/rtl/cells/shp_rst_sync.sv
${SHP_ROOT}/rtl/cells/shp_rst_release.sv
${SHP_ROOT}/rtl/clk/shp_ro_prediv.sv
${SHP_ROOT}/dv/unit/prediv/shp_prediv_tb.sv
