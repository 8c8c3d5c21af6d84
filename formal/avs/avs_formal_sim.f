+incdir+${SHP_ROOT}/rtl/pkg
${SHP_ROOT}/rtl/pkg/shp_pkg.sv
${SHP_ROOT}/dv/unit/shp_unit_pkg.sv
${SHP_ROOT}/rtl/cells/shp_sync_2ff.sv
${SHP_ROOT}/rtl/cells/shp_req_ack_capture.sv
${SHP_ROOT}/rtl/dvfs/shp_dvfs_pkg.sv
${SHP_ROOT}/rtl/dvfs/shp_dvfs_vreg.sv
${SHP_ROOT}/rtl/dvfs/shp_dvfs_pll.sv
${SHP_ROOT}/rtl/dvfs/shp_dvfs_slices.sv
${SHP_ROOT}/rtl/dvfs/shp_dvfs_voltage_check.sv
${SHP_ROOT}/rtl/dvfs/shp_dvfs_rail.sv
${SHP_ROOT}/rtl/avs/shp_avs_cpm.sv
${SHP_ROOT}/rtl/avs/shp_avs_loop.sv
${SHP_ROOT}/formal/avs/shp_avs_formal.sv
${SHP_ROOT}/formal/avs/shp_avs_formal_sva.sv
${SHP_ROOT}/formal/avs/shp_avs_formal_sim.sv
