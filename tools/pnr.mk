ROUTER       ?= laypnr
EQUIV        ?= eqcheck
PNR_THREADS  ?= 4
EQUIV_WALL_S ?= 3000

# pnr_synth_run OUTDIR: synthesis as make synth runs it, with polarity kept and with the stages and
# reference that equivalence reads (pnr_synth.tcl)
pnr_synth_run = env SHP_ROOT=$(SHP_ROOT) SYN_OUT=$(1) SYN_LIBS="$(SYN_LIBS)" SYN_KEEP="$(SYN_KEEP) $(SYN_KEEP_EXTRA)" \
                SYN_THREADS=$(PNR_THREADS) $(SYNTH) $(SHP_ROOT)/tools/pnr_synth.tcl

# pnr_flow_run NETLIST WORKDIR TARGET: the stock flow on the router, from the netlist to TARGET
pnr_flow_run = env SHP_PNR_NETLIST=$(1) $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
               DESIGN_CONFIG=$(SHP_ROOT)/syn/pnr/config.mk WORK_HOME=$(2) \
               OPENROAD_EXE=$(shell command -v $(ROUTER)) NUM_CORES=$(PNR_THREADS) $(3)

# pnr_equiv_run SYNTHDIR NETLIST WORKDIR: the routed netlist against the reference (pnr_equiv.sh)
pnr_equiv_run = $(SHP_ROOT)/tools/pnr_equiv.sh $(1) $(2) $(3) $(PNR_THREADS) $(EQUIV_WALL_S) $(SYN_LIBS)

PNR_TOOLS_CHECK = for tool in $(SYNTH) $(ROUTER) $(EQUIV); do \
                    command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; done
