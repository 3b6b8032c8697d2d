# Antipolo-LPM checks

BUILDS := default scale16 small min max
SYNTH_BUILDS := scale16 default
NPROC := $(shell nproc)
PYTHON ?= python3
SV_FILES = $(shell find rtl dv/sva dv/formal -name '*.sv' -o -name '*.svh' 2>/dev/null | sort)

SHELL := /bin/bash
export TMPDIR := /tmp
MAKEFLAGS += --no-print-directory

# Build the simulation models with line and cover statement coverage, so that make coverage
# reports on the runs of make test. Set APL_COVERAGE to nothing to build without it.
export APL_COVERAGE ?= 1

.PHONY: ci lint test test-scale16 coverage coverage-check capacity capacity-full elab model mutants mutants-equivalent formal formal-unbounded synth synth-units format sv-files
.PHONY: $(BUILDS:%=lint-%) $(BUILDS:%=elab-%) lint-format $(SYNTH_BUILDS:%=synth-%) $(SYNTH_BUILDS:%=synth-sta-%)
.PHONY: synth-small synth-sta-small

# Time a phase of make ci and keep its exit status
phase = TIMEFORMAT="ci: $(1) took %0R s, %0U s user and %0S s system CPU"; time $(2)

# Run the mutants after the tests, so that their baselines reuse the models that the tests built
ci:
	@$(call phase,lint elab and formal,$(MAKE) -j $(NPROC) --output-sync=target lint elab formal)
	@$(call phase,test,$(MAKE) test)
	@$(call phase,coverage,$(MAKE) coverage coverage-check)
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

# Sum the build and run times that dv/apl_sim.py logged, and list the costliest
test:
	rm -rf build/coverage build/sim/times.tsv
	@echo "test: pytest on $(NPROC) workers"
	@$(PYTHON) -m pytest -n $(NPROC) --dist load --maxschedchunk 1 --durations=0 dv/tests; status=$$?; \
	  test -f build/sim/times.tsv && sort -k 4 -g -r build/sim/times.tsv | awk -F '\t' \
	  '{ cpu[$$1] += $$4; count[$$1]++ } NR <= 15 { printf "test: %s %s %.0f s CPU\n", $$1, $$2, $$4 } \
	  END { for (kind in cpu) printf "test: %d %s steps, %.1f CPU-minutes\n", count[kind], kind, cpu[kind] / 60 }'; \
	  exit $$status

test-scale16:
	$(PYTHON) -m pytest -n $(NPROC) -m scale16 dv/tests/top

# Merge the coverage of the last make test and report it against doc/coverage_waivers.txt
coverage:
	$(PYTHON) dv/coverage_report.py

# Fail when lines or branches are below the target
coverage-check:
	$(PYTHON) dv/coverage_report.py --check

capacity:
	$(PYTHON) -m pytest -s -m capacity dv/tests/top/test_top_routes.py

# Build the default model without coverage, which the run does not report
capacity-full:
	APL_COVERAGE= $(PYTHON) -m pytest -s -m capacity dv/tests/top/test_top_capacity.py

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
export APL_PERIOD_PS = 2777
export APL_SYNTH_DIR = build/synth

synth: $(SYNTH_BUILDS:%=synth-%)

# Set SYNTH_JOBS to nothing to share the job slots of make -j between builds
SYNTH_JOBS ?= 3
SYNTH_TIMEOUT ?= 60m
export SYNTH_TIMEOUT

# Set SYNTH_STA_VIEW to models to time the chip from the top netlist and its children's models
SYNTH_STA_VIEW ?= netlists
export APL_STA_VIEW = $(SYNTH_STA_VIEW)

# Synthesize and buffer each kept module once, children first, then link and time the chip
# Fail on a failed or timed-out run, a missing netlist, an unparsed report line and a negative slack
$(SYNTH_BUILDS:%=synth-%) synth-small: synth-%: $(APL_SYNTH_DIR)/%.il
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set" >&2; exit 1; }
	@for lib in $(APL_CELL_LIBS) $(APL_MACRO_LIBS); do \
	  test -f $$lib || { echo "synth: $$lib is missing" >&2; exit 1; }; done
	@rm -rf $(APL_SYNTH_DIR)/$* && mkdir -p $(APL_SYNTH_DIR)/$*
	@tclsh syn/modules.tcl $(APL_SYNTH_DIR)/$*.modules $(APL_SYNTH_DIR)/$* > $(APL_SYNTH_DIR)/$*.deps
	@echo "synth: $* build, $$(wc -l < $(APL_SYNTH_DIR)/$*.modules) modules, $(SYNTH_JOBS) at a time"
	@$(MAKE) -f syn/modules.mk $(SYNTH_JOBS:%=-j %) -k APL_BUILD=$* || \
	  { echo "synth: a module run of the $* build failed or timed out" >&2; exit 1; }
	@test $$(ls $(APL_SYNTH_DIR)/$*/*.done | wc -l) -eq $$(wc -l < $(APL_SYNTH_DIR)/$*.modules) || \
	  { echo "synth: a module netlist of the $* build is missing" >&2; exit 1; }
	@if grep -l "Driver-driver conflict.*constant 1'x" $(APL_SYNTH_DIR)/$*/*.log; then \
	  echo "synth: a net in the module logs above is driven by logic and by x" >&2; exit 1; fi
	@$(MAKE) synth-sta-$*

# Link and time one build from its module netlists
$(SYNTH_BUILDS:%=synth-sta-%) synth-sta-small: synth-sta-%:
	@echo "synth: opensta $* build"
	@APL_BUILD=$* timeout $(SYNTH_TIMEOUT) nice sta -no_splash -exit syn/sta.tcl \
	  > $(APL_SYNTH_DIR)/$*.sta 2>&1 || { tail -40 $(APL_SYNTH_DIR)/$*.sta; \
	  echo "synth: opensta failed or timed out on the $* build" >&2; exit 1; }
	@awk -v build=$* \
	  'table == 1 && /^chip / { table = 0; rows++; print; next } \
	  table == 1 { if (!/^[^ ]+ +[^ ]+ +[0-9]+ +[0-9]+$$/) bad = bad "\n" $$0; rows++; print; next } \
	  /^unit +instance +cells +flops$$/ { table = 1; print; next } \
	  table == 2 && /^unit +worst slack$$/ { table = 3; print; next } \
	  table == 2 && /^write data into macros/ { macros = $$(NF - 3); print; next } \
	  table == 2 { if (!/^ *-?[0-9.]+ +[0-9]+ +(crosses|inside) |^ +(from|to) /) bad = bad "\n" $$0; \
	    paths++; print; next } \
	  /^ +slack +levels +ports/ { table = 2; print; next } \
	  table == 3 && /^failing endpoints/ { table = 0; failing = $$NF; print; next } \
	  table == 3 { if (!/^[^ ]+ +(-?[0-9.]+|INF)$$/) bad = bad "\n" $$0; slacks++; print; next } \
	  /^worst setup slack/ { slack = $$(NF - 1); print } \
	  /^credit bypass slack/ { bypass = $$(NF - 1); print } \
	  END { if (bad != "") { print "synth: unparsed report lines" bad; exit 1 } \
	    if (rows < 2 || paths < 3 || macros == "" || slacks < 1 || failing == "" || slack == "" || \
	      bypass == "") { \
	      print "synth: the " build " report is missing a section"; exit 1 } \
	    if (slack + 0 < 0 || bypass + 0 < 0) { print "synth: the " build " build misses 360 MHz"; exit 1 } \
	    print "synth: the " build " build meets 360 MHz" }' $(APL_SYNTH_DIR)/$*.sta

# Units synthesized alone, three at a time
UNITS := $(shell tclsh syn/units.tcl 2>/dev/null)
UNIT_BUILDS = $(sort $(foreach unit,$(UNITS),$(shell tclsh syn/units.tcl $(unit) build)))
UNIT_JOBS ?= 3
UNIT_TIMEOUT ?= 90m
RTL_FILES := $(shell find rtl -name '*.sv' -o -name '*.f')

.PHONY: $(UNITS:%=synth-unit-%)

synth-units:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set" >&2; exit 1; }
	@tclsh syn/units.tcl > /dev/null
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
	@build=$$(tclsh syn/units.tcl $* build) && test -f $(APL_SYNTH_DIR)/$$build.il || \
	  { echo "synth: the checkpoint of unit $* is missing" >&2; exit 1; }; \
	  echo "synth: yosys unit $* ($$build build)"
	@APL_UNIT=$* timeout $(UNIT_TIMEOUT) nice yosys -q -l $(APL_SYNTH_DIR)/$*.log -c syn/unit.tcl > /dev/null
	@if grep -q "Driver-driver conflict.*constant 1'x" $(APL_SYNTH_DIR)/$*.log; then \
	  echo "synth: a net of unit $* is driven by logic and by x ($(APL_SYNTH_DIR)/$*.log)" >&2; exit 1; fi
	@echo "synth: openroad unit $*"
	@APL_UNIT=$* timeout $(UNIT_TIMEOUT) nice openroad -no_splash -exit syn/unit_sta.tcl \
	  > $(APL_SYNTH_DIR)/$*.sta 2>&1 || { cat $(APL_SYNTH_DIR)/$*.sta; exit 1; }
	@awk -v unit=$* 'FILENAME ~ /stat$$/ && $$NF == "cells" { cells = $$1 } \
	  FILENAME ~ /stat$$/ && $$NF ~ /^(ASYNC_)?DFF/ { flops += $$1 } \
	  FILENAME ~ /sta$$/ && /^black-box parts/ { parts = $$0 } \
	  FILENAME ~ /sta$$/ && /^worst setup slack/ { slack = $$0; sub(/^[^:]*: /, "", slack); \
	    value = $$5 + 0 } \
	  END { if (cells == "" || slack == "") { print "synth: " unit " report is missing or unparsed"; \
	    exit 1 } \
	    printf "%s: %d cells, %d flops, worst setup slack %s\n", unit, cells, flops, slack; \
	    if (parts != "") print parts; \
	    if (cells > 40000) print unit ": over 40,000 cells"; if (value < 0) exit 1 }' \
	  $(APL_SYNTH_DIR)/$*.stat $(APL_SYNTH_DIR)/$*.sta > $(APL_SYNTH_DIR)/$*.summary || \
	  { cat $(APL_SYNTH_DIR)/$*.summary; tail -40 $(APL_SYNTH_DIR)/$*.sta; exit 1; }
	@cat $(APL_SYNTH_DIR)/$*.summary

# Layout units at 1/16 scale, two flow runs at a time
PNR_DIR = build/pnr
PNR_UNITS ?= $(shell awk '!/^\#/ && NF { print $$1 }' syn/pnr/units.txt)
PNR_JOBS ?= 2
PNR_CORES ?= 2
PNR_TIMEOUT ?= 180m

.PHONY: pnr pnr-report check-registered $(PNR_UNITS:%=pnr-unit-%)

pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set" >&2; exit 1; }
	$(MAKE) check-registered
	$(MAKE) -j $(PNR_JOBS) --output-sync=target -k $(PNR_UNITS:%=pnr-unit-%); status=$$?; \
	  $(MAKE) pnr-report || status=1; exit $$status

pnr-report:
	$(PYTHON) syn/pnr/report.py --dir $(PNR_DIR) $(PNR_UNITS)

# Trace the registered= inputs of syn/units.txt to their flops, each unit in its own build
# Set REGISTERED_BUILD to check every unit against that build instead. A bit tied to a constant
# passes, because it carries no timing path.
REGISTERED_BUILD ?=

check-registered:
	@test -n "$(FLOW_HOME)" || { echo "registered: FLOW_HOME is not set" >&2; exit 1; }
	$(MAKE) $(patsubst %,$(APL_SYNTH_DIR)/%.il,$(or $(REGISTERED_BUILD),$(UNIT_BUILDS)))
	APL_BUILD=$(REGISTERED_BUILD) yosys -q -l $(APL_SYNTH_DIR)/registered.log -c syn/registered.tcl

# Cut the unit out of its elaborated build, then run the stock flow on it
# MAKEFLAGS is cleared so that the flow's own make does not join this jobserver.
$(PNR_UNITS:%=pnr-unit-%): pnr-unit-%:
	@build=$$(tclsh syn/units.tcl $* build) && test -f $(APL_SYNTH_DIR)/$$build.il || \
	  { echo "pnr: the checkpoint of unit $* is missing" >&2; exit 1; }; \
	  rm -rf $(PNR_DIR)/$*; mkdir -p $(PNR_DIR)/$*; \
	  echo "pnr: extracting $* from the $$build build"
	@APL_UNIT=$* APL_UNIT_DIR=$(PNR_DIR)/$* yosys -q -l $(PNR_DIR)/$*/extract.log \
	  -c syn/pnr/extract.tcl > /dev/null || { tail -5 $(PNR_DIR)/$*/extract.log; exit 1; }
	@if grep -q "Driver-driver conflict.*constant 1'x" $(PNR_DIR)/$*/extract.log; then \
	  echo "pnr: a net of unit $* is driven by logic and by x ($(PNR_DIR)/$*/extract.log)" >&2; exit 1; fi
	@echo "pnr: openroad flow $* on $(PNR_CORES) cores"
	@MAKEFLAGS= timeout $(PNR_TIMEOUT) nice $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk APL_UNIT=$* WORK_HOME=$(CURDIR)/$(PNR_DIR)/$* \
	  NUM_CORES=$(PNR_CORES) > $(PNR_DIR)/$*/flow.log 2>&1 || \
	  { tail -30 $(PNR_DIR)/$*/flow.log; echo "pnr: $* stopped (flow.log)"; exit 1; }
	@echo "pnr: $* finished"

# Netlist checks on the synthesized whole chip
# The Verilator run builds a static library for every module below apl_top, from the netlist split
# into one file per module and the cell functions of the Liberty files, and links them under the
# top. Two library runs at a time took 3.5 GB on the small chip, where Verilating it in one run
# would take about 25 GB, and Verilator's own hierarchical mode reads the whole netlist in every
# run, at about 6.5 GB each and 10 GB for the run that plans them. The Icarus run reads the
# netlist as written with the platform's cell models, and its compile took 10.8 GB.
NETLIST_BUILD ?= small
NETLIST ?= $(APL_SYNTH_DIR)/$(NETLIST_BUILD).v
NETLIST_DIR = build/netlist
NETLIST_JOBS ?= 2

.PHONY: netlist netlist-sim netlist-reset

netlist: netlist-sim netlist-reset

# Build the netlist model without coverage, which would count every cell
netlist-sim: $(NETLIST_DIR)/$(NETLIST_BUILD)/netlist.f
	@echo "netlist: Verilator libraries of the $(NETLIST_BUILD) netlist, $(NETLIST_JOBS) at a time"
	@$(MAKE) -f dv/netlist.mk -j $(NETLIST_JOBS) NETLIST_DIR=$(NETLIST_DIR) NETLIST_BUILD=$(NETLIST_BUILD)
	@echo "netlist: route test on the $(NETLIST_BUILD) netlist in Verilator"
	APL_COVERAGE= APL_NETLIST=$(CURDIR)/$< APL_NETLIST_BUILD=$(NETLIST_BUILD) \
	  $(PYTHON) -m pytest -s -m netlist dv/tests/top/test_top_netlist.py -k routes

netlist-reset:
	@test -f $(NETLIST) || { echo "netlist: $(NETLIST) is missing, run make synth-$(NETLIST_BUILD) first" >&2; exit 1; }
	@echo "netlist: reset from unknown state on the $(NETLIST_BUILD) netlist in Icarus"
	APL_GATE_NETLIST=$(CURDIR)/$(NETLIST) APL_NETLIST_BUILD=$(NETLIST_BUILD) \
	  $(PYTHON) -m pytest -s -m netlist dv/tests/top/test_top_netlist.py -k reset

$(NETLIST_DIR)/$(NETLIST_BUILD)/netlist.f: $(NETLIST) $(NETLIST_DIR)/cells.v dv/netlist_split.py
	$(PYTHON) dv/netlist_split.py $< $(NETLIST_DIR)/cells.v $(@D)
	@touch $@

$(NETLIST_DIR)/cells.v:
	@mkdir -p $(@D)
	@echo "netlist: writing the cell functions of the Liberty files"
	yosys -q -l $(NETLIST_DIR)/cells.log -p "$(foreach lib,$(APL_CELL_LIBS),read_liberty -ignore_miss_func $(lib);) \
	  write_verilog -noattr $@"

$(APL_SYNTH_DIR)/$(NETLIST_BUILD).v:
	@echo "netlist: $@ is missing, run make synth-$(NETLIST_BUILD) first" >&2
	@exit 1

ifneq ($(wildcard dv/murphi/Makefile.inc),)
include dv/murphi/Makefile.inc
else
model:
	@echo "model: dv/murphi/Makefile.inc is missing" >&2
	@exit 1
endif

mutants:
	$(PYTHON) dv/mutants/run.py

mutants-equivalent:
	$(PYTHON) dv/mutants/prove.py

# sby exits with zero only on PASS, and the status file is checked as well so that a crashed or
# undecided run can never pass
FORMAL_TASKS := epoch:prove epoch:cover ecmp:prove ecmp:cover mover:prove mover:cover mover:unbounded mover:acl_prove mover:acl_cover mover:acl_unbounded
FORMAL_LONG_TASKS := mover:cover_3 mover:unbounded_3 mover:acl_cover_3 mover:acl_unbounded_3

formal: FORMAL_JOBS = $(FORMAL_TASKS)
formal-unbounded: FORMAL_JOBS = $(FORMAL_LONG_TASKS)

formal formal-unbounded:
	@mkdir -p build/formal
	@for job in $(FORMAL_JOBS); do \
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
