[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D BOUND -I . shp_pkg.sv shp_sync_2ff.sv shp_pd_sched.sv shp_pd_ctl.sv shp_pd_formal.sv --top shp_pd_formal
prep -top shp_pd_formal

[files]
../../rtl/pkg/shp_pkg.sv
../../rtl/pkg/shp_assert.svh
../../rtl/cells/shp_sync_2ff.sv
../../rtl/power/shp_pd_sched.sv
../../rtl/power/shp_pd_ctl.sv
shp_pd_formal.sv
