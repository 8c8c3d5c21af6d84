# Commands of the simulator and the synthesis tool, included by the Makefile.

SIM            ?= poppy
SIM_CACHE      ?= $(BUILD)/sim-cache
# A run ends at its SIM_ERROR_LIMIT-th error, so a failing run cannot fill the disk
SIM_ERROR_LIMIT ?= 1000
SIM_FLAGS      ?= --timescale 1ns/1ps --cache $(SIM_CACHE) --threads 1 --stop-after-errors $(SIM_ERROR_LIMIT)

# Random two-state start: TWO_STATE_SEED=N starts TWO_STATE_MODULE and everything below it from
# random values instead of unknowns
TWO_STATE_MODULE ?= shp_prcm_top
sim_two_state     = $(if $(TWO_STATE_SEED),--two-state=random:$(TWO_STATE_SEED) --two-state-module $(TWO_STATE_MODULE))

# sim_run FILELISTS TOP: argv for one run; {test} and {seed} are filled by the test runner
sim_run = $(SIM) sim $(SIM_FLAGS) $(sim_two_state) $(foreach f,$(1),-f $(f)) --top $(2) --seed {seed} +TEST={test}

# sim_unit FILELISTS TOP SEED: one self-checking unit testbench
sim_unit = $(SIM) sim $(SIM_FLAGS) $(sim_two_state) $(foreach f,$(1),-f $(f)) --top $(2) --seed $(3)

SYNTH          ?= gatesyn
# Synthesis lint. Every warning it prints must have its line in lint_waivers.txt, and synthesis
# is held to the same file for the codes of LINT_CODES_SYNTH (races at register-driven clocks,
# reads past the end of an array, an incomplete race search).
LINT_WAIVE       = python3 $(SHP_ROOT)/tools/lint_waivers.py --waivers $(SHP_ROOT)/tools/lint_waivers.txt
LINT_CODES_SYNTH = SV-258,SV-276,SV-291
# Races that one change of an input carries to a clock or gate by opposing paths. gatesyn shows
# 20 of a code, so synth_races.py lists them all before they are matched.
RACE_CODE        = SV-265
ELAB_LOG         = $(BUILD)/elab/lint.log
ELAB_CMD         = mkdir -p $(BUILD)/elab; \
                   $(SYNTH) lint --top shp_prcm_top --rules chip --no-latches --blackbox shp_clk_gate \
                     -f $(RTL_F) > $(ELAB_LOG) 2>&1; status=$$?; [ $$status = 0 ] || cat $(ELAB_LOG); \
                   $(LINT_WAIVE) --status $$status $(ELAB_LOG)

TOOLS_CHECK     = for tool in $(SIM) $(SYNTH); do command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; done

# Wrappers kept as instances beside the Makefile's SYN_KEEP. A reset release stage must stay one
# flop per instance, or synthesis joins the copies back into one register.
SYN_KEEP_EXTRA ?= shp_rst_release

synth_env = SHP_ROOT=$(SHP_ROOT) SYNTH=$(SYNTH) SYN_LIBS="$(SYN_LIBS)" SYN_KEEP="$(SYN_KEEP) $(SYN_KEEP_EXTRA)"

# synth_run OUTDIR: synthesis and timing of the whole design (tools/synth.tcl)
synth_run = $(synth_env) SYN_OUT=$(1) SYN_THREADS=$(JOBS) $(SYNTH) $(SHP_ROOT)/tools/synth.tcl

# synth_check LOG: fails on a constraint that did not apply. The note on a filter over
# registers before mapping is expected, because the filter names kept wrapper instances only.
synth_check = $(LINT_WAIVE) --codes $(LINT_CODES_SYNTH) $(1) && \
              $(synth_env) python3 $(SHP_ROOT)/tools/synth_races.py --code $(RACE_CODE) \
                --waivers $(SHP_ROOT)/tools/lint_waivers.txt --work $(dir $(1))races \
                --out $(dir $(1))races.log --jobs $(JOBS) $(1) && \
              $(LINT_WAIVE) --codes $(RACE_CODE) $(dir $(1))races.log && \
              ! grep 'SDC-002' $(1) | grep -v 'the ref_name of a register that has no cell yet'
