# Synthesis targets

SYNTH_PLATFORM ?= $(FLOW_HOME)/platforms/asap7
SYNTH_LIB_DIR  ?= $(SYNTH_PLATFORM)/lib/NLDM

# Slow corner, regular threshold voltage, NLDM tables
SYNTH_LIBS ?= \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
SYNTH_LEFS ?= \
  $(SYNTH_PLATFORM)/lef/asap7_tech_1x_201209.lef \
  $(SYNTH_PLATFORM)/lef/asap7sc7p5t_28_R_1x_220121a.lef
SYNTH_RC       ?= $(SYNTH_PLATFORM)/setRC.tcl

# Register-file macros of the network interface, read after the cells because
# the first library sets the time unit
SYNTH_MACROS     ?= fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
SYNTH_MACRO_LIBS ?= $(addprefix $(SYNTH_LIB_DIR)/,$(addsuffix .lib,$(SYNTH_MACROS)))
SYNTH_MACRO_LEFS ?= $(addprefix $(SYNTH_PLATFORM)/lef/,$(addsuffix .lef,$(SYNTH_MACROS)))
SYNTH_DONT_USE ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_TIE_HIGH ?= TIEHIx1_ASAP7_75t_R H
SYNTH_TIE_LOW  ?= TIELOx1_ASAP7_75t_R L
SYNTH_RESET    ?= rst_ni
SYNTH_THREADS  ?= $(shell nproc)
SYNTH_EFFORT   ?= medium
SYNTH_DIR      ?= $(BUILD)/synth

# Modules built once and kept in the mesh netlist, as they are laid out
SYNTH_NOC_KEEP ?= bk_router

# Modules built once and kept in the AXI top's netlist
SYNTH_AXI_KEEP ?= bk_router bk_ni

# Parameter set of each top, named as in BUILDS and AXI_BUILDS
SYNTH_ROUTER_BUILD ?= default
SYNTH_NOC_BUILD    ?= default
SYNTH_AXI_BUILD    ?= axi_default
SYNTH_NI_BUILD     ?= ni_default

# Sources of the interface and the AXI top, without the macros' models
SYNTH_AXI_LISTS ?= $(NOC_LIST) $(RTL_DIR)/bk_axi_noc.f

# Constraints, shared with the layout
SYNTH_ROUTER_SDC ?= syn/pnr/bk_router/bk_router.sdc
SYNTH_NOC_SDC    ?= syn/pnr/bk_noc_3x3/bk_noc.sdc
SYNTH_AXI_SDC    ?= syn/pnr/bk_axi_noc_2x2/bk_axi_noc.sdc
SYNTH_NI_SDC     ?= syn/pnr/bk_ni/bk_ni.sdc

SYNTH_SCRIPT := tools/synth.tcl

# Clock that the estimate of each synthesis must meet
SYNTH_CLOCK_PERIOD ?= $(CLOCK_PERIOD_PS)

# Run one synthesis: top, file lists, SDC, build name, kept modules, further words.
# SYNTH_EXTRA_LIBS and SYNTH_EXTRA_LEFS add the macros of a design.
define synth_run
	@test -n "$(PARAMS_$(4))" || { echo "synth: no parameters for build '$(4)'"; exit 1; }
	@for f in $(SYNTH_LIBS) $(SYNTH_EXTRA_LIBS) $(SYNTH_LEFS) $(SYNTH_EXTRA_LEFS) $(SYNTH_RC); do \
	  test -f $$f || { echo "synth: missing $$f (is FLOW_HOME set?)"; exit 1; }; \
	done
	@mkdir -p $(SYNTH_DIR)/$(1)-$(4)
	@echo "synth: $(1) ($(4): $(PARAMS_$(4)))"
	@set -o pipefail; gatesyn $(SYNTH_SCRIPT) \
	  top=$(1) \
	  list="$(2)" \
	  sdc=$(3) \
	  out=$(SYNTH_DIR)/$(1)-$(4) \
	  libs="$(SYNTH_LIBS) $(SYNTH_EXTRA_LIBS)" \
	  lefs="$(SYNTH_LEFS) $(SYNTH_EXTRA_LEFS)" \
	  rc=$(SYNTH_RC) \
	  reset=$(SYNTH_RESET) \
	  keep="$(5)" \
	  params="$(PARAMS_$(4))" \
	  dont_use="$(SYNTH_DONT_USE)" \
	  tie_high="$(SYNTH_TIE_HIGH)" \
	  tie_low="$(SYNTH_TIE_LOW)" \
	  threads=$(SYNTH_THREADS) \
	  effort=$(SYNTH_EFFORT) \
	  $(6) \
	  2>&1 | tee $(SYNTH_DIR)/$(1)-$(4)/synth.log
endef

# Check the estimate of one synthesis against the clock: top, build name
define synth_check
	@$(PYTHON) tools/synth_check.py $(SYNTH_DIR)/$(1)-$(2) --period $(SYNTH_CLOCK_PERIOD)
endef

.PHONY: synth synth-router synth-noc synth-axi synth-ni

# Every step runs, and the target fails at the end if any step failed
synth:
	$(call run_steps,synth,synth-router synth-ni synth-noc synth-axi)

synth-router:
	$(call synth_run,bk_router,$(ROUTER_LIST),$(SYNTH_ROUTER_SDC),$(SYNTH_ROUTER_BUILD))
	$(call synth_check,bk_router,$(SYNTH_ROUTER_BUILD))

synth-noc:
	$(call synth_run,bk_noc,$(NOC_LIST),$(SYNTH_NOC_SDC),$(SYNTH_NOC_BUILD),$(SYNTH_NOC_KEEP))
	$(call synth_check,bk_noc,$(SYNTH_NOC_BUILD))

synth-axi synth-ni: SYNTH_EXTRA_LIBS = $(SYNTH_MACRO_LIBS)
synth-axi synth-ni: SYNTH_EXTRA_LEFS = $(SYNTH_MACRO_LEFS)

synth-axi:
	$(call synth_run,bk_axi_noc,$(SYNTH_AXI_LISTS),$(SYNTH_AXI_SDC),$(SYNTH_AXI_BUILD),$(SYNTH_AXI_KEEP))
	$(call synth_check,bk_axi_noc,$(SYNTH_AXI_BUILD))

synth-ni:
	$(call synth_run,bk_ni,$(SYNTH_AXI_LISTS),$(SYNTH_NI_SDC),$(SYNTH_NI_BUILD))
	$(call synth_check,bk_ni,$(SYNTH_NI_BUILD))
