# Unit testbenches: each name needs <name>_F (file list) and <name>_TOP (top module).

UNIT_TBS += cells
cells_F   := dv/unit/cells/cells.f
cells_TOP := shp_cells_tb

UNIT_TBS += power
power_F   := dv/unit/power/power.f
power_TOP := shp_pd_tb

UNIT_TBS += pdbench
pdbench_F   := dv/unit/power/pdbench.f
pdbench_TOP := shp_pd_budget

UNIT_TBS += clkgen
clkgen_F  := dv/unit/clkgen/clkgen.f
clkgen_TOP := shp_clkgen_tb

UNIT_TBS += clkdiv
clkdiv_F  := dv/unit/clkdiv/clkdiv.f
clkdiv_TOP := shp_clkdiv_tb

UNIT_TBS += prediv
prediv_F  := dv/unit/prediv/prediv.f
prediv_TOP := shp_prediv_tb

UNIT_TBS += dvfs
dvfs_F    := dv/unit/dvfs/dvfs.f
dvfs_TOP  := shp_dvfs_tb

UNIT_TBS += lpi
lpi_F     := dv/unit/lpirst/lpi.f
lpi_TOP   := shp_lpi_tb

UNIT_TBS += rst
rst_F     := dv/unit/lpirst/rst.f
rst_TOP   := shp_rst_tb

UNIT_TBS += regs
regs_F    := dv/unit/regs/regs.f
regs_TOP  := shp_regs_tb

UNIT_TBS += aon
aon_F     := dv/unit/regs/aon.f
aon_TOP   := shp_aon_tb

UNIT_TBS += avs
avs_F     := dv/unit/avs/avs.f
avs_TOP   := shp_avs_tb

UNIT_TBS += clkmon
clkmon_F  := dv/unit/montherm/clkmon.f
clkmon_TOP := shp_clkmon_tb

UNIT_TBS += therm
therm_F   := dv/unit/montherm/therm.f
therm_TOP := shp_therm_tb

UNIT_TBS += droop
droop_F   := dv/unit/droop/droop.f
droop_TOP := shp_droop_tb

UNIT_TBS += pcap
pcap_F    := dv/unit/pcap/pcap.f
pcap_TOP  := shp_pcap_tb

# The progress harness with its concurrent assertions, under random answers
UNIT_TBS += progress
progress_F   := formal/progress/progress_sim.f
progress_TOP := shp_progress_sim

# The power harness with its properties as concurrent assertions, under random answers
UNIT_TBS += pdformal
pdformal_F   := formal/power/pd_formal_sim.f
pdformal_TOP := shp_pd_formal_sim

# The AVS harness with its properties as concurrent assertions, under random answers
UNIT_TBS += avsformal
avsformal_F   := formal/avs/avs_formal_sim.f
avsformal_TOP := shp_avs_formal_sim

# The power capping harness with its properties as concurrent assertions, under random answers
UNIT_TBS += pcapformal
pcapformal_F   := formal/pcap/pcap_formal_sim.f
pcapformal_TOP := shp_pcap_formal_sim

# Most unit runs take seconds of CPU, so their models are compiled without optimization. A run
# of more than about 15 s at -O0 is compiled at -O1, which runs about four times as fast for a
# third more compile, and so is clkgen, whose run takes minutes. -O1 also costs less CPU than -Os
# both to compile and to run. The runtime library keeps the flags of VERILATOR_OPT, and so its
# cached objects.
UNIT_OPT_FAST     ?= -O0
clkgen_OPT_FAST   := -O1
clkdiv_OPT_FAST   := -O1
clkmon_OPT_FAST   := -O1
rst_OPT_FAST      := -O1

# The clkgen model is split as the top-level one is, one generated file per compile and the
# evaluation functions cut at 2000 statements. Its optimized compile costs about 14% less CPU that
# way, and its run is no slower.
clkgen_SPLIT      := --output-split 20000 --output-split-cfuncs 2000 --output-groups 0

# Plusargs of every unit run, for example +STOP_AT_FIRST_FAIL to end a run at its first failed check
UNIT_PLUSARGS ?=

# Unit testbenches that fail on the design as it stands; each is listed with its reason in doc/known_issues.rst.
UNIT_KNOWN :=

# unit_verdict NAME SIM LOG STATUS: writes PASS, FAIL or KNOWN beside the log; only FAIL fails.
unit_verdict = if grep -q '^TEST PASSED' $(3) && ! grep -q '^TEST FAILED' $(3) && [ $(4) = 0 ]; then \
	  echo PASS > $(3:.log=.verdict); \
	elif echo ' $(UNIT_KNOWN) ' | grep -q ' $(1) '; then \
	  echo KNOWN > $(3:.log=.verdict); echo "unit $(1) $(2): known issue failed as listed"; \
	else \
	  echo FAIL > $(3:.log=.verdict); exit 1; \
	fi

define unit_rules
.PHONY: test-unit-$(1) test-unit-$(1)-sim test-unit-$(1)-verilator
test-unit-$(1): test-unit-$(1)-sim test-unit-$(1)-verilator

test-unit-$(1)-sim:
	@mkdir -p $(BUILD)/unit/$(1)
	$(call sim_unit,$($(1)_F),$($(1)_TOP),$(SEED)) $(UNIT_PLUSARGS) > $(BUILD)/unit/$(1)/sim.log 2>&1; \
	  status=$$$$?; tail -n 3 $(BUILD)/unit/$(1)/sim.log; \
	  $(call unit_verdict,$(1),sim,$(BUILD)/unit/$(1)/sim.log,$$$$status)

test-unit-$(1)-verilator:
	@mkdir -p $(BUILD)/unit/$(1)
	$(VERILATOR_UNIT) -MAKEFLAGS OPT_FAST=$(or $($(1)_OPT_FAST),$(UNIT_OPT_FAST)) $($(1)_SPLIT) --top-module $($(1)_TOP) -f $($(1)_F) -Mdir $(BUILD)/unit/$(1)/obj > $(BUILD)/unit/$(1)/verilator-build.log 2>&1 \
	  || { echo FAIL > $(BUILD)/unit/$(1)/verilator.verdict; tail -n 30 $(BUILD)/unit/$(1)/verilator-build.log; exit 1; }
	@mkdir -p $(COVERAGE_DIR)/unit; rm -f $(COVERAGE_DIR)/unit/$(1).dat
	$(BUILD)/unit/$(1)/obj/V$($(1)_TOP) +verilator+seed+$(SEED) \
	  +verilator+coverage+file+$(COVERAGE_DIR)/unit/$(1).dat $(UNIT_PLUSARGS) > $(BUILD)/unit/$(1)/verilator.log 2>&1; \
	  status=$$$$?; tail -n 3 $(BUILD)/unit/$(1)/verilator.log; \
	  $(call unit_verdict,$(1),verilator,$(BUILD)/unit/$(1)/verilator.log,$$$$status)
endef

# Unit testbenches that CI runs under Verilator only. The clkgen run is the longest in the
# simulator, and none of the properties it checks uses a sequence operator that Verilator accepts
# without checking. make test-full runs them in the simulator as well.
UNIT_VERILATOR_ONLY ?= clkgen

test-unit: $(foreach u,$(UNIT_TBS),$(if $(filter $(u),$(UNIT_VERILATOR_ONLY)),,test-unit-$(u)-sim) \
                                   test-unit-$(u)-verilator)
