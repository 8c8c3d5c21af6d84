+incdir+${SHP_ROOT}/rtl/pkg
${SHP_ROOT}/rtl/pkg/shp_pkg.sv
${SHP_ROOT}/dv/unit/shp_unit_pkg.sv
${SHP_ROOT}/rtl/therm/shp_therm_chan.sv
${SHP_ROOT}/rtl/therm/shp_therm.sv
${SHP_ROOT}/dv/unit/montherm/shp_therm_tb.sv
