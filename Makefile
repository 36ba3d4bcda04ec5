# Sylvite-LSR build targets

SHELL := /bin/bash
TOP := slr_top
RTL_F := rtl/slr.f
BUILD := build

.PHONY: all lint elab test formal model mutants clean synth gate pnr

all: lint test elab

# Verilator -Wall and slang on the shipped build
lint:
	@echo "lint: verilator -Wall"
	verilator --lint-only -Wall rtl/lint.vlt -F $(RTL_F) --top-module $(TOP)
	@echo "lint: slang"
	slang -F $(RTL_F) --top $(TOP) -Wextra -Werror --error-limit 50
	@echo "lint passed"

# Yosys reads the whole design and checks for latches, loops and drivers
elab:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/elab.log -s syn/elab.ys
	@echo "elab passed"

# ASAP7 synthesis of every unit in the layout flow, then OpenSTA at 450 MHz on the linked netlist
SYNTH_JOBS ?= 3
synth:
	SYNTH_JOBS=$(SYNTH_JOBS) bash syn/run_synth.sh

# unit netlists in Icarus with the ASAP7 cell models, replaying their RTL unit tests
gate:
	bash dv/gate/run_gate.sh

# layout of every entry of syn/pnr/layouts.txt, two at a time, with its timing, area, DRC and power
pnr:
	bash syn/pnr/run_pnr.sh

# self-checking unit and top-level tests
test:
	bash dv/run_tests.sh

# Every testbench built once with line, branch and cover-point counters, every test run, then
# the report of each unit against 90%. The target fails on a failing test, a missing counter
# file, a line the report cannot parse, a cover point never hit or a unit figure below 90%.
# The model tests import NumPy and SciPy, so they are installed first, as in CI.
.PHONY: coverage
coverage:
	@echo "coverage: installing Python packages"
	python3 -m pip install --quiet numpy scipy
	@start=$$(date +%s); echo "coverage: started $$(date -u +%H:%M:%S) UTC, JOBS=$${JOBS:-$$(nproc)}"; \
	  COVERAGE=1 SIM_OUT=$(BUILD)/cov bash dv/run_tests.sh; tests=$$?; \
	  echo "coverage: tests done after $$(( $$(date +%s) - start )) s"; \
	  python3 scripts/coverage.py --out $(BUILD)/cov --tests "$(TESTS)"; report=$$?; \
	  echo "coverage: wall time $$(( $$(date +%s) - start )) s"; \
	  if [ $$tests -ne 0 ] || [ $$report -ne 0 ]; then \
	    echo "coverage FAILED (tests $$tests, report $$report)"; exit 1; fi

# SymbiYosys proofs at small sizes
formal:
	bash dv/formal/run_formal.sh

# Murphi models of the texel cache protocol, outside CI
model:
	bash model/run_models.sh

clean:
	rm -rf $(BUILD)

# deliberate RTL faults of dv/mutants.tsv, each on a copy of the tree
mutants:
	python3 scripts/mutants.py run

# zero underruns over 64 slices per eye on full panels, outside CI
.PHONY: target1
target1:
	TEST_LIST=dv/long_tests.list TESTS=top_target1 TEST_TIMEOUT=7200 SIM_OUT=$(BUILD)/long \
	  bash dv/run_tests.sh

# target 1 with the base layer of each eye in mesh mode, outside CI
.PHONY: target1_mesh
target1_mesh:
	TEST_LIST=dv/long_tests.list TESTS=top_target1_mesh TEST_TIMEOUT=7200 SIM_OUT=$(BUILD)/long \
	  bash dv/run_tests.sh
