+incdir+${SHP_ROOT}/rtl/pkg
${SHP_ROOT}/rtl/pkg/shp_pkg.sv
${SHP_ROOT}/dv/unit/shp_unit_pkg.sv
${SHP_ROOT}/rtl/cells/shp_sync_2ff.sv
${SHP_ROOT}/rtl/cells/shp_pulse_sync.sv
${SHP_ROOT}/rtl/cells/shp_rst_sync.sv
${SHP_ROOT}/rtl/cells/shp_rst_sync_en.sv
${SHP_ROOT}/rtl/cells/shp_pulse_catch.sv
${SHP_ROOT}/rtl/cells/shp_rst_comb.sv
${SHP_ROOT}/rtl/rst/shp_rst_src.sv
${SHP_ROOT}/rtl/rst/shp_rst_chain.sv
${SHP_ROOT}/rtl/rst/shp_rst.sv
${SHP_ROOT}/dv/unit/lpirst/shp_rst_tb.sv
