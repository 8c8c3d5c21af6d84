+incdir+${SHP_ROOT}/rtl/pkg
${SHP_ROOT}/rtl/pkg/shp_pkg.sv
${SHP_ROOT}/dv/unit/shp_unit_pkg.sv
${SHP_ROOT}/rtl/cells/shp_sync_2ff.sv
${SHP_ROOT}/rtl/cells/shp_pulse_sync.sv
${SHP_ROOT}/rtl/cells/shp_cdc_handshake.sv
${SHP_ROOT}/rtl/cells/shp_rst_sync.sv
${SHP_ROOT}/rtl/aon/shp_aon_boot.sv
${SHP_ROOT}/rtl/aon/shp_aon_wake.sv
${SHP_ROOT}/rtl/aon/shp_aon_mode_cdc.sv
${SHP_ROOT}/rtl/aon/shp_aon_mode.sv
${SHP_ROOT}/rtl/aon/shp_aon_ctl.sv
${SHP_ROOT}/dv/unit/regs/shp_aon_tb.sv
