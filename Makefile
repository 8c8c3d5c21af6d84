SHP_ROOT := $(CURDIR)
export SHP_ROOT

BUILD    ?= $(SHP_ROOT)/build
RTL_F    := $(SHP_ROOT)/rtl/shp_prcm.f
TB_F     := $(SHP_ROOT)/dv/shp_tb.f
TOP      := shp_prcm_top
JOBS     ?= $(shell nproc)
SEED     ?= 1

include tools/tools.mk

TEST_LISTS := dv/tests/power.list dv/tests/clock.list
KNOWN      := dv/tests/known_issues.list

VERILATOR       ?= verilator
VERILATOR_LINT  := $(VERILATOR) --lint-only -Wall --top-module $(TOP) rtl/lint/shp_prcm.vlt -f $(RTL_F)
VERILATOR_TB    := $(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                   --output-split 20000 -j $(JOBS) --top-module shp_tb

.PHONY: formal tools-check all lint test test-unit test-top test-top-sim test-top-verilator elab mutants clean

all: lint test elab

# LINT
lint:
	$(VERILATOR_LINT)
	slang -Werror --top $(TOP) -f $(RTL_F)

# TESTS
test: test-unit test-top

VERILATOR_UNIT  := $(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(JOBS)

include dv/unit/units.mk
$(foreach u,$(UNIT_TBS),$(eval $(call unit_rules,$(u))))

test-top: test-top-sim test-top-verilator

test-top-sim:
	python3 dv/run_tests.py --label sim --lists $(TEST_LISTS) --known $(KNOWN) \
	  --logs $(BUILD)/top-sim --jobs $(JOBS) --seed $(SEED) -- $(call sim_run,$(RTL_F) $(TB_F),shp_tb)

$(BUILD)/top-verilator/Vshp_tb: $(shell cat $(RTL_F) $(TB_F) 2>/dev/null | sed -e 's|$${SHP_ROOT}|$(SHP_ROOT)|' | grep -v '^+')
	@mkdir -p $(BUILD)
	$(VERILATOR_TB) -f $(RTL_F) -f $(TB_F) -Mdir $(BUILD)/top-verilator > $(BUILD)/top-verilator.log 2>&1 \
	  || { tail -n 30 $(BUILD)/top-verilator.log; exit 1; }

test-top-verilator: $(BUILD)/top-verilator/Vshp_tb
	python3 dv/run_tests.py --label verilator --lists $(TEST_LISTS) --known $(KNOWN) \
	  --logs $(BUILD)/top-verilator/logs --jobs $(JOBS) --seed $(SEED) -- \
	  $(BUILD)/top-verilator/Vshp_tb +verilator+seed+{seed} +verilator+error+limit+1000 +TEST={test}

# SYNTHESIS LINT
elab:
	$(ELAB_CMD)

# FORMAL (outside CI until every unit runs at the top level)
FORMAL_JOBS := power/pd_order.sby:prove power/pd_budget.sby:prove power/pd_budget.sby:fixed \
               power/pd_bound.sby power/pd_reach.sby clk/clk_pulse.sby:bmc clk/clk_pulse.sby:cover \
               lpi/lpi_order.sby:prove lpi/lpi_order.sby:cover \
               progress/pd_progress.sby:ramp progress/pd_progress.sby:quiet_bmc \
               progress/pd_progress.sby:cover \
               progress/pd_progress.sby:prove

formal:
	@mkdir -p $(BUILD)
	@set -e; for job in $(FORMAL_JOBS); do \
	  file=$${job%%:*}; task=$$( [ "$$job" = "$$file" ] || echo $${job#*:} ); \
	  log=$(BUILD)/formal-$$(echo $$job | tr '/:' '__').log; \
	  echo "formal: $$file $$task"; \
	  ( cd formal/$$(dirname $$file) && sby -f $$(basename $$file) $$task ) > $$log 2>&1 \
	    || { tail -n 20 $$log; exit 1; }; \
	  grep -E "DONE \((PASS|FAIL)" $$log | tail -n 1; \
	done

# MUTANTS
mutants:
	python3 scripts/mutants.py run --jobs $(JOBS)

clean:
	rm -rf $(BUILD)

tools-check:
	@$(TOOLS_CHECK)
