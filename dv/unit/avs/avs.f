+incdir+${SHP_ROOT}/rtl/pkg
${SHP_ROOT}/rtl/pkg/shp_pkg.sv
${SHP_ROOT}/dv/unit/shp_unit_pkg.sv
${SHP_ROOT}/rtl/cells/shp_sync_2ff.sv
${SHP_ROOT}/rtl/cells/shp_req_ack_capture.sv
${SHP_ROOT}/rtl/avs/shp_avs_cpm.sv
${SHP_ROOT}/rtl/avs/shp_avs_loop.sv
${SHP_ROOT}/rtl/avs/shp_avs.sv
${SHP_ROOT}/dv/cover/shp_cover_avs.sv
${SHP_ROOT}/dv/unit/avs/shp_avs_tb.sv
