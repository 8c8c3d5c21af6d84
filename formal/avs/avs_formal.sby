[tasks]
owner
negative
step
cover

[options]
owner: mode prove
negative: mode prove
step: mode prove
cover: mode cover
cover: depth 40

[engines]
owner: abc pdr
negative: abc pdr
step: abc pdr
cover: smtbmc yices

[script]
owner: read_slang -D SYNTHESIS -D FORMAL -D ONE_OWNER -I . shp_pkg.sv shp_sync_2ff.sv shp_dvfs_pkg.sv shp_dvfs_vreg.sv shp_dvfs_pll.sv shp_dvfs_slices.sv shp_dvfs_voltage_check.sv shp_dvfs_rail.sv shp_req_ack_capture.sv shp_avs_cpm.sv shp_avs_loop.sv shp_avs_formal.sv --top shp_avs_formal
negative: read_slang -D SYNTHESIS -D FORMAL -D NO_NEGATIVE -I . shp_pkg.sv shp_sync_2ff.sv shp_dvfs_pkg.sv shp_dvfs_vreg.sv shp_dvfs_pll.sv shp_dvfs_slices.sv shp_dvfs_voltage_check.sv shp_dvfs_rail.sv shp_req_ack_capture.sv shp_avs_cpm.sv shp_avs_loop.sv shp_avs_formal.sv --top shp_avs_formal
step: read_slang -D SYNTHESIS -D FORMAL -D ONE_STEP -I . shp_pkg.sv shp_sync_2ff.sv shp_dvfs_pkg.sv shp_dvfs_vreg.sv shp_dvfs_pll.sv shp_dvfs_slices.sv shp_dvfs_voltage_check.sv shp_dvfs_rail.sv shp_req_ack_capture.sv shp_avs_cpm.sv shp_avs_loop.sv shp_avs_formal.sv --top shp_avs_formal
cover: read_slang -D SYNTHESIS -D FORMAL -D REACH -I . shp_pkg.sv shp_sync_2ff.sv shp_dvfs_pkg.sv shp_dvfs_vreg.sv shp_dvfs_pll.sv shp_dvfs_slices.sv shp_dvfs_voltage_check.sv shp_dvfs_rail.sv shp_req_ack_capture.sv shp_avs_cpm.sv shp_avs_loop.sv shp_avs_formal.sv --top shp_avs_formal
prep -top shp_avs_formal

[files]
../../rtl/pkg/shp_pkg.sv
../../rtl/pkg/shp_assert.svh
../../rtl/cells/shp_sync_2ff.sv
../../rtl/cells/shp_req_ack_capture.sv
../../rtl/dvfs/shp_dvfs_pkg.sv
../../rtl/avs/shp_avs_cpm.sv
../../rtl/avs/shp_avs_loop.sv
../../rtl/dvfs/shp_dvfs_vreg.sv
../../rtl/dvfs/shp_dvfs_pll.sv
../../rtl/dvfs/shp_dvfs_slices.sv
../../rtl/dvfs/shp_dvfs_voltage_check.sv
../../rtl/dvfs/shp_dvfs_rail.sv
shp_avs_formal.sv
