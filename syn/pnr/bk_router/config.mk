# bk_router layout, default parameters (FLIT_W=256)

export DESIGN_NAME     = bk_router
export DESIGN_NICKNAME = bk_router
export PLATFORM        = asap7

# Netlist from synthesis, given by the caller
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE      = $(dir $(DESIGN_CONFIG))bk_router.sdc

# Slow corner for setup, fast corner for hold
export CORNER         = WC
export CORNERS        = WC BC
export WC_LIB_FILES   = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES   = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# Per-corner slacks and unrouted nets for the report check
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))../signoff.tcl

# Time recovery and removal from rst_ni from the clock tree on, once the reset
# net has its buffers. Sign-off fails unless both corners have such paths.
export TIMED_RESET_PORTS = rst_ni
export PRE_CTS_TCL       = $(dir $(DESIGN_CONFIG))../timed_reset.tcl

# Floorplan
export CORE_UTILIZATION  = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# Limit the tree's skew to 80 ps, the reserve that the minimum of the ports
# toward the interface keeps for the skew between this tree and the
# interface's
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -max_skew 80
