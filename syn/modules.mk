# Per-module synthesis and buffering of one build
# A module starts once the timing models of its kept children are written.
DIRECTORY = $(APL_SYNTH_DIR)/$(APL_BUILD)
SYNTH_TIMEOUT ?= 60m
export APL_BUILD

include $(APL_SYNTH_DIR)/$(APL_BUILD).deps

.PHONY: all
.DEFAULT_GOAL := all
all: $(MODULES:%=$(DIRECTORY)/%.done)

# Map in Yosys, then buffer, size and write the views in OpenROAD
$(DIRECTORY)/%.done:
	@APL_MODULE=$* timeout $(SYNTH_TIMEOUT) nice yosys -q -c syn/synth.tcl || \
	  { echo "synth: yosys failed or timed out on $*" >&2; exit 1; }
	@APL_MODULE=$* timeout $(SYNTH_TIMEOUT) nice openroad -no_splash -exit syn/repair.tcl \
	  > $(DIRECTORY)/$*.repair.log 2>&1 || { tail -20 $(DIRECTORY)/$*.repair.log; \
	  echo "synth: openroad failed or timed out on $*" >&2; exit 1; }
	@grep '^repair: $* (' $(DIRECTORY)/$*.repair.log
	@touch $@
