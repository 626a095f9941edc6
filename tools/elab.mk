# Synthesis lint

ELAB_TOP    ?= bk_noc
ELAB_LIST   ?= $(NOC_LIST)
ELAB_BUILDS ?= $(BUILDS)
ELAB_DIR    ?= $(BUILD)/elab

# Refuse latches, loops, undriven and multiply driven nets, also in logic that
# no output reads, and every guess of the reader. Assertions are not built here,
# so the note on each dropped one (GUESS-109) stays a warning.
ELAB_RULES ?= --rules chip --no-latches --portable
ELAB_GUESS ?= --no-guess --allow GUESS-109

ELAB_TARGETS := $(addprefix elab-,$(ELAB_BUILDS))

.PHONY: elab $(ELAB_TARGETS)

elab: $(ELAB_TARGETS)
	@test -n "$(ELAB_TARGETS)" || { echo "elab: no builds to check"; exit 1; }

$(ELAB_TARGETS): elab-%:
	@test -n "$(PARAMS_$*)" || { echo "elab: no parameters for build '$*'"; exit 1; }
	@mkdir -p $(ELAB_DIR)
	@echo "elab: gatesyn lint $(ELAB_TOP) ($*: $(PARAMS_$*))"
	@gatesyn $(ELAB_GUESS) lint --top $(ELAB_TOP) $(ELAB_RULES) -F $(ELAB_LIST) \
	  $(addprefix -G ,$(PARAMS_$*)) > $(ELAB_DIR)/$*.log 2>&1 \
	  || { grep -v 'GUESS-109' $(ELAB_DIR)/$*.log; echo "elab: $* FAILED"; exit 1; }
	@echo "elab: $* clean"

# Synthesis lint of the AXI top. The RAM macros are black boxes, read from
# the project's own models only for their ports.
ELAB_MACROS := fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
ELAB_AXI_TARGETS := $(addprefix elab-,$(AXI_BUILDS))

.PHONY: $(ELAB_AXI_TARGETS)

elab: $(ELAB_AXI_TARGETS)

$(ELAB_AXI_TARGETS): elab-%:
	@test -n "$(PARAMS_$*)" || { echo "elab: no parameters for build '$*'"; exit 1; }
	@mkdir -p $(ELAB_DIR)
	@echo "elab: gatesyn lint bk_axi_noc ($*: $(PARAMS_$*))"
	@gatesyn $(ELAB_GUESS) lint --top bk_axi_noc $(ELAB_RULES) \
	  $(addprefix --ours rtl/asap7/,$(addsuffix .sv,$(ELAB_MACROS))) \
	  $(addprefix --blackbox ,$(ELAB_MACROS)) -F $(NOC_LIST) -F rtl/bk_axi_noc.f \
	  $(addprefix -G ,$(PARAMS_$*)) > $(ELAB_DIR)/$*.log 2>&1 \
	  || { grep -v 'GUESS-109' $(ELAB_DIR)/$*.log; echo "elab: $* FAILED"; exit 1; }
	@echo "elab: $* clean"
