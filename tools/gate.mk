# Gate-level runs of the synthesized netlist in the simulator, included by the Makefile.

# ASAP7 cell models of the platform, used where they lie. The kit has them at the typical corner
# only, which gives the same function as the slow-corner cells that synthesis maps to.
GATE_CELL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS    := $(addprefix $(GATE_CELL_DIR)/,asap7sc7p5t_SEQ_RVT_TT_220101.v \
                   asap7sc7p5t_INVBUF_RVT_TT_201020.v asap7sc7p5t_SIMPLE_RVT_TT_201020.v \
                   asap7sc7p5t_AO_RVT_TT_201020.v asap7sc7p5t_OA_RVT_TT_201020.v empty.v)

# Netlist that tools/synth.tcl writes
GATE_NETLIST  ?= $(BUILD)/synth/shp_prcm_top.v
GATE_CACHE    ?= $(BUILD)/gate/cache

# gate_run FILELISTS TOP: argv for one run of the netlist at zero delay (no specify paths or
# timing checks), four-state, every register from X; {test} and {seed} as in sim_run
gate_run = $(SIM) sim --timescale 1ns/1ps --cache $(GATE_CACHE) --threads 1 -nospecify \
           $(foreach c,$(GATE_CELLS),-v $(c)) $(foreach f,$(1),-f $(f)) --top $(2) --seed {seed} +TEST={test}
