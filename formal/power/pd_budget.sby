[tasks]
bmc
prove
fixed

[options]
bmc: mode bmc
bmc: depth 30
prove: mode prove
fixed: mode prove

[engines]
bmc: smtbmc yices
prove: abc pdr
fixed: abc pdr

[script]
bmc: read_slang -D SYNTHESIS -D BUDGET -I . shp_pkg.sv shp_sync_2ff.sv shp_pd_sched.sv shp_pd_ctl.sv shp_pd_formal.sv --top shp_pd_formal
prove: read_slang -D SYNTHESIS -D BUDGET -I . shp_pkg.sv shp_sync_2ff.sv shp_pd_sched.sv shp_pd_ctl.sv shp_pd_formal.sv --top shp_pd_formal
fixed: read_slang -D SYNTHESIS -D FIXED_LIMIT -I . shp_pkg.sv shp_sync_2ff.sv shp_pd_sched.sv shp_pd_ctl.sv shp_pd_formal.sv --top shp_pd_formal
prep -top shp_pd_formal

[files]
../../rtl/pkg/shp_pkg.sv
../../rtl/pkg/shp_assert.svh
../../rtl/cells/shp_sync_2ff.sv
../../rtl/power/shp_pd_sched.sv
../../rtl/power/shp_pd_ctl.sv
shp_pd_formal.sv
