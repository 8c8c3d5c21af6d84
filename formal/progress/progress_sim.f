+incdir+${SHP_ROOT}/rtl/pkg
${SHP_ROOT}/rtl/pkg/shp_pkg.sv
${SHP_ROOT}/dv/unit/shp_unit_pkg.sv
${SHP_ROOT}/rtl/cells/shp_sync_2ff.sv
${SHP_ROOT}/rtl/power/shp_pd_sched.sv
${SHP_ROOT}/rtl/power/shp_pd_ctl.sv
${SHP_ROOT}/rtl/lpi/shp_qch_ctl.sv
${SHP_ROOT}/rtl/lpi/shp_pch_ctl.sv
${SHP_ROOT}/formal/progress/shp_progress_follower.sv
${SHP_ROOT}/formal/progress/shp_progress_formal.sv
${SHP_ROOT}/formal/progress/shp_progress_sva.sv
${SHP_ROOT}/formal/progress/shp_progress_sim.sv
