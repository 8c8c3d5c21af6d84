SHP_ROOT := $(CURDIR)
export SHP_ROOT

BUILD    ?= $(SHP_ROOT)/build
RTL_F    := $(SHP_ROOT)/rtl/shp_prcm.f
TB_F     := $(SHP_ROOT)/dv/shp_tb.f
TOP      := shp_prcm_top
JOBS     ?= $(shell nproc)
SEED     ?= 1

include tools/tools.mk

TEST_LISTS := $(wildcard dv/tests/random.list dv/tests/power.list dv/tests/clock.list \
                          dv/tests/modes.list dv/tests/targets.list dv/tests/robust.list)
# With fewer than four jobs the mode, target and robustness lists run in the
# simulator only: on two cores they would add about 12 minutes to a CI run of
# about 70.
VERILATOR_LISTS := $(if $(filter 1 2 3,$(JOBS)),$(filter-out %/modes.list %/targets.list \
                     %/robust.list,$(TEST_LISTS)),$(TEST_LISTS))
KNOWN      := dv/tests/known_issues.list

VERILATOR       ?= verilator
VERILATOR_LINT  := $(VERILATOR) --lint-only -Wall --top-module $(TOP) rtl/lint/shp_prcm.vlt -f $(RTL_F)
# Every Verilator run counts lines, branches and cover points into a data file of its own
COVERAGE_DIR    := $(BUILD)/coverage
VERILATOR_COV   := --coverage-line --coverage-user
VERILATOR_TB    := $(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                   --x-initial unique --output-split 20000 -j $(JOBS) --top-module shp_tb \
                   $(VERILATOR_COV)

.PHONY: formal tools-check all lint test test-unit test-top test-top-sim test-top-verilator \
        verilator-top test-top-random-start test-top-sim-start test-top-verilator-start \
        test-sim-side elab synth mutants coverage clean

all: lint test elab

# LINT
lint:
	$(VERILATOR_LINT)
	slang -Werror --top $(TOP) -f $(RTL_F)

# TESTS
# The Verilator build of the top-level testbench is the longest chain, so it
# starts first and its runs follow it. The unit testbenches and every
# simulator run go beside it at a lower priority, so that the conversion keeps
# a core of its own. Every part runs even if another fails.
TEST_SLOTS ?= 2

test:
	@mkdir -p $(BUILD); find $(BUILD) -path $(BUILD)/mutants -prune -o \
	  \( -name '*.verdict' -o -name summary.txt \) -exec rm -f {} +
	@status=0; \
	nice -n 10 $(MAKE) --no-print-directory -k -j$(TEST_SLOTS) --output-sync=target test-sim-side \
	  > $(BUILD)/test-side.out 2>&1 & side=$$!; \
	$(MAKE) --no-print-directory -k --output-sync=target test-top-verilator test-top-verilator-start \
	  || status=1; \
	wait $$side || status=1; \
	cat $(BUILD)/test-side.out; \
	python3 dv/run_tests.py --total $(BUILD) || status=1; \
	exit $$status

test-sim-side: test-top-sim test-top-sim-start test-unit

VERILATOR_UNIT  := $(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 \
                   $(VERILATOR_COV)

include dv/unit/units.mk
$(foreach u,$(UNIT_TBS),$(eval $(call unit_rules,$(u))))

test-top: test-top-sim test-top-verilator

test-top-sim:
	python3 dv/run_tests.py --label sim --lists $(TEST_LISTS) --known $(KNOWN) \
	  --logs $(BUILD)/top-sim --jobs $(JOBS) --seed $(SEED) -- $(call sim_run,$(RTL_F) $(TB_F),shp_tb)

$(BUILD)/top-verilator/Vshp_tb: $(shell cat $(RTL_F) $(TB_F) 2>/dev/null | sed -e 's|$${SHP_ROOT}|$(SHP_ROOT)|' | grep -v '^+') \
                                $(wildcard dv/tests/*.svh)
	@mkdir -p $(BUILD)
	$(VERILATOR_TB) -f $(RTL_F) -f $(TB_F) -Mdir $(BUILD)/top-verilator > $(BUILD)/top-verilator.log 2>&1 \
	  || { tail -n 30 $(BUILD)/top-verilator.log; exit 1; }

verilator-top: $(BUILD)/top-verilator/Vshp_tb

test-top-verilator: $(BUILD)/top-verilator/Vshp_tb
	@rm -rf $(COVERAGE_DIR)/verilator; mkdir -p $(COVERAGE_DIR)/verilator
	python3 dv/run_tests.py --label verilator --lists $(VERILATOR_LISTS) --known $(KNOWN) \
	  --logs $(BUILD)/top-verilator/logs --jobs $(JOBS) --seed $(SEED) -- \
	  $(BUILD)/top-verilator/Vshp_tb +verilator+seed+{seed} +verilator+error+limit+1000 +TEST={test} \
	  +RN_OPS=16 +verilator+coverage+file+$(COVERAGE_DIR)/verilator/{test}_seed{seed}.dat

# RANDOM START
# A named set of tests, each from a random start state on four seeds in both
# simulators: the boot, reset and register tests, one test per unit path and
# the random mix. Each run's seed also draws its start state.
RANDOM_START       := random_mix boot_blank clock_boot_ro32 reg_reset_values rst_por rst_sw_warm \
                      pd_cl3_down_up dvfs_compute_raise clock_noc_pll2_div3
RANDOM_START_SEEDS := 1 2 3 4
RANDOM_START_RUNS  := $(foreach t,$(RANDOM_START),$(foreach s,$(RANDOM_START_SEEDS),'$(t) seed=$(s)'))

test-top-random-start: test-top-sim-start test-top-verilator-start

test-top-sim-start: TWO_STATE_SEED = {seed}
test-top-sim-start:
	python3 dv/run_tests.py --label sim-random-start --tests $(RANDOM_START_RUNS) --known $(KNOWN) \
	  --logs $(BUILD)/top-sim-random-start --jobs $(JOBS) -- $(call sim_run,$(RTL_F) $(TB_F),shp_tb)

test-top-verilator-start: $(BUILD)/top-verilator/Vshp_tb
	@rm -rf $(COVERAGE_DIR)/verilator-random-start; mkdir -p $(COVERAGE_DIR)/verilator-random-start
	python3 dv/run_tests.py --label verilator-random-start --tests $(RANDOM_START_RUNS) --known $(KNOWN) \
	  --logs $(BUILD)/top-verilator/random-start --jobs $(JOBS) -- \
	  $(BUILD)/top-verilator/Vshp_tb +verilator+rand+reset+2 +verilator+seed+{seed} \
	  +verilator+error+limit+1000 +TEST={test} +RN_OPS=16 \
	  +verilator+coverage+file+$(COVERAGE_DIR)/verilator-random-start/{test}_seed{seed}.dat

# COVERAGE
# Merges the data files of the last make test and reports. It runs no simulation, and it fails
# on a missing data file, a unit without points, a figure under target or a cover point not hit.
VERILATOR_COVERAGE ?= verilator_coverage

coverage:
	python3 scripts/coverage.py --data $(COVERAGE_DIR) --lists $(TEST_LISTS) \
	  --random-start $(RANDOM_START_RUNS) --units $(UNIT_TBS) --seed $(SEED) --known $(KNOWN) \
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

# FORMAL (outside CI until every unit runs at the top level)
FORMAL_JOBS := power/pd_order.sby:prove power/pd_budget.sby:prove power/pd_budget.sby:fixed \
               power/pd_bound.sby power/pd_reach.sby clk/clk_pulse.sby:prove clk/clk_pulse.sby:cover \
               lpi/lpi_order.sby:prove lpi/lpi_order.sby:cover \
               progress/pd_progress.sby:facts progress/pd_progress.sby:stage1 \
               progress/pd_progress.sby:stage2 progress/pd_progress.sby:stage3 \
               progress/pd_progress.sby:stage4 progress/pd_progress.sby:stage5 \
               progress/pd_progress.sby:ramp progress/pd_progress.sby:cover

formal:
	@mkdir -p $(BUILD)
	@failed=0; for job in $(FORMAL_JOBS); do \
	  file=$${job%%:*}; task=$$( [ "$$job" = "$$file" ] || echo $${job#*:} ); \
	  log=$(BUILD)/formal-$$(echo $$job | tr '/:' '__').log; \
	  ( cd formal/$$(dirname $$file) && sby -f $$(basename $$file) $$task ) > $$log 2>&1 || failed=1; \
	  result=$$(grep -E 'DONE \((PASS|FAIL|UNKNOWN|ERROR|TIMEOUT)' $$log | tail -n 1 | sed 's/.*DONE/DONE/'); \
	  echo "formal: $$job: $${result:-no result}"; \
	  grep -q 'DONE (PASS' $$log || failed=1; \
	done; exit $$failed

# MUTANTS
mutants:
	python3 scripts/mutants.py run --jobs 1 --parallel $(JOBS)

clean:
	rm -rf $(BUILD)

tools-check:
	@$(TOOLS_CHECK)
