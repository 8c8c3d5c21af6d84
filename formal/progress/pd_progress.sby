[tasks]
facts
stage1
stage2
stage3
stage4
stage5
ramp
quiet_bmc
cover

[options]
facts: mode prove
stage1: mode bmc
stage1: depth 34
stage2: mode bmc
stage2: depth 24
stage3: mode bmc
stage3: depth 24
stage4: mode bmc
stage4: depth 24
stage5: mode bmc
stage5: depth 48
ramp: mode bmc
ramp: depth 26
quiet_bmc: mode bmc
quiet_bmc: depth 45
cover: mode cover
cover: depth 60

[engines]
facts: abc pdr
stage1: abc bmc3
stage2: abc bmc3
stage3: abc bmc3
stage4: abc bmc3
stage5: abc bmc3
ramp: abc bmc3
quiet_bmc: abc bmc3
cover: smtbmc yices

[script]
facts: read_slang -D SYNTHESIS -D FORMAL -D FACTS -I . shp_pkg.sv shp_sync_2ff.sv shp_pd_sched.sv shp_pd_ctl.sv shp_qch_ctl.sv shp_progress_follower.sv shp_progress_formal.sv --top shp_progress_formal
stage1: read_slang -D SYNTHESIS -D FORMAL -D STAGE -D WINDOW -G Stage=1 -I . shp_pkg.sv shp_sync_2ff.sv shp_pd_sched.sv shp_pd_ctl.sv shp_qch_ctl.sv shp_progress_follower.sv shp_progress_formal.sv --top shp_progress_formal
stage2: read_slang -D SYNTHESIS -D FORMAL -D STAGE -D WINDOW -G Stage=2 -I . shp_pkg.sv shp_sync_2ff.sv shp_pd_sched.sv shp_pd_ctl.sv shp_qch_ctl.sv shp_progress_follower.sv shp_progress_formal.sv --top shp_progress_formal
stage3: read_slang -D SYNTHESIS -D FORMAL -D STAGE -D WINDOW -G Stage=3 -I . shp_pkg.sv shp_sync_2ff.sv shp_pd_sched.sv shp_pd_ctl.sv shp_qch_ctl.sv shp_progress_follower.sv shp_progress_formal.sv --top shp_progress_formal
stage4: read_slang -D SYNTHESIS -D FORMAL -D STAGE -D WINDOW -G Stage=4 -I . shp_pkg.sv shp_sync_2ff.sv shp_pd_sched.sv shp_pd_ctl.sv shp_qch_ctl.sv shp_progress_follower.sv shp_progress_formal.sv --top shp_progress_formal
stage5: read_slang -D SYNTHESIS -D FORMAL -D STAGE -D WINDOW -G Stage=5 -I . shp_pkg.sv shp_sync_2ff.sv shp_pd_sched.sv shp_pd_ctl.sv shp_qch_ctl.sv shp_progress_follower.sv shp_progress_formal.sv --top shp_progress_formal
ramp: read_slang -D SYNTHESIS -D FORMAL -D RAMP -D WINDOW -I . shp_pkg.sv shp_sync_2ff.sv shp_pd_sched.sv shp_pd_ctl.sv shp_qch_ctl.sv shp_progress_follower.sv shp_progress_formal.sv --top shp_progress_formal
quiet_bmc: read_slang -D SYNTHESIS -D FORMAL -D QUIET -I . shp_pkg.sv shp_sync_2ff.sv shp_pd_sched.sv shp_pd_ctl.sv shp_qch_ctl.sv shp_progress_follower.sv shp_progress_formal.sv --top shp_progress_formal
cover: read_slang -D SYNTHESIS -D FORMAL -D REACH -I . shp_pkg.sv shp_sync_2ff.sv shp_pd_sched.sv shp_pd_ctl.sv shp_qch_ctl.sv shp_progress_follower.sv shp_progress_formal.sv --top shp_progress_formal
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
