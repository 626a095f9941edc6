# Layout targets: synthesis, the stock flow on laypnr, eqcheck and the gate-level checks

PNR_FLOW     ?= $(FLOW_HOME)/Makefile
PNR_EXE      ?= $(shell command -v laypnr)
PNR_CORES    ?= 3
PNR_DIR      ?= $(BUILD)/pnr
PNR_TARGET   ?= finish
EQ_WALL_S    ?= 3600
EQ_THREADS   ?= $(PNR_CORES)

# The specification's clock: pnr_report.py fails a layout in which any clock
# that STA sees has another period (ps)
PNR_CLOCK_PERIOD = $(CLOCK_PERIOD_PS)

# pnr_report.py fails a layout whose tree skew over all clock sinks exceeds
# the skew limit at a corner (ps)
PNR_SKEW_LIMIT   = $(CLOCK_SKEW_LIMIT_PS)

# Modules kept with their ports in the mesh netlist. Beside the router, the
# gate-level test reads the ports of the turn controller, allocator and epoch unit.
PNR_NOC_KEEP ?= bk_router bk_turn_ctl bk_alloc bk_epoch

# Libraries for the equivalence check, slow corner as in synthesis
EQ_LIBS ?= $(SYNTH_LIBS)

# eqcheck leaves the mesh undecided under its control rule, because the second
# register of the reset synchronizer, which drives every clear, has no partner
# of its own in the reference. With the rule off it proves the mesh equal, and
# glitches on the clear tree go unchecked.
EQ_ROUTER_RULE ?= on
EQ_NOC_RULE    ?= off

# Prove one routed netlist against the RTL and check the reports: folder, top,
# file lists, build name, control rule
define pnr_eq
	@test -f $(PNR_DIR)/$(1)/flow/results/asap7/$(1)/base/6_final.v \
	  || { echo "pnr: no routed netlist of $(1) (make the layout first)"; exit 1; }
	@rm -rf $(PNR_DIR)/$(1)/eq/in/ref.v $(PNR_DIR)/$(1)/eq/in/net.v $(PNR_DIR)/$(1)/eq/job.yaml $(PNR_DIR)/$(1)/eq/eq.log
	@sed -i '/^eq_seconds /d' $(PNR_DIR)/$(1)/times.txt
	@echo "pnr: $(1) equivalence of the routed netlist"
	@gatesyn ref --top $(2) $(addprefix -F ,$(3)) $(addprefix -G ,$(PARAMS_$(4))) --ignore-assertions $(EQ_REF_OPTIONS) \
	  --findings $(PNR_DIR)/$(1)/eq/in/ref.findings -o $(PNR_DIR)/$(1)/eq/in/ref.v \
	  > $(PNR_DIR)/$(1)/eq/ref.log 2>&1 \
	  || { tail -20 $(PNR_DIR)/$(1)/eq/ref.log; echo "pnr: $(1) reference failed"; exit 1; }
	@cp $(PNR_DIR)/$(1)/flow/results/asap7/$(1)/base/6_final.v $(PNR_DIR)/$(1)/eq/in/net.v
	@$(PYTHON) tools/eq_job.py --top $(2) --clock clk_i --wall $(EQ_WALL_S) --threads $(EQ_THREADS) \
	  --control-rule $(5) --libs "$(EQ_LIBS)" --findings $(PNR_DIR)/$(1)/eq/in/ref.findings --ref $(PNR_DIR)/$(1)/eq/in/ref.v \
	  > $(PNR_DIR)/$(1)/eq/job.yaml
	@cd $(PNR_DIR)/$(1)/eq && start=$$(date +%s); \
	  eqcheck --config job.yaml > eq.log 2>&1; status=$$?; \
	  echo "eq_seconds $$(( $$(date +%s) - start ))" >> ../times.txt; \
	  tail -5 eq.log; \
	  test $$status = 0 || { echo "pnr: $(1) equivalence failed with exit status $$status"; exit 1; }
	@$(PYTHON) tools/pnr_report.py --clock-period $(PNR_CLOCK_PERIOD) --skew-limit $(PNR_SKEW_LIMIT) $(PNR_DIR)/$(1)
endef

# Run one layout design: folder, top, file lists, build name, kept modules,
# control rule of the equivalence check
define pnr_run
	@test -x "$(PNR_EXE)" || { echo "pnr: laypnr not found"; exit 1; }
	@test -f "$(PNR_FLOW)" || { echo "pnr: no flow at $(PNR_FLOW) (is FLOW_HOME set?)"; exit 1; }
	@rm -rf $(PNR_DIR)/$(1)
	@mkdir -p $(PNR_DIR)/$(1)/eq/in
	$(call synth_run,$(2),$(3),syn/pnr/$(1)/$(2).sdc,$(4),$(5),stages=$(abspath $(PNR_DIR)/$(1)/eq/in/stages))
	@echo "pnr: $(1) layout on $(PNR_CORES) cores"
	@set -o pipefail; start=$$(date +%s); \
	  $(PNR_FLOW_ENV) $(MAKE) --no-print-directory -f $(PNR_FLOW) \
	    DESIGN_CONFIG=$(abspath syn/pnr/$(1)/config.mk) \
	    WORK_HOME=$(abspath $(PNR_DIR)/$(1)/flow) \
	    SYNTH_NETLIST_FILES=$(abspath $(SYNTH_DIR)/$(2)-$(4)/$(2).v) \
	    OPENROAD_EXE=$(PNR_EXE) \
	    NUM_CORES=$(PNR_CORES) \
	    $(PNR_TARGET) > $(PNR_DIR)/$(1)/flow.log 2>&1 \
	  || { tail -30 $(PNR_DIR)/$(1)/flow.log; echo "pnr: $(1) layout failed, log in $(PNR_DIR)/$(1)/flow.log"; exit 1; }; \
	  echo "layout_seconds $$(( $$(date +%s) - start ))" > $(PNR_DIR)/$(1)/times.txt
	$(call pnr_eq,$(1),$(2),$(3),$(4),$(6))
endef

# The interface alone, and the AXI top at 2x2 with its routers and interfaces kept
PNR_NI_BUILD  ?= ni_default
PNR_AXI_BUILD ?= axi_2x2
PNR_AXI_KEEP  ?= bk_router bk_ni
EQ_NI_RULE    ?= on
EQ_AXI_RULE   ?= off

.PHONY: pnr pnr-router pnr-noc pnr-ni pnr-axi gate-test gate-xreset
.PHONY: pnr-router-eq pnr-noc-eq pnr-ni-eq pnr-axi-eq

# Synthesize apart from make synth, whose mesh keeps fewer modules
pnr-router pnr-noc pnr-ni pnr-axi: SYNTH_THREADS = $(PNR_CORES)
pnr-router pnr-noc pnr-ni pnr-axi: SYNTH_DIR = $(PNR_DIR)/synth

# The macros are black boxes of the reference, compared at their pins
pnr-ni pnr-axi: SYNTH_EXTRA_LIBS = $(SYNTH_MACRO_LIBS)
pnr-ni pnr-axi: SYNTH_EXTRA_LEFS = $(SYNTH_MACRO_LEFS)
pnr-ni pnr-axi pnr-ni-eq pnr-axi-eq: EQ_LIBS = $(SYNTH_LIBS) $(SYNTH_MACRO_LIBS)
pnr-ni pnr-axi pnr-ni-eq pnr-axi-eq: EQ_REF_OPTIONS = $(addprefix --lib ,$(SYNTH_MACRO_LIBS)) $(addprefix --blackbox ,$(SYNTH_MACROS))

# One step after another, so that no more than PNR_CORES cores are in use.
# Every step runs, and the target fails at the end if any step failed.
pnr:
	$(call run_steps,pnr,pnr-router pnr-noc gate-test gate-xreset pnr-ni pnr-axi gate-axi-test gate-axi-xreset)

pnr-router:
	$(call pnr_run,bk_router,bk_router,$(ROUTER_LIST),default,,$(EQ_ROUTER_RULE))

pnr-noc:
	$(call pnr_run,bk_noc_3x3,bk_noc,$(NOC_LIST),small,$(PNR_NOC_KEEP),$(EQ_NOC_RULE))

pnr-ni:
	$(call pnr_run,bk_ni,bk_ni,$(SYNTH_AXI_LISTS),$(PNR_NI_BUILD),,$(EQ_NI_RULE))

pnr-axi:
	$(call pnr_run,bk_axi_noc_2x2,bk_axi_noc,$(SYNTH_AXI_LISTS),$(PNR_AXI_BUILD),$(PNR_AXI_KEEP),$(EQ_AXI_RULE))

# Prove a routed netlist again, with the layout of an earlier run
pnr-router-eq:
	$(call pnr_eq,bk_router,bk_router,$(ROUTER_LIST),default,$(EQ_ROUTER_RULE))

pnr-noc-eq:
	$(call pnr_eq,bk_noc_3x3,bk_noc,$(NOC_LIST),small,$(EQ_NOC_RULE))

pnr-ni-eq:
	$(call pnr_eq,bk_ni,bk_ni,$(SYNTH_AXI_LISTS),$(PNR_NI_BUILD),$(EQ_NI_RULE))

pnr-axi-eq:
	$(call pnr_eq,bk_axi_noc_2x2,bk_axi_noc,$(SYNTH_AXI_LISTS),$(PNR_AXI_BUILD),$(EQ_AXI_RULE))

# Gate-level simulation of the mesh netlist from synthesis (the one laid out)
# with the kit's cell models, from unknown values
GATE_DIR     ?= $(PNR_DIR)/gate
GATE_NETLIST ?= $(PNR_DIR)/synth/bk_noc-small/bk_noc.v
GATE_CELLS   ?= $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
                $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_PARAMS  := COLS=3 ROWS=3 FLIT_W=64
GATE_TEST    ?= all_pairs
GATE_TIMEOUT ?= 1800

# Check the netlist and the models, and give the netlist's top a name of its own
define gate_inputs
	@test -f $(GATE_NETLIST) || { echo "gate: no netlist $(GATE_NETLIST) (make pnr-noc)"; exit 1; }
	@for f in $(GATE_CELLS); do test -f $$f || { echo "gate: missing cell models $$f"; exit 1; }; done
	@mkdir -p $(GATE_DIR)
	@sed 's/^module bk_noc(/module bk_noc_netlist(/' $(GATE_NETLIST) > $(GATE_DIR)/bk_noc_netlist.v
	@grep -q '^module bk_noc_netlist(' $(GATE_DIR)/bk_noc_netlist.v \
	  || { echo "gate: no module bk_noc in $(GATE_NETLIST)"; exit 1; }
endef

gate-test:
	$(gate_inputs)
	@rm -rf $(GATE_DIR)/$(GATE_TEST)
	@mkdir -p $(GATE_DIR)/$(GATE_TEST)
	@$(PYTHON) dv/gate/gen_shim.py --cols 3 --rows 3 --flit-w 64 --netlist-top bk_noc_netlist \
	  --out $(GATE_DIR)/bk_noc_shim.sv
	@$(PYTHON) dv/model/gen_tables.py --cols 3 --rows 3 --out $(GATE_DIR)/tables
	@seed=$$($(PYTHON) -c 'import sys; sys.path.insert(0, "dv"); from run_tests import seed_of; print(seed_of("$(GATE_TEST)"))'); \
	  echo "gate: $(GATE_TEST) on the 3x3 netlist, seed $$seed"; \
	  start=$$(date +%s); \
	  timeout $(GATE_TIMEOUT) $(SIM) --build $(GATE_DIR)/$(GATE_TEST) --top tb_noc --seed $$seed \
	    --threads 1 -nospecify $(addprefix -G ,$(GATE_PARAMS)) $(GATE_CELLS) rtl/bk_pkg.sv \
	    $(GATE_DIR)/bk_noc_netlist.v $(GATE_DIR)/bk_noc_shim.sv -F dv/tb/tb_noc_bench.f \
	    +TEST=$(GATE_TEST) +LEGAL=$(abspath $(GATE_DIR)/tables/legal.hex) \
	    > $(GATE_DIR)/$(GATE_TEST)/sim.log 2>&1; status=$$?; \
	  echo "gate: $(GATE_TEST) took $$(( $$(date +%s) - start )) s, exit status $$status"; \
	  tail -4 $(GATE_DIR)/$(GATE_TEST)/sim.log; \
	  test $$status = 0 && grep -qx 'PASS $(GATE_TEST)' $(GATE_DIR)/$(GATE_TEST)/sim.log \
	    || { echo "gate: $(GATE_TEST) FAILED, log in $(GATE_DIR)/$(GATE_TEST)/sim.log"; exit 1; }

gate-xreset:
	$(gate_inputs)
	@rm -rf $(GATE_DIR)/xreset
	@mkdir -p $(GATE_DIR)/xreset
	@seed=$$($(PYTHON) -c 'import sys; sys.path.insert(0, "dv"); from run_tests import seed_of; print(seed_of("gate_xreset"))'); \
	  echo "gate: control outputs after reset, 3x3 netlist from unknown values, seed $$seed"; \
	  timeout $(GATE_TIMEOUT) $(SIM) --build $(GATE_DIR)/xreset --top tb_gate_reset --seed $$seed \
	    --threads 1 -nospecify $(addprefix -G ,$(GATE_PARAMS)) $(GATE_CELLS) rtl/bk_pkg.sv \
	    $(GATE_NETLIST) dv/gate/tb_gate_reset.sv \
	    > $(GATE_DIR)/xreset/sim.log 2>&1; status=$$?; \
	  grep -v '^Note' $(GATE_DIR)/xreset/sim.log | tail -3; \
	  test $$status = 0 && grep -qx 'PASS tb_gate_reset' $(GATE_DIR)/xreset/sim.log \
	    || { echo "gate: reset check FAILED, log in $(GATE_DIR)/xreset/sim.log"; exit 1; }

# Gate-level simulation of the AXI top's netlist from synthesis (the one laid
# out at 2x2), with the kit's cell models and the macros' own models, from
# unknown values
GATE_AXI_DIR     ?= $(PNR_DIR)/gate-axi
GATE_AXI_NETLIST ?= $(PNR_DIR)/synth/bk_axi_noc-$(PNR_AXI_BUILD)/bk_axi_noc.v
GATE_AXI_TEST    ?= axi_gate_random_2x2
GATE_AXI_MODELS  := $(addprefix rtl/asap7/,$(addsuffix .sv,$(SYNTH_MACROS)))
GATE_AXI_PARAMS  := $(PARAMS_$(PNR_AXI_BUILD))

.PHONY: gate-axi-test gate-axi-xreset

# Check the netlist and the models, and wrap the netlist in the name and
# parameters of bk_axi_noc
define gate_axi_inputs
	@test -f $(GATE_AXI_NETLIST) || { echo "gate: no netlist $(GATE_AXI_NETLIST) (make pnr-axi)"; exit 1; }
	@for f in $(GATE_CELLS) $(GATE_AXI_MODELS); do test -f $$f || { echo "gate: missing models $$f"; exit 1; }; done
	@mkdir -p $(GATE_AXI_DIR)
	@sed 's/^module bk_axi_noc(/module bk_axi_noc_netlist(/' $(GATE_AXI_NETLIST) > $(GATE_AXI_DIR)/bk_axi_noc_netlist.v
	@$(PYTHON) dv/gate/gen_axi_shim.py --rtl rtl/bk_axi_noc.sv --netlist $(GATE_AXI_DIR)/bk_axi_noc_netlist.v \
	  --netlist-top bk_axi_noc_netlist --params $(GATE_AXI_PARAMS) --out $(GATE_AXI_DIR)/bk_axi_noc_shim.sv
endef

gate-axi-test:
	$(gate_axi_inputs)
	@rm -rf $(GATE_AXI_DIR)/$(GATE_AXI_TEST)
	@mkdir -p $(GATE_AXI_DIR)/$(GATE_AXI_TEST)
	@args=$$($(PYTHON) dv/gate/test_args.py --list dv/axi/tests.txt --params "$(GATE_AXI_PARAMS)" \
	    --tables $(GATE_AXI_DIR)/$(GATE_AXI_TEST)/tables $(GATE_AXI_TEST)) \
	  || { echo "gate: $$args"; exit 1; }; \
	  pass=$$($(PYTHON) dv/gate/test_args.py --list dv/axi/tests.txt --pass-word $(GATE_AXI_TEST)); \
	  echo "gate: $(GATE_AXI_TEST) on the $(PNR_AXI_BUILD) AXI netlist, $$args"; \
	  start=$$(date +%s); \
	  timeout $(GATE_TIMEOUT) $(SIM) --build $(GATE_AXI_DIR)/$(GATE_AXI_TEST) --top tb_axi_noc \
	    --threads 1 -nospecify $$args $(GATE_CELLS) rtl/bk_pkg.sv rtl/bk_axi_pkg.sv $(GATE_AXI_MODELS) \
	    $(GATE_AXI_DIR)/bk_axi_noc_netlist.v $(GATE_AXI_DIR)/bk_axi_noc_shim.sv -F dv/gate/tb_axi_gate.f \
	    > $(GATE_AXI_DIR)/$(GATE_AXI_TEST)/sim.log 2>&1; status=$$?; \
	  echo "gate: $(GATE_AXI_TEST) took $$(( $$(date +%s) - start )) s, exit status $$status"; \
	  tail -4 $(GATE_AXI_DIR)/$(GATE_AXI_TEST)/sim.log; \
	  test $$status = 0 && grep -qx "$$pass" $(GATE_AXI_DIR)/$(GATE_AXI_TEST)/sim.log \
	    || { echo "gate: $(GATE_AXI_TEST) FAILED, log in $(GATE_AXI_DIR)/$(GATE_AXI_TEST)/sim.log"; exit 1; }

gate-axi-xreset:
	$(gate_axi_inputs)
	@rm -rf $(GATE_AXI_DIR)/xreset
	@mkdir -p $(GATE_AXI_DIR)/xreset
	@seed=$$($(PYTHON) -c 'import sys; sys.path.insert(0, "dv"); from run_tests import seed_of; print(seed_of("gate_axi_xreset"))'); \
	  echo "gate: control outputs after reset, $(PNR_AXI_BUILD) AXI netlist from unknown values, seed $$seed"; \
	  timeout $(GATE_TIMEOUT) $(SIM) --build $(GATE_AXI_DIR)/xreset --top tb_gate_reset_axi --seed $$seed \
	    --threads 1 -nospecify $(addprefix -G ,$(filter COLS=% ROWS=% DATA_W=% FLIT_W=%,$(GATE_AXI_PARAMS))) \
	    $(GATE_CELLS) rtl/bk_pkg.sv rtl/bk_axi_pkg.sv $(GATE_AXI_MODELS) \
	    $(GATE_AXI_DIR)/bk_axi_noc_netlist.v $(GATE_AXI_DIR)/bk_axi_noc_shim.sv dv/gate/tb_gate_reset_axi.sv \
	    > $(GATE_AXI_DIR)/xreset/sim.log 2>&1; status=$$?; \
	  grep -v '^Note' $(GATE_AXI_DIR)/xreset/sim.log | tail -3; \
	  test $$status = 0 && grep -qx 'PASS tb_gate_reset_axi' $(GATE_AXI_DIR)/xreset/sim.log \
	    || { echo "gate: AXI reset check FAILED, log in $(GATE_AXI_DIR)/xreset/sim.log"; exit 1; }
