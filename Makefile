# Bukavu-NoC build and test entry points

SHELL      := /bin/bash
PYTHON     ?= python3
BUILD      ?= build
JOBS       ?= $(shell nproc)
BUILD_TMP_FMT = $(BUILD)/format.sv.tmp

RTL_DIR    := rtl
NOC_LIST   := $(RTL_DIR)/bk_noc.f
ROUTER_LIST := $(RTL_DIR)/bk_router.f
# The AXI top reads the mesh files first, then the RAM macro models and the interface
AXI_LISTS  := -F $(NOC_LIST) -F $(RTL_DIR)/bk_ram_models.f -F $(RTL_DIR)/bk_axi_noc.f

# slang waivers, each with its reason:
#   case-redundant-default: unique case statements keep a default arm so that
#   values outside an enumeration have a defined result in synthesis.
SLANG_WAIVERS := -Wno-case-redundant-default

# Units whose own tests pass, so their mutants run in make test
MUTANT_UNITS := in_port route alloc xbar_out turn_ctl region epoch ni_req ni_rob ni_tgt ni_regs ni_top

# Shipped builds checked by lint and synthesis lint: name and parameters
BUILDS     := small default static
PARAMS_small   := COLS=3 ROWS=3 FLIT_W=64 FIFO_DEPTH=4
PARAMS_default := COLS=12 ROWS=8 FLIT_W=256 FIFO_DEPTH=4
PARAMS_static  := COLS=3 ROWS=3 FLIT_W=64 FIFO_DEPTH=4 RUNTIME_RETIRE=0

# Builds of the AXI top checked by lint and synthesis lint
AXI_BUILDS := axi_small axi_default
PARAMS_axi_small   := COLS=3 ROWS=3 DATA_W=64 FLIT_W=72
PARAMS_axi_default := COLS=12 ROWS=8 DATA_W=256 FLIT_W=288

# Further builds of synthesis and layout
PARAMS_axi_2x2    := COLS=2 ROWS=2 DATA_W=64 FLIT_W=72
PARAMS_axi_4x4    := COLS=4 ROWS=4 DATA_W=256 FLIT_W=288
PARAMS_ni_default := COLS=12 ROWS=8 DATA_W=256 FLIT_W=288

# Clock of the specification (480 MHz), which synthesis and every layout must meet
CLOCK_PERIOD_PS := 2083

# Largest clock tree skew of one block over all its sinks: the reserve that the
# 100 ps minimum delay of the ports between two blocks keeps for their trees
CLOCK_SKEW_LIMIT_PS := 80

include tools/tools.mk

.PHONY: all ci lint lint-verilator lint-slang lint-format format test test-model test-sim test-regs mutants elab clean model-sweep formal formal-long coverage model

all: ci

# The checks that every change must pass. Lint, synthesis lint, the tests and
# the proofs run side by side, the tests and proofs at a lower priority so that
# the single-threaded lints are not starved. The Verilator lint of the default
# AXI top runs beside coverage instead, because beside the widest simulations
# at the start of the tests it runs the machine out of memory. The mutants come
# last, because their time limits come from runs of their tests on an otherwise
# idle machine.
NICE ?=
ci:
	@$(MAKE) --no-print-directory -j$(JOBS) NICE="nice -n 10" \
	  test formal lint-format $(filter-out lint-verilator-axi_default,$(LINT_VERILATOR_ALL)) \
	  lint-slang elab
	@$(MAKE) --no-print-directory -j2 coverage lint-verilator-axi_default
	@$(MAKE) --no-print-directory mutants

lint: lint-format lint-verilator lint-slang

# Every SystemVerilog file of the project, formatted with one flags file
FORMAT_FLAGS := lint/verible.flags
SV_FILES     := $(sort $(wildcard rtl/*.sv dv/*/*.sv dv/*/*/*.sv))

lint-format:
	@test -n "$(SV_FILES)" || { echo "lint: no SystemVerilog files found"; exit 1; }
	@mkdir -p $(BUILD)
	@echo "lint: format check of $(words $(SV_FILES)) files against $(FORMAT_FLAGS)"
	@bad=0; for f in $(SV_FILES); do \
	  verible-verilog-format --flagfile=$(FORMAT_FLAGS) $$f > $(BUILD_TMP_FMT) 2>&1 \
	    || { echo "lint: formatter failed on $$f"; cat $(BUILD_TMP_FMT); bad=1; continue; }; \
	  cmp -s $(BUILD_TMP_FMT) $$f || { echo "lint: $$f differs from its formatted text (make format)"; bad=1; }; \
	done; rm -f $(BUILD_TMP_FMT); test $$bad = 0

format:
	@verible-verilog-format --flagfile=$(FORMAT_FLAGS) --inplace $(SV_FILES)

LINT_VERILATOR := $(addprefix lint-verilator-,$(BUILDS))
LINT_VERILATOR_ALL := $(LINT_VERILATOR) lint-verilator-router $(addprefix lint-verilator-,$(AXI_BUILDS))
LINT_SLANG     := $(addprefix lint-slang-,$(BUILDS))
LINT_AXI       := $(addprefix lint-verilator-,$(AXI_BUILDS)) $(addprefix lint-slang-,$(AXI_BUILDS))

.PHONY: $(LINT_VERILATOR) $(LINT_SLANG) $(LINT_AXI) lint-verilator-router

lint-verilator: $(LINT_VERILATOR_ALL)

$(addprefix lint-verilator-,$(AXI_BUILDS)): lint-verilator-%:
	@test -n "$(PARAMS_$*)" || { echo "lint: no parameters for build '$*'"; exit 1; }
	@echo "lint: verilator -Wall bk_axi_noc ($*: $(PARAMS_$*))"
	@verilator --lint-only -Wall --top-module bk_axi_noc lint/verilator.vlt $(AXI_LISTS) \
	  $(addprefix -G,$(PARAMS_$*))

$(addprefix lint-slang-,$(AXI_BUILDS)): lint-slang-%:
	@test -n "$(PARAMS_$*)" || { echo "lint: no parameters for build '$*'"; exit 1; }
	@echo "lint: slang bk_axi_noc ($*: $(PARAMS_$*))"
	@slang --top bk_axi_noc -Wextra -Werror $(SLANG_WAIVERS) $(AXI_LISTS) \
	  $(addprefix -G ,$(PARAMS_$*)) -q

$(LINT_VERILATOR): lint-verilator-%:
	@test -n "$(PARAMS_$*)" || { echo "lint: no parameters for build '$*'"; exit 1; }
	@echo "lint: verilator -Wall bk_noc ($*: $(PARAMS_$*))"
	@verilator --lint-only -Wall --top-module bk_noc lint/verilator.vlt -F $(NOC_LIST) \
	  $(addprefix -G,$(PARAMS_$*))

lint-verilator-router:
	@echo "lint: verilator -Wall bk_router (default)"
	@verilator --lint-only -Wall --top-module bk_router lint/verilator.vlt -F $(ROUTER_LIST)

lint-slang: $(LINT_SLANG) $(addprefix lint-slang-,$(AXI_BUILDS))

$(LINT_SLANG): lint-slang-%:
	@test -n "$(PARAMS_$*)" || { echo "lint: no parameters for build '$*'"; exit 1; }
	@echo "lint: slang bk_noc ($*: $(PARAMS_$*))"
	@slang --top bk_noc -Wextra -Werror $(SLANG_WAIVERS) -F $(NOC_LIST) \
	  $(addprefix -G ,$(PARAMS_$*)) -q

test: test-model test-regs test-sim

test-model:
	@echo "test: reference model"
	@$(PYTHON) -m pytest -q -p no:cacheprovider dv/model
	@echo "test: reference model, exhaustive proofs"
	@$(PYTHON) -m pytest -q -p no:cacheprovider -m exhaustive dv/model

# Seeded fault patterns on every mesh size, outside make ci. SEED repeats a run.
MODEL_JOBS ?= 4
model-sweep:
	@echo "model: fault pattern sweep"
	@$(PYTHON) dv/model/sweep.py --jobs $(MODEL_JOBS) $(if $(SEED),--seed $(SEED))

test-regs:
	@echo "test: register header against the register table"
	@$(PYTHON) sw/check_regs.py --header sw/bk_regs.h --doc doc/interface.rst --build $(BUILD)/regs

# The mesh tests and those of the AXI top in one pool, the longest first
test-sim:
	@$(NICE) $(PYTHON) dv/run_tests.py --list dv/tests.txt --list dv/axi/tests.txt --build $(BUILD)/tests -j $(JOBS)

# Protocol models of the network interface, outside make ci
model:
	@$(PYTHON) dv/protocol/run.py --build $(BUILD)/model

mutants:
	@$(PYTHON) dv/mutants/run.py --build $(BUILD)/mutants -j $(JOBS) --units $(MUTANT_UNITS)

# Line, branch and cover point coverage in Verilator
coverage:
	@$(PYTHON) dv/coverage/run.py --build $(BUILD)/coverage -j $(JOBS)

# Formal proofs of dv/formal
formal:
	@$(NICE) $(PYTHON) dv/formal/run.py --build $(BUILD)/formal -j 4

# The deeper region and delivery proofs, which take about 40 minutes
formal-long:
	@$(PYTHON) dv/formal/run.py --build $(BUILD)/formal-long -j 4 --long

clean:
	rm -rf $(BUILD)
