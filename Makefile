# Antipolo-LPM checks

BUILDS := default scale16 small min max
SYNTH_BUILDS := scale16 default
NPROC := $(shell nproc)
PYTHON ?= python3
SV_FILES = $(shell find rtl dv/sva dv/formal -name '*.sv' -o -name '*.svh' 2>/dev/null | sort)

SHELL := /bin/bash
export TMPDIR := /tmp
MAKEFLAGS += --no-print-directory

.PHONY: ci lint test test-scale16 capacity elab model mutants formal synth synth-units format sv-files
.PHONY: $(BUILDS:%=lint-%) $(BUILDS:%=elab-%) lint-format $(SYNTH_BUILDS:%=synth-%)

# Time a phase of make ci and keep its exit status
phase = TIMEFORMAT="ci: $(1) took %0R s, %0U s user and %0S s system CPU"; time $(2)

# Run the mutants after the tests, so that their baselines reuse the models that the tests built
ci:
	@$(call phase,lint elab and formal,$(MAKE) -j $(NPROC) --output-sync=target lint elab formal)
	@$(call phase,test,$(MAKE) test)
	@$(call phase,mutants,$(MAKE) mutants)

lint: $(BUILDS:%=lint-%) lint-format

# slang's useless-cast is waived because a width cast that a parameterized module needs for one
# build is a no-op in another
$(BUILDS:%=lint-%): lint-%:
	@echo "lint: verilator $* build"
	verilator --lint-only -Wall --top-module apl_top -F rtl/apl_$*.f -F rtl/apl_macros.f dv/verilator.vlt
	@echo "lint: slang $* build"
	slang --quiet --error-limit=0 -Wextra -Werror -Wno-useless-cast --top apl_top -F rtl/apl_$*.f -F rtl/apl_macros.f

lint-format: sv-files
	@echo "lint: verible format check"
	printf '%s\n' $(SV_FILES) | xargs -n 1 verible-verilog-format --verify

test:
	$(PYTHON) -m pytest -n $(NPROC) --dist load --maxschedchunk 1 --durations=30 dv/tests

test-scale16:
	$(PYTHON) -m pytest -n $(NPROC) -m scale16 dv/tests/top

capacity:
	$(PYTHON) -m pytest -m capacity dv/tests/top/test_top_routes.py

elab: $(BUILDS:%=elab-%)

$(BUILDS:%=elab-%): elab-%:
	@echo "elab: yosys $* build"
	@mkdir -p build/elab
	APL_BUILD=$* yosys -q -l build/elab/$*.log -c syn/elab.tcl
	@echo "elab: $* build clean"

# ASAP7 slow-corner libraries, RVT cells and the fakeram macros of the RAM wrappers
ASAP7_LIB = $(FLOW_HOME)/platforms/asap7/lib/NLDM
MACROS = $(patsubst macros/%.sv,%,$(filter macros/%,$(shell cat rtl/apl_macros.f)))
export APL_SEQ_LIB = $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
export APL_CELL_LIBS = $(APL_SEQ_LIB) \
	$(foreach group,AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
	SIMPLE_RVT_SS_nldm_211120,$(ASAP7_LIB)/asap7sc7p5t_$(group).lib.gz)
export APL_MACRO_LIBS = $(MACROS:%=$(ASAP7_LIB)/%.lib)
ASAP7_LEF = $(FLOW_HOME)/platforms/asap7/lef
export APL_LEFS = $(ASAP7_LEF)/asap7_tech_1x_201209.lef $(ASAP7_LEF)/asap7sc7p5t_28_R_1x_220121a.lef \
	$(MACROS:%=$(ASAP7_LEF)/%.lef)
export APL_PERIOD_PS = 2780
export APL_SYNTH_DIR = build/synth

synth: $(SYNTH_BUILDS:%=synth-%)

# Fail on a missing library, a missing slack line or a negative slack
$(SYNTH_BUILDS:%=synth-%): synth-%:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set" >&2; exit 1; }
	@for lib in $(APL_CELL_LIBS) $(APL_MACRO_LIBS); do \
	  test -f $$lib || { echo "synth: $$lib is missing" >&2; exit 1; }; done
	@mkdir -p $(APL_SYNTH_DIR)
	@echo "synth: yosys $* build"
	APL_BUILD=$* yosys -q -l $(APL_SYNTH_DIR)/$*.log -c syn/synth.tcl
	@awk '/=== design hierarchy ===/ { tree = 1; next } tree && /Count including/ && ++headers > 1 { exit } \
	  tree && /^ *[0-9]+ +[0-9-]+ +[^ ]/ { name = $$0; sub(/^ *[0-9]+ +[0-9-]+ /, "", name); \
	  if (match(name, /[^ ]/) <= 3) print }' $(APL_SYNTH_DIR)/$*.stat
	@echo "synth: opensta $* build"
	APL_BUILD=$* sta -no_splash -exit syn/sta.tcl > $(APL_SYNTH_DIR)/$*.sta 2>&1 || \
	  { cat $(APL_SYNTH_DIR)/$*.sta; exit 1; }
	@cat $(APL_SYNTH_DIR)/$*.sta
	@grep -q '=== design hierarchy ===' $(APL_SYNTH_DIR)/$*.stat || \
	  { echo "synth: $* cell report is missing" >&2; exit 1; }
	@awk '/^worst setup slack/ { found = 1; if ($$(NF - 1) + 0 < 0) bad = 1 } \
	  END { if (!found) { print "synth: $* slack report is missing"; exit 1 } \
	  if (bad) { print "synth: $* build misses 360 MHz"; exit 1 } }' $(APL_SYNTH_DIR)/$*.sta
	@echo "synth: $* build meets 360 MHz"

# Units synthesized alone, three at a time
UNITS := $(shell awk '!/^\#/ && NF { print $$1 }' syn/units.txt)
UNIT_BUILDS := $(sort $(shell awk '!/^\#/ && NF { print $$2 }' syn/units.txt))
UNIT_JOBS ?= 3
UNIT_TIMEOUT ?= 90m
RTL_FILES := $(shell find rtl -name '*.sv' -o -name '*.f')

.PHONY: $(UNITS:%=synth-unit-%)

synth-units:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set" >&2; exit 1; }
	$(MAKE) -j 2 $(UNIT_BUILDS:%=$(APL_SYNTH_DIR)/%.il)
	$(MAKE) -j $(UNIT_JOBS) --output-sync=target -k $(UNITS:%=synth-unit-%); status=$$?; \
	  echo "synth: unit summary"; \
	  for unit in $(UNITS); do \
	    cat $(APL_SYNTH_DIR)/$$unit.summary 2>/dev/null || echo "$$unit: no report"; done; \
	  exit $$status

$(APL_SYNTH_DIR)/%.il: $(RTL_FILES)
	@mkdir -p $(APL_SYNTH_DIR)
	@echo "synth: elaborating the $* build"
	APL_BUILD=$* nice yosys -q -l $(APL_SYNTH_DIR)/$*.read.log -c syn/read.tcl

# Fail on a missing checkpoint, report or slack line, and on a negative slack
$(UNITS:%=synth-unit-%): synth-unit-%:
	@rm -f $(APL_SYNTH_DIR)/$*.summary
	@set -- $$(awk -v unit=$* '$$1 == unit { print $$2, $$3 "$$apl_top." $$4 }' syn/units.txt); \
	  test -f $(APL_SYNTH_DIR)/$$1.il || { echo "synth: $(APL_SYNTH_DIR)/$$1.il is missing" >&2; exit 1; }; \
	  echo "synth: yosys unit $* ($$1 build)"; \
	  APL_BUILD=$$1 APL_UNIT=$* APL_MODULE="$$2" timeout $(UNIT_TIMEOUT) \
	    nice yosys -q -l $(APL_SYNTH_DIR)/$*.log -c syn/unit.tcl > /dev/null
	@echo "synth: openroad unit $*"
	@APL_UNIT=$* APL_REGISTERED_INPUTS=$$(awk -v unit=$* '$$1 == unit { print $$5 ",-" }' syn/units.txt) \
	  timeout $(UNIT_TIMEOUT) nice openroad -no_splash -exit syn/unit_sta.tcl \
	  > $(APL_SYNTH_DIR)/$*.sta 2>&1 || { cat $(APL_SYNTH_DIR)/$*.sta; exit 1; }
	@awk -v unit=$* 'FILENAME ~ /stat$$/ && $$NF == "cells" { cells = $$1 } \
	  FILENAME ~ /stat$$/ && $$NF ~ /^(ASYNC_)?DFF/ { flops += $$1 } \
	  FILENAME ~ /sta$$/ && /^worst setup slack/ { slack = $$0; sub(/^[^:]*: /, "", slack); \
	    value = $$5 + 0 } \
	  END { if (cells == "" || slack == "") { print "synth: " unit " report is missing or unparsed"; \
	    exit 1 } \
	    printf "%s: %d cells, %d flops, worst setup slack %s\n", unit, cells, flops, slack; \
	    if (cells > 40000) print unit ": over 40,000 cells"; if (value < 0) exit 1 }' \
	  $(APL_SYNTH_DIR)/$*.stat $(APL_SYNTH_DIR)/$*.sta > $(APL_SYNTH_DIR)/$*.summary || \
	  { cat $(APL_SYNTH_DIR)/$*.summary; tail -40 $(APL_SYNTH_DIR)/$*.sta; exit 1; }
	@cat $(APL_SYNTH_DIR)/$*.summary

ifneq ($(wildcard dv/murphi/Makefile.inc),)
include dv/murphi/Makefile.inc
else
model:
	@echo "model: dv/murphi/Makefile.inc is missing" >&2
	@exit 1
endif

mutants:
	$(PYTHON) dv/mutants/run.py

# sby exits with zero only on PASS, and the status file is checked as well so that a crashed or
# undecided run can never pass
FORMAL_TASKS := epoch:prove epoch:cover ecmp:prove ecmp:cover mover:prove mover:cover mover:acl_prove mover:acl_cover

formal:
	@mkdir -p build/formal
	@for job in $(FORMAL_TASKS); do \
	  proof=$${job%%:*}; task=$${job##*:}; dir=build/formal/$${proof}_$$task; \
	  echo "formal: $$proof $$task"; rm -rf $$dir; \
	  (cd dv/formal && sby -f -d ../../$$dir apl_$$proof.sby $$task > /dev/null) || true; \
	  status=$$(cut -d ' ' -f 1 $$dir/status 2>/dev/null); \
	  echo "formal: $$proof $$task $${status:-NO STATUS} ($$dir/logfile.txt)"; \
	  test "$$status" = PASS || exit 1; \
	done

format: sv-files
	verible-verilog-format --inplace $(SV_FILES)

sv-files:
	@test -n "$(SV_FILES)" || { echo "no SystemVerilog sources under rtl/ or dv/sva/" >&2; exit 1; }
