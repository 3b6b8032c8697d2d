# Verilator libraries of a netlist
# A module's library is built once the libraries of its kept children are ready.
SHELL := /bin/bash
DIRECTORY = $(NETLIST_DIR)/$(NETLIST_BUILD)
LIBRARIES = $(DIRECTORY)/libraries
unexport CFLAGS CXXFLAGS

# Leave the Verilator runtime out of every library, because the top model links its own copy and
# compiling it took most of the 15 to 20 s of a library of a few hundred cells
COMPILE_OPTIONS = OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 VK_GLOBAL_OBJS=

# Make a port mismatch between a module and the wrapper of a child library an error
# Verilator's lint and style groups stay off for the cells, so the pin and width rules are turned
# on again one by one. Other warnings such as UNOPTFLAT stay warnings, because the cell functions
# raise them on working logic.
PORT_RULES = PINMISSING PINNOTFOUND PINCONNECTEMPTY WIDTHEXPAND WIDTHTRUNC
PORT_CHECKS = $(foreach rule,$(PORT_RULES),-Wwarn-$(rule) -Werror-$(rule))

include $(DIRECTORY)/libraries.deps

.PHONY: all
.DEFAULT_GOAL := all
all: $(BLOCKS:%=$(LIBRARIES)/%.done)

# Verilate one module over the wrappers of its children, then compile its static library
$(LIBRARIES)/%.done: $(NETLIST_DIR)/cells.v rtl/apl_macros.f $(addprefix rtl/,$(shell cat rtl/apl_macros.f))
	@rm -rf $(LIBRARIES)/$* && mkdir -p $(LIBRARIES)/$*
	@start=$$SECONDS; \
	  verilator --cc --lib-create $* --top-module $* -Mdir $(LIBRARIES)/$* \
	  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style $(PORT_CHECKS) \
	  --timescale 1ns/1ps \
	  -F rtl/apl_macros.f -v $(NETLIST_DIR)/cells.v \
	  $(foreach child,$(CHILDREN_$*),$(LIBRARIES)/$(child)/$(child).sv) $(DIRECTORY)/modules/$*.v \
	  > $(LIBRARIES)/$*.log 2>&1 && \
	  $(MAKE) -C $(LIBRARIES)/$* -f V$*.mk lib$*.a $(COMPILE_OPTIONS) >> $(LIBRARIES)/$*.log 2>&1 || \
	  { tail -20 $(LIBRARIES)/$*.log; echo "netlist: the library of $* failed" >&2; exit 1; }; \
	  echo "netlist: library $* ready in $$((SECONDS - start)) s"
	@touch $@
