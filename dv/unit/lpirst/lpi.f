+incdir+${SHP_ROOT}/rtl/pkg
${SHP_ROOT}/rtl/pkg/shp_pkg.sv
${SHP_ROOT}/dv/unit/shp_unit_pkg.sv
${SHP_ROOT}/rtl/cells/shp_sync_2ff.sv
${SHP_ROOT}/rtl/lpi/shp_qch_ctl.sv
${SHP_ROOT}/rtl/lpi/shp_pch_ctl.sv
${SHP_ROOT}/rtl/lpi/shp_lpi.sv
${SHP_ROOT}/dv/unit/lpirst/shp_lpi_dev.sv
${SHP_ROOT}/dv/unit/lpirst/shp_lpi_pdev.sv
${SHP_ROOT}/dv/unit/lpirst/shp_lpi_tb.sv
