# Tool bindings: the only place that names the simulator and synthesis tools

SIM ?= tools/sim.sh
export BK_SIM := $(abspath $(SIM))

# Run make targets one after another, every one of them, and fail at the end
# if any failed: name for the messages, targets
define run_steps
	+@start=$$(date +%s); failed=""; \
	  for step in $(2); do \
	    $(MAKE) --no-print-directory $$step || failed="$$failed $$step"; \
	  done; \
	  if [ -n "$$failed" ]; then echo "$(1): failed:$$failed"; exit 1; fi; \
	  echo "$(1): all steps passed in $$(( $$(date +%s) - start )) s"
endef

include tools/elab.mk
include tools/synth.mk
include tools/pnr.mk
