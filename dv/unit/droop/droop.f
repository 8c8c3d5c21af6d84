+incdir+${SHP_ROOT}/rtl/pkg
${SHP_ROOT}/rtl/pkg/shp_pkg.sv
${SHP_ROOT}/dv/unit/shp_unit_pkg.sv
${SHP_ROOT}/rtl/cells/shp_sync_2ff.sv
${SHP_ROOT}/rtl/cells/shp_pulse_catch.sv
${SHP_ROOT}/rtl/droop/shp_droop.sv
${SHP_ROOT}/dv/cover/shp_cover_droop.sv
${SHP_ROOT}/dv/cover/shp_cover_bind.sv
${SHP_ROOT}/dv/unit/droop/shp_droop_tb.sv
