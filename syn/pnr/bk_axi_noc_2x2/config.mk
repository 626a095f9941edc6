# bk_axi_noc layout, 2x2 meshes with 64-bit data (FLIT_W=72) and four interfaces

export DESIGN_NAME     = bk_axi_noc
export DESIGN_NICKNAME = bk_axi_noc_2x2
export PLATFORM        = asap7

# Netlist from synthesis, given by the caller
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE      = $(dir $(DESIGN_CONFIG))bk_axi_noc.sdc

# Register-file macros that bk_ram places for arrays above 4,096 bits
export MACRO_NAMES      = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS  = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# Keep 5 um around each macro, because every data pin of these macros lies
# on M4 along one edge and needs room for its wire.
export MACRO_PLACE_HALO = 5 5
export GDS_ALLOW_EMPTY  = fake.*

# Slow corner for setup, fast corner for hold
export CORNER         = WC
export CORNERS        = WC BC
export WC_LIB_FILES   = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES   = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Per-corner slacks and unrouted nets for the report check
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))../signoff.tcl

# APB pins in one group, before the pins are placed
export PRE_IO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))pins.tcl

# Floorplan
export CORE_UTILIZATION  = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# Ask the tree builder for 50 ps of skew, so that the skew over every
# register and register-file clock pin stays within the 80 ps that the port
# minimum reserves for the skew between this tree and a neighbour's. The
# builder judges its limit by the late latencies alone and stops balancing
# once they meet it, which at 80 ps left 78.7 ps over every sink.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -max_skew 50

# Repair hold to 20 ps before routing, because routing takes a few ps from
# short paths into the register files' write-data pins (50 ps hold time),
# such as the ejection data of a response-mesh router through one inverter
export HOLD_SLACK_MARGIN = 20
