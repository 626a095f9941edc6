# bk_ni layout, default parameters (DATA_W=256, FLIT_W=288) with its register files

export DESIGN_NAME     = bk_ni
export DESIGN_NICKNAME = bk_ni
export PLATFORM        = asap7

# Netlist from synthesis, given by the caller
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE      = $(dir $(DESIGN_CONFIG))bk_ni.sdc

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

# Time recovery and removal from rst_ni from the clock tree on, once the reset
# net has its buffers. Sign-off fails unless both corners have such paths.
export TIMED_RESET_PORTS = rst_ni
export PRE_CTS_TCL       = $(dir $(DESIGN_CONFIG))../timed_reset.tcl

# Floorplan
export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# Ask the tree builder for 50 ps of skew, so that the skew over every
# register and register-file clock pin stays within the 80 ps that the port
# minimum reserves for the skew between this tree and a neighbour's. The
# builder judges its limit by the late latencies alone and stops balancing
# once they meet it, so at 80 ps it left the register files some 45 ps ahead
# of the registers (91 ps at the slow corner). At 250 ps and more hold repair
# ran out of buffers at the register files.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -max_skew 50
