# Commands of the simulator and the synthesis tool, included by the Makefile.

SIM            ?= poppy
SIM_CACHE      ?= $(BUILD)/sim-cache
SIM_FLAGS      ?= --timescale 1ns/1ps --cache $(SIM_CACHE) --threads 1

# sim_run FILELISTS TOP: argv for one run; {test} and {seed} are filled by the test runner
sim_run = $(SIM) sim $(SIM_FLAGS) $(foreach f,$(1),-f $(f)) --top $(2) --seed {seed} +TEST={test}

# sim_run_random FILELISTS TOP: as sim_run, with the design (shp_prcm_top) starting from random
# two-state values drawn from the seed
SIM_RANDOM_START = --two-state=random:{seed} --two-state-module shp_prcm_top
sim_run_random = $(SIM) sim $(SIM_FLAGS) $(SIM_RANDOM_START) $(foreach f,$(1),-f $(f)) --top $(2) --seed {seed} +TEST={test}

# sim_unit FILELISTS TOP SEED: one self-checking unit testbench
sim_unit = $(SIM) sim $(SIM_FLAGS) $(foreach f,$(1),-f $(f)) --top $(2) --seed $(3)

SYNTH          ?= gatesyn
ELAB_CMD        = $(SYNTH) lint --top shp_prcm_top --rules chip --no-latches --blackbox shp_clk_gate -f $(RTL_F)

TOOLS_CHECK     = for tool in $(SIM) $(SYNTH); do command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; done
