[tasks]
prove
ramp
quiet
quiet_bmc
cover

[options]
prove: mode prove
prove: timeout 1800
ramp: mode prove
quiet: mode prove
quiet: timeout 1800
quiet_bmc: mode bmc
quiet_bmc: depth 45
cover: mode cover
cover: depth 60

[engines]
prove: abc pdr
ramp: abc pdr
quiet: abc pdr
quiet_bmc: abc bmc3
cover: smtbmc yices

[script]
prove: read_slang -D SYNTHESIS -D PROGRESS -I . shp_pkg.sv shp_sync_2ff.sv shp_pd_sched.sv shp_pd_ctl.sv shp_qch_ctl.sv shp_progress_follower.sv shp_progress_formal.sv --top shp_progress_formal
ramp: read_slang -D SYNTHESIS -D RAMP -I . shp_pkg.sv shp_sync_2ff.sv shp_pd_sched.sv shp_pd_ctl.sv shp_qch_ctl.sv shp_progress_follower.sv shp_progress_formal.sv --top shp_progress_formal
quiet: read_slang -D SYNTHESIS -D QUIET -I . shp_pkg.sv shp_sync_2ff.sv shp_pd_sched.sv shp_pd_ctl.sv shp_qch_ctl.sv shp_progress_follower.sv shp_progress_formal.sv --top shp_progress_formal
quiet_bmc: read_slang -D SYNTHESIS -D QUIET -I . shp_pkg.sv shp_sync_2ff.sv shp_pd_sched.sv shp_pd_ctl.sv shp_qch_ctl.sv shp_progress_follower.sv shp_progress_formal.sv --top shp_progress_formal
cover: read_slang -D SYNTHESIS -D REACH -I . shp_pkg.sv shp_sync_2ff.sv shp_pd_sched.sv shp_pd_ctl.sv shp_qch_ctl.sv shp_progress_follower.sv shp_progress_formal.sv --top shp_progress_formal
prep -top shp_progress_formal

[files]
../../rtl/pkg/shp_pkg.sv
../../rtl/pkg/shp_assert.svh
../../rtl/cells/shp_sync_2ff.sv
../../rtl/power/shp_pd_sched.sv
../../rtl/power/shp_pd_ctl.sv
../../rtl/lpi/shp_qch_ctl.sv
shp_progress_follower.sv
shp_progress_formal.sv
