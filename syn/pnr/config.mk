export PLATFORM    = asap7
export DESIGN_NAME = shp_prcm_top
export DESIGN_NICKNAME = shp_prcm_top

# NETLIST AND CONSTRAINTS
# The layout starts from the synthesized netlist, so the flow's own synthesis
# step only copies it.
export SYNTH_NETLIST_FILES = $(SHP_PNR_NETLIST)
export SDC_FILE            = $(SHP_ROOT)/syn/pnr/shp_prcm_pnr.sdc

# Hierarchy of the kept cell wrappers stays, because the constraints name
# their pins.
export SYNTH_HIERARCHICAL    = 1
export OPENROAD_HIERARCHICAL = 1

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION  = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.62

# CLOCK TREE AND REPAIR
export HOLD_SLACK_MARGIN  = 10
export SETUP_SLACK_MARGIN = 0
export TNS_END_PERCENT    = 100

# REPORTS
export POST_FINAL_REPORT_TCL = $(SHP_ROOT)/syn/pnr/final_checks.tcl
