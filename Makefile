SHP_ROOT := $(CURDIR)
export SHP_ROOT

BUILD    ?= $(SHP_ROOT)/build
RTL_F    := $(SHP_ROOT)/rtl/shp_prcm.f
TB_F     := $(SHP_ROOT)/dv/shp_tb.f
TOP      := shp_prcm_top
JOBS     ?= $(shell nproc)
SEED     ?= 1

include tools/tools.mk
include tools/pnr.mk
include tools/gate.mk

# TOP-LEVEL LISTS
TEST_LISTS := $(wildcard dv/tests/robust.list dv/tests/random.list dv/tests/modes.list \
                          dv/tests/targets.list dv/tests/clock.list dv/tests/power.list \
                          dv/tests/meet.list dv/tests/reset.list dv/tests/corner.list \
                          dv/tests/avs.list dv/tests/avs_rules.list dv/tests/droop.list \
                          dv/tests/pcap.list dv/tests/gate.list)

# Lists that run in the simulator only. The gate list checks unknown values, which Verilator does
# not have. Every other list runs under Verilator, which also writes the coverage data.
SIM_ONLY_LISTS  := dv/tests/gate.list
VERILATOR_LISTS := $(filter-out $(SIM_ONLY_LISTS),$(TEST_LISTS))

# In CI the simulator runs its own lists, the random list and the tests of SIM_TESTS. SIM_TESTS
# names the top-level tests of every property that uses a sequence operator Verilator accepts
# without checking (or, within and [->N]). No property in rtl/ or dv/ uses one, so it is empty.
# make test-full runs every list in the simulator as well.
SIM_TESTS  :=
SIM_LISTS  := $(SIM_ONLY_LISTS) dv/tests/random.list
KNOWN      := dv/tests/known_issues.list

# Operations of a random run. CI runs 16 in both simulators; the full length runs in make test-full.
RN_OPS      ?= 16
RN_OPS_FULL ?= 60

# CPU seconds of each run as last measured, so that each pool starts its longest runs first
CPU_VERILATOR := dv/tests/cpu_verilator.txt
CPU_SIM       := dv/tests/cpu_sim.txt

VERILATOR       ?= verilator
# Every Verilator build compiles the same runtime library, so the builds share it through the
# compiler cache where one is installed
export OBJCACHE   := $(if $(shell command -v ccache),ccache)
export CCACHE_DIR := $(BUILD)/ccache
VERILATOR_LINT  := $(VERILATOR) --lint-only -Wall --top-module $(TOP) rtl/lint/shp_prcm.vlt -f $(RTL_F)
# Every Verilator run counts lines, branches and cover points into a data file of its own
COVERAGE_DIR    := $(BUILD)/coverage
VERILATOR_COV   := --coverage-line --coverage-user
# The runtime library is compiled at -O3 instead of -Os. Every evaluation of an assertion asks it
# whether assertions are on, and only -O3 inlines and unrolls the mask loop of that query. Link-time
# optimization would inline the query into the model too, but it needs the whole model in one link.
VERILATOR_OPT   := -MAKEFLAGS OPT_GLOBAL=-O3
# The top-level model is compiled at -O1 instead of -Os. Its runs take about 30% less CPU and its
# compile about 13% less. At -O2 the runs are slower than at -O1 and the compile a third dearer.
VERILATOR_TOP_OPT := -MAKEFLAGS OPT_FAST=-O1
# With -j the generated files are concatenated into one file per job, and on two cores the
# concatenation that holds the testbench and the clock logic compiles alone for most of the build.
# Compiled one by one they cost the same CPU and spread over the cores, and a cached build is
# the same on every machine whatever its core count. The evaluation functions are split at 2000
# statements, because the compiler is far slower on the one clock-logic function of over ten
# thousand lines than on its pieces, and the pieces run no slower.
VERILATOR_TB    := $(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                   --x-initial unique --output-split 20000 --output-split-cfuncs 2000 --output-groups 0 \
                   -j $(JOBS) --top-module shp_tb \
                   $(VERILATOR_COV) $(VERILATOR_OPT) $(VERILATOR_TOP_OPT) $(SHP_ROOT)/dv/tb/shp_tb.vlt

.PHONY: formal tools-check all lint test test-unit test-top test-top-sim test-top-verilator \
        verilator-top test-top-random-start test-top-sim-start test-top-verilator-start \
        test-sim-side test-full test-droop-idle test-pcap-idle elab synth gate mutants coverage clean \
        pnr pnr-synth pnr-flow pnr-report equiv

all: lint test elab

# LINT
# The synchronizer check fails on any synchronizer whose data input is not a flop, a top-level
# input or a constant, unless scripts/sync_inputs_waivers.txt gives the reason.
YOSYS ?= yosys

lint:
	$(VERILATOR_LINT)
	slang -Werror --top $(TOP) -f $(RTL_F)
	$(YOSYS) -q -c scripts/sync_inputs.tcl

# TESTS
# The Verilator build of the top-level testbench is the longest chain, so it
# starts first and its runs follow it, the lists beside the random-start set so
# that neither waits for the last runs of the other. The unit testbenches and
# the simulator runs go beside it at the same priority, because at a lower one
# the Verilator runs can starve them on two cores until they reach the runner's
# wall-clock limit. Every part runs even if another fails.
TEST_SLOTS ?= 2

test:
	@mkdir -p $(BUILD); find $(BUILD) -path $(BUILD)/mutants -prune -o \
	  \( -name '*.verdict' -o -name summary.txt \) -exec rm -f {} +
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(TEST_SLOTS) --output-sync=target test-sim-side \
	  > $(BUILD)/test-side.out 2>&1 & side=$$!; \
	$(MAKE) --no-print-directory -k -j2 --output-sync=target test-top-verilator test-top-verilator-start \
	  || status=1; \
	wait $$side || status=1; \
	cat $(BUILD)/test-side.out; \
	python3 dv/run_tests.py --total $(BUILD) || status=1; \
	exit $$status

test-sim-side: test-top-sim test-top-sim-start test-unit

# Every list and unit testbench in the simulator as well, and the random runs at their full
# length, outside CI
test-full:
	$(MAKE) --no-print-directory test SIM_LISTS='$(TEST_LISTS)' RN_OPS=$(RN_OPS_FULL) \
	  RANDOM_START_SEEDS_VERILATOR='1 2 3 4' RANDOM_START_SEEDS_SIM='1 2 3 4' UNIT_VERILATOR_ONLY=

VERILATOR_UNIT  := $(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 \
                   $(VERILATOR_COV) $(VERILATOR_OPT) $(SHP_ROOT)/dv/tb/shp_tb.vlt

include dv/unit/units.mk
$(foreach u,$(UNIT_TBS),$(eval $(call unit_rules,$(u))))

test-top: test-top-sim test-top-verilator

test-top-sim:
	python3 dv/run_tests.py --label sim --lists $(SIM_LISTS) --tests $(SIM_TESTS) --known $(KNOWN) \
	  --cpu-table $(CPU_SIM) --logs $(BUILD)/top-sim --jobs $(JOBS) --seed $(SEED) -- $(call sim_run,$(RTL_F) $(TB_F),shp_tb) \
	  +RN_OPS=$(RN_OPS)

# Verilator leaves out its own -j when it finds a job server, and its compile then shares the two
# slots of the make that runs the Verilator side, so the build runs without the caller's flags
$(BUILD)/top-verilator/Vshp_tb: $(shell cat $(RTL_F) $(TB_F) 2>/dev/null | sed -e 's|$${SHP_ROOT}|$(SHP_ROOT)|' | grep -v '^+') \
                                $(wildcard dv/tests/*.svh)
	@mkdir -p $(BUILD)
	env -u MAKEFLAGS -u MFLAGS python3 scripts/cpu_time.py verilator-top-build -- $(VERILATOR_TB) -f $(RTL_F) -f $(TB_F) \
	  -Mdir $(BUILD)/top-verilator > $(BUILD)/top-verilator.log 2>&1 || { tail -n 30 $(BUILD)/top-verilator.log; exit 1; }
	@grep '^cpu-time' $(BUILD)/top-verilator.log

verilator-top: $(BUILD)/top-verilator/Vshp_tb

test-top-verilator: $(BUILD)/top-verilator/Vshp_tb
	@rm -rf $(COVERAGE_DIR)/verilator; mkdir -p $(COVERAGE_DIR)/verilator
	python3 dv/run_tests.py --label verilator --lists $(VERILATOR_LISTS) --known $(KNOWN) \
	  --cpu-table $(CPU_VERILATOR) --logs $(BUILD)/top-verilator/logs --jobs $(JOBS) --seed $(SEED) -- \
	  $(BUILD)/top-verilator/Vshp_tb +verilator+seed+{seed} +verilator+error+limit+1000 +TEST={test} \
	  +RN_OPS=$(RN_OPS) +verilator+coverage+file+$(COVERAGE_DIR)/verilator/{test}_seed{seed}.dat

# The target list with every droop detector enabled and idle from the end of the boot, outside CI
test-droop-idle: $(BUILD)/top-verilator/Vshp_tb
	@rm -rf $(BUILD)/droop-idle; mkdir -p $(BUILD)/droop-idle/coverage
	python3 dv/run_tests.py --label droop-idle --lists dv/tests/targets.list --known $(KNOWN) \
	  --cpu-table $(CPU_VERILATOR) --logs $(BUILD)/droop-idle/logs --jobs $(JOBS) --seed $(SEED) -- \
	  $(BUILD)/top-verilator/Vshp_tb +verilator+seed+{seed} +verilator+error+limit+1000 +TEST={test} \
	  +DROOP_IDLE +verilator+coverage+file+$(BUILD)/droop-idle/coverage/{test}.dat

# The target list with capping enabled on every cluster and under budget from the end of the
# boot, outside CI
test-pcap-idle: $(BUILD)/top-verilator/Vshp_tb
	@rm -rf $(BUILD)/pcap-idle; mkdir -p $(BUILD)/pcap-idle/coverage
	python3 dv/run_tests.py --label pcap-idle --lists dv/tests/targets.list --known $(KNOWN) \
	  --cpu-table $(CPU_VERILATOR) --logs $(BUILD)/pcap-idle/logs --jobs $(JOBS) --seed $(SEED) -- \
	  $(BUILD)/top-verilator/Vshp_tb +verilator+seed+{seed} +verilator+error+limit+1000 +TEST={test} \
	  +PCAP_IDLE +verilator+coverage+file+$(BUILD)/pcap-idle/coverage/{test}.dat

# RANDOM START
# A named set of tests, each from a random start state that its seed draws: the boot, reset and
# register tests, one test per unit path and the random mix. Each simulator draws its own start
# state from a seed, so CI runs seeds 1 and 2 under Verilator and 3 and 4 in the simulator, and
# make test-full runs all four in both.
RANDOM_START       := random_mix boot_blank clock_boot_ro32 reg_reset_values rst_por rst_sw_warm \
                      pd_cl3_down_up dvfs_compute_raise clock_noc_pll2_div3
RANDOM_START_SEEDS_VERILATOR ?= 1 2
RANDOM_START_SEEDS_SIM       ?= 3 4
start_runs = $(foreach t,$(RANDOM_START),$(foreach s,$(1),'$(t) seed=$(s)'))
RANDOM_START_RUNS_VERILATOR := $(call start_runs,$(RANDOM_START_SEEDS_VERILATOR))
RANDOM_START_RUNS_SIM       := $(call start_runs,$(RANDOM_START_SEEDS_SIM))

test-top-random-start: test-top-sim-start test-top-verilator-start

test-top-sim-start: TWO_STATE_SEED = {seed}
test-top-sim-start:
	python3 dv/run_tests.py --label sim-random-start --tests $(RANDOM_START_RUNS_SIM) --known $(KNOWN) \
	  --cpu-table $(CPU_SIM) --logs $(BUILD)/top-sim-random-start --jobs $(JOBS) -- $(call sim_run,$(RTL_F) $(TB_F),shp_tb) \
	  +RN_OPS=$(RN_OPS)

test-top-verilator-start: $(BUILD)/top-verilator/Vshp_tb
	@rm -rf $(COVERAGE_DIR)/verilator-random-start; mkdir -p $(COVERAGE_DIR)/verilator-random-start
	python3 dv/run_tests.py --label verilator-random-start --tests $(RANDOM_START_RUNS_VERILATOR) --known $(KNOWN) \
	  --cpu-table $(CPU_VERILATOR) --logs $(BUILD)/top-verilator/random-start --jobs $(JOBS) -- \
	  $(BUILD)/top-verilator/Vshp_tb +verilator+rand+reset+2 +verilator+seed+{seed} \
	  +verilator+error+limit+1000 +TEST={test} +RN_OPS=$(RN_OPS) \
	  +verilator+coverage+file+$(COVERAGE_DIR)/verilator-random-start/{test}_seed{seed}.dat

# COVERAGE
# Merges the data files of the last make test and reports. It runs no simulation, and it fails
# on a missing data file, a unit without points, a figure under target or a cover point not hit.
VERILATOR_COVERAGE ?= verilator_coverage

coverage:
	python3 scripts/coverage.py --data $(COVERAGE_DIR) --lists $(VERILATOR_LISTS) \
	  --random-start $(RANDOM_START_RUNS_VERILATOR) --units $(UNIT_TBS) --seed $(SEED) --known $(KNOWN) \
	  --known-units $(UNIT_KNOWN) --filelist $(RTL_F) \
	  --cover-dir dv/cover --exclusions dv/cover/exclusions.txt --known-unhit dv/cover/known_unhit.txt \
	  --merge $(VERILATOR_COVERAGE) --out $(COVERAGE_DIR)/merged.dat

# SYNTHESIS LINT
elab:
	$(ELAB_CMD)

# SYNTHESIS AND TIMING (ASAP7, slow corner, syn/shp_prcm.sdc)
SYN_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_LIBS    := $(SYN_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
               $(SYN_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
               $(SYN_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
               $(SYN_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
               $(SYN_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
SYN_KEEP    := shp_clk_gate shp_clk_mux_gate shp_clk_and shp_clk_or shp_rst_comb shp_sync_2ff \
               shp_rst_sync shp_rst_sync_en shp_pulse_sync shp_pulse_catch shp_cdc_handshake \
               shp_gray_sync shp_ro_prediv

synth:
	@mkdir -p $(BUILD)/synth
	@for lib in $(SYN_LIBS); do [ -f $$lib ] || { echo "missing library: $$lib"; exit 1; }; done
	$(call synth_run,$(BUILD)/synth) > $(BUILD)/synth/synth.log 2>&1 || { tail -n 20 $(BUILD)/synth/synth.log; exit 1; }
	@$(call synth_check,$(BUILD)/synth/synth.log)
	@cat $(BUILD)/synth/results.txt $(BUILD)/synth/clock_slack.txt

# LAYOUT AND EQUIVALENCE (ASAP7, WC and BC corners, outside CI)
# The layout runs the stock flow on the synthesized netlist with
# syn/pnr/config.mk. Every step runs even if one before it fails, and the
# target fails if any does.
PNR_DIR     := $(BUILD)/pnr
PNR_NETLIST := $(PNR_DIR)/synth/shp_prcm_top.v
PNR_RESULTS := $(PNR_DIR)/flow/results/asap7/shp_prcm_top/base

pnr:
	@status=0; \
	$(MAKE) --no-print-directory pnr-synth JOBS=$(PNR_THREADS) && $(MAKE) --no-print-directory pnr-flow || status=1; \
	$(MAKE) --no-print-directory pnr-report || status=1; \
	$(MAKE) --no-print-directory equiv || status=1; \
	exit $$status

pnr-synth:
	@$(PNR_TOOLS_CHECK)
	@for lib in $(SYN_LIBS); do [ -f $$lib ] || { echo "missing library: $$lib"; exit 1; }; done
	@rm -rf $(PNR_DIR)/synth $(PNR_DIR)/flow $(PNR_DIR)/equiv; mkdir -p $(PNR_DIR)/synth
	nice $(call pnr_synth_run,$(PNR_DIR)/synth) > $(PNR_DIR)/synth/synth.log 2>&1 \
	  || { tail -n 20 $(PNR_DIR)/synth/synth.log; exit 1; }
	@$(call synth_check,$(PNR_DIR)/synth/synth.log)
	@cat $(PNR_DIR)/synth/results.txt $(PNR_DIR)/synth/clock_slack.txt

pnr-flow:
	@[ -f $(PNR_NETLIST) ] || { echo "missing netlist: $(PNR_NETLIST)"; exit 1; }
	@rm -rf $(PNR_DIR)/flow; mkdir -p $(PNR_DIR)/flow
	nice $(call pnr_flow_run,$(PNR_NETLIST),$(PNR_DIR)/flow,finish) > $(PNR_DIR)/flow.log 2>&1 \
	  || { tail -n 30 $(PNR_DIR)/flow.log; exit 1; }

pnr-report:
	python3 scripts/pnr_report.py $(PNR_DIR)/flow

equiv:
	nice $(call pnr_equiv_run,$(PNR_DIR)/synth,$(PNR_RESULTS)/6_final.v,$(PNR_DIR)/equiv)

# GATE LEVEL (outside CI, beside make pnr)
# The synthesized netlist runs under the top-level testbench in place of the RTL, four-state
# from unknown register state. Synthesis runs first when its netlist is missing; after an RTL
# change run make synth again.
GATE_F       := $(BUILD)/gate/netlist.f
GATE_TB_F    := $(BUILD)/gate/tb.f
GATE_JOBS    ?= 2
GATE_TIMEOUT ?= 7200

$(GATE_NETLIST):
	$(MAKE) --no-print-directory synth

gate: $(GATE_NETLIST)
	@for model in $(GATE_CELLS); do [ -f $$model ] || { echo "missing cell model: $$model"; exit 1; }; done
	@mkdir -p $(BUILD)/gate
	@printf '%s\n' '+incdir+$(SHP_ROOT)/rtl/pkg' $(SHP_ROOT)/rtl/pkg/shp_pkg.sv $(GATE_NETLIST) > $(GATE_F)
	@# The cover points bind into the RTL hierarchy, which the netlist does not keep. The
	@# testbench places the P-Channel pin points itself, so their module stays.
	@grep -v '/dv/cover/' $(TB_F) > $(GATE_TB_F)
	@grep '/dv/cover/shp_cover_lpi.sv' $(TB_F) >> $(GATE_TB_F)
	python3 dv/run_tests.py --label gate --lists dv/tests/gate.list --known $(KNOWN) \
	  --logs $(BUILD)/gate/logs --jobs $(GATE_JOBS) --seed $(SEED) --timeout $(GATE_TIMEOUT) -- \
	  $(call gate_run,$(GATE_F) $(GATE_TB_F),shp_tb) +EXPECT_X_START

# FORMAL
# One line per job with its result and depth. Jobs run side by side up to
# JOBS, each with its own log in $(BUILD)/formal. A process of a job may use
# FORMAL_CPU_LIMIT seconds of CPU and a job FORMAL_WALL_LIMIT seconds in all;
# a job past either limit fails, as does one without a PASS. The longest
# jobs come first, so that the last slots do not wait on one of them.
FORMAL_JOBS := progress/pd_progress.sby:stage2 clk/clk_pulse.sby:cover clk/clk_pulse.sby:prove \
               clk/clk_pulse.sby:stretch clk/clk_pulse.sby:switch \
               progress/pd_progress.sby:facts progress/pd_progress.sby:stage1 \
               progress/pd_progress.sby:stage3 progress/pd_progress.sby:stage4 \
               progress/pd_progress.sby:stage5 progress/pd_progress.sby:ramp progress/pd_progress.sby:cover \
               power/pd_order.sby:prove power/pd_budget.sby:prove power/pd_budget.sby:fixed \
               power/pd_bound.sby power/pd_reach.sby lpi/lpi_order.sby:prove lpi/lpi_order.sby:cover \
               avs/avs_formal.sby:negative avs/avs_formal.sby:step avs/avs_formal.sby:owner \
               avs/avs_formal.sby:cover pcap/pcap_formal.sby:step pcap/pcap_formal.sby:down \
               pcap/pcap_formal.sby:request pcap/pcap_formal.sby:cover
FORMAL_CPU_LIMIT  ?= 600
FORMAL_WALL_LIMIT ?= 1800

formal:
	@rm -rf $(BUILD)/formal
	python3 formal/run_jobs.py --build $(BUILD)/formal --jobs $(JOBS) --cpu-limit $(FORMAL_CPU_LIMIT) \
	  --wall-limit $(FORMAL_WALL_LIMIT) $(FORMAL_JOBS)

# MUTANTS
mutants:
	python3 scripts/mutants.py run --jobs 1 --parallel $(JOBS)

clean:
	rm -rf $(BUILD)

tools-check:
	@$(TOOLS_CHECK)
