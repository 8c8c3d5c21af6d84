+incdir+${SHP_ROOT}/rtl/pkg
${SHP_ROOT}/rtl/pkg/shp_pkg.sv
${SHP_ROOT}/dv/unit/shp_unit_pkg.sv
${SHP_ROOT}/rtl/dvfs/shp_dvfs_pkg.sv
${SHP_ROOT}/rtl/regs/shp_regs_pkg.sv
${SHP_ROOT}/rtl/regs/shp_regs_events.sv
${SHP_ROOT}/rtl/regs/shp_regs_tables.sv
${SHP_ROOT}/rtl/regs/shp_regs_check.sv
${SHP_ROOT}/rtl/regs/shp_regs_droop.sv
${SHP_ROOT}/rtl/regs/shp_regs_pcap.sv
${SHP_ROOT}/rtl/regs/shp_regs_mode_hold.sv
${SHP_ROOT}/rtl/regs/shp_regs.sv
${SHP_ROOT}/dv/unit/regs/shp_regs_tb.sv
