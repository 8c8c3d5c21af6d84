# Unit testbenches: each name needs <name>_F (file list) and <name>_TOP (top module).

UNIT_TBS += cells
cells_F   := dv/unit/cells/cells.f
cells_TOP := shp_cells_tb

UNIT_TBS += power
power_F   := dv/unit/power/power.f
power_TOP := shp_pd_tb

UNIT_TBS += clkgen
clkgen_F  := dv/unit/clkgen/clkgen.f
clkgen_TOP := shp_clkgen_tb

UNIT_TBS += clkdiv
clkdiv_F  := dv/unit/clkdiv/clkdiv.f
clkdiv_TOP := shp_clkdiv_tb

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

UNIT_TBS += clkmon
clkmon_F  := dv/unit/montherm/clkmon.f
clkmon_TOP := shp_clkmon_tb

UNIT_TBS += therm
therm_F   := dv/unit/montherm/therm.f
therm_TOP := shp_therm_tb

define unit_rules
.PHONY: test-unit-$(1) test-unit-$(1)-sim test-unit-$(1)-verilator
test-unit-$(1): test-unit-$(1)-sim test-unit-$(1)-verilator

test-unit-$(1)-sim:
	@mkdir -p $(BUILD)/unit/$(1)
	$(call sim_unit,$($(1)_F),$($(1)_TOP),$(SEED)) > $(BUILD)/unit/$(1)/sim.log 2>&1; \
	  status=$$$$?; tail -n 3 $(BUILD)/unit/$(1)/sim.log; \
	  grep -q '^TEST PASSED' $(BUILD)/unit/$(1)/sim.log && ! grep -q '^TEST FAILED' $(BUILD)/unit/$(1)/sim.log && [ $$$$status = 0 ]

test-unit-$(1)-verilator:
	@mkdir -p $(BUILD)/unit/$(1)
	$(VERILATOR_UNIT) --top-module $($(1)_TOP) -f $($(1)_F) -Mdir $(BUILD)/unit/$(1)/obj > $(BUILD)/unit/$(1)/verilator-build.log 2>&1 || { tail -n 30 $(BUILD)/unit/$(1)/verilator-build.log; exit 1; }
	$(BUILD)/unit/$(1)/obj/V$($(1)_TOP) +verilator+seed+$(SEED) > $(BUILD)/unit/$(1)/verilator.log 2>&1; \
	  status=$$$$?; tail -n 3 $(BUILD)/unit/$(1)/verilator.log; \
	  grep -q '^TEST PASSED' $(BUILD)/unit/$(1)/verilator.log && ! grep -q '^TEST FAILED' $(BUILD)/unit/$(1)/verilator.log && [ $$$$status = 0 ]
endef

test-unit: $(foreach u,$(UNIT_TBS),test-unit-$(u))
