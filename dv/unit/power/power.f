+incdir+${SHP_ROOT}/rtl/pkg
${SHP_ROOT}/rtl/pkg/shp_pkg.sv
${SHP_ROOT}/dv/unit/shp_unit_pkg.sv
${SHP_ROOT}/rtl/cells/shp_sync_2ff.sv
${SHP_ROOT}/rtl/power/shp_pd_sched.sv
${SHP_ROOT}/rtl/power/shp_pd_ctl.sv
${SHP_ROOT}/dv/unit/power/shp_pd_stub.sv
${SHP_ROOT}/dv/unit/power/shp_pd_tb.sv
