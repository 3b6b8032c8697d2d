# Antipolo-LPM checks

BUILDS := default scale16 small min max
NPROC := $(shell nproc)
PYTHON ?= python3
SV_FILES = $(shell find rtl dv/sva -name '*.sv' -o -name '*.svh' 2>/dev/null | sort)

export TMPDIR := /tmp
MAKEFLAGS += --no-print-directory

.PHONY: ci lint test capacity elab model mutants format sv-files
.PHONY: $(BUILDS:%=lint-%) $(BUILDS:%=elab-%) lint-format

# Run the mutants after the tests, so that their baselines reuse the models that the tests built
ci:
	$(MAKE) -j $(NPROC) --output-sync=target lint elab
	$(MAKE) test
	$(MAKE) mutants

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

capacity:
	$(PYTHON) -m pytest -m capacity dv/tests/top/test_top_routes.py

elab: $(BUILDS:%=elab-%)

$(BUILDS:%=elab-%): elab-%:
	@echo "elab: yosys $* build"
	@mkdir -p build/elab
	APL_BUILD=$* yosys -q -l build/elab/$*.log -c syn/elab.tcl
	@echo "elab: $* build clean"

ifneq ($(wildcard dv/murphi/Makefile.inc),)
include dv/murphi/Makefile.inc
else
model:
	@echo "model: dv/murphi/Makefile.inc is missing" >&2
	@exit 1
endif

mutants:
	$(PYTHON) dv/mutants/run.py

format: sv-files
	verible-verilog-format --inplace $(SV_FILES)

sv-files:
	@test -n "$(SV_FILES)" || { echo "no SystemVerilog sources under rtl/ or dv/sva/" >&2; exit 1; }
