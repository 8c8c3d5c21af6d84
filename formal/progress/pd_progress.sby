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
--pycode-begin--
# Progress windows in cycles, the same as Windows in shp_progress_formal.sv:
# a stage job fails to elaborate while the two differ. The bound is their
# sum. A clocked assertion fails one step after the cycle it checks, so a
# window of W cycles runs to depth W + 2.
windows = [32, 60, 22, 22, 46]
hold_limit = 24
stage = {"stage%d" % (k + 1): w for k, w in enumerate(windows)}
if task == "facts":
    output("mode prove")
elif task in stage:
    output("mode bmc")
    output("depth %d" % (stage[task] + 2))
elif task == "ramp":
    output("mode bmc")
    output("depth %d" % (hold_limit + 2))
elif task == "quiet_bmc":
    output("mode bmc")
    output("depth 45")
elif task == "cover":
    output("mode cover")
    output("depth 60")
output("[script]")
files = "shp_pkg.sv shp_sync_2ff.sv shp_pd_sched.sv shp_pd_ctl.sv shp_qch_ctl.sv shp_pch_ctl.sv " \
        "shp_progress_follower.sv shp_progress_formal.sv --top shp_progress_formal"
defines = {"facts": "-D FACTS", "ramp": "-D RAMP -D WINDOW -G HoldLimit=%d" % hold_limit,
           "quiet_bmc": "-D QUIET", "cover": "-D REACH"}
for name, window in stage.items():
    defines[name] = "-D STAGE -D WINDOW -G Stage=%s -G Window=%d" % (name[5:], window)
output("read_slang -D SYNTHESIS -D FORMAL %s -I . %s" % (defines[task], files))
output("prep -top shp_progress_formal")
--pycode-end--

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

[files]
../../rtl/pkg/shp_pkg.sv
../../rtl/pkg/shp_assert.svh
../../rtl/cells/shp_sync_2ff.sv
../../rtl/power/shp_pd_sched.sv
../../rtl/power/shp_pd_ctl.sv
../../rtl/lpi/shp_qch_ctl.sv
../../rtl/lpi/shp_pch_ctl.sv
shp_progress_follower.sv
shp_progress_formal.sv
