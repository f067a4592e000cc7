# Dornoch-DPLL and egress scheduler make targets: lint, test, elab, coverage, formal, mutants
# (run by CI), model, synth, pnr
include tools/tools.mk

.DEFAULT_GOAL := all
SHELL := /bin/bash
PYTHON ?= python3
RTL_F := rtl/dnd.f
BUILD := build
JOBS ?= $(shell nproc)

# Checked builds and their top parameters (the first three ship)
SHIPPED_BUILDS := default nodrift noregen
BUILDS := $(SHIPPED_BUILDS) twoport
PARAMS_default :=
PARAMS_nodrift := DRIFT_EN=0
PARAMS_noregen := REGEN_EN=0
PARAMS_twoport := NUM_PORTS=2

# Egress scheduler: one shipped build and the narrowed build of the proofs, both linted and
# elaborated. Its register files are macros, so lint reads their simulation models too.
EGRESS_F := rtl/egress/dnd_egress.f
EGRESS_MODELS := dv/models/fakeregfile_64x64.sv dv/models/fakeregfile_128x64.sv
EGRESS_BUILDS := egress egress_narrow
# Synthesis takes the register files from the platform's libraries as macros
EGRESS_MACRO_CELLS := fakeregfile_64x64 fakeregfile_128x64
PARAMS_egress :=
PARAMS_egress_narrow := NUM_PORTS=2 NUM_VCS=2 LIST_DEPTH=4

UNIT_SUITES := $(patsubst %/tests.txt,%,$(sort $(wildcard dv/unit/*/tests.txt)))
TOP_SUITES := $(patsubst %/tests.txt,%,$(wildcard dv/top/tests.txt))
EGRESS_SUITES := $(patsubst %/tests.txt,%,$(sort $(wildcard dv/egress/*/tests.txt)))
# The top-level suite goes first, because its longest runs set the wall time
SUITES ?= $(TOP_SUITES) $(EGRESS_SUITES) $(UNIT_SUITES)

# Builds of make synth: the shipped builds of Dornoch-DPLL and the egress scheduler
SYNTH_BUILDS ?= $(SHIPPED_BUILDS) egress

VERILATOR_LINT := verilator --lint-only -Wall -Wno-DECLFILENAME --top-module dnd_top
SLANG_LINT := slang --top dnd_top --error-limit=20
VERILATOR_LINT_EGRESS := verilator --lint-only -Wall -Wno-DECLFILENAME --top-module dnd_egress_top
SLANG_LINT_EGRESS := slang --top dnd_egress_top --error-limit=20

# Verilator build of a testbench for make coverage, one binary per suite and parameter set.
# The unit testbenches drive some interface fields from more than one process, and the link
# models of the top level wait for delays computed at run time, so MULTIDRIVEN and ZERODLY
# are off here. make lint still checks the RTL. Generated functions are split at 1,000
# statements, because gcc took 161 s at -Os on the unsplit clocked logic of the top level,
# one function of about 10,000 lines.
VERILATOR_BIN := verilator --binary --timing --assert --x-initial unique -j 2 \
  --output-split 5000 --output-split-cfuncs 1000 \
  -Wno-lint -Wno-style -Wno-MULTIDRIVEN -Wno-ZERODLY
VERILATOR_SIM := $(VERILATOR_BIN) --coverage-line --coverage-user
COVERAGE_SUITES ?= $(UNIT_SUITES)
# The egress suites, each from its coverage_tests.txt where it has one. The system suite
# is left out: it builds all of Dornoch-DPLL besides the egress RTL that the top-level
# suite already runs.
EGRESS_COVERAGE_SUITES ?= $(filter-out dv/egress/egress_system,$(EGRESS_SUITES))

# The generated file that holds a testbench's test program is compiled without optimisation.
# For the top level it is 10 MB of C++ and the longest compile of make coverage.
VERILATOR_LARGE_OPT ?= -O0

# The top-level list under Verilator without coverage (outside CI), less its three longest
# runs, which Verilator would take hours to most of a day on (doc/known_issues.txt)
VERILATOR_SKIP ?= holdover accept_clean accept_stress
VERILATOR_TIMEOUT ?= 28800

.PHONY: all lint format-check test test-verilator elab coverage coverage-egress model mutants mutants-table model-selftest synth formal clean

all: lint test elab

# Every RTL file must read as the formatter writes it
RTL_SOURCES := $(shell cat $(RTL_F) $(EGRESS_F) | sort -u)

lint: format-check
	@set -e; for build in $(BUILDS); do \
	  case $$build in default) params="";; nodrift) params="$(PARAMS_nodrift)";; noregen) params="$(PARAMS_noregen)";; twoport) params="$(PARAMS_twoport)";; esac; \
	  echo "lint: $$build (Verilator -Wall)"; \
	  $(VERILATOR_LINT) $${params:+-G$$params} -f $(RTL_F); \
	  echo "lint: $$build (slang)"; \
	  $(SLANG_LINT) $${params:+-G $$params} -f $(RTL_F); \
	done
	@set -e; for build in $(EGRESS_BUILDS); do \
	  case $$build in egress) params="$(PARAMS_egress)";; egress_narrow) params="$(PARAMS_egress_narrow)";; esac; \
	  echo "lint: $$build (Verilator -Wall)"; \
	  $(VERILATOR_LINT_EGRESS) $$(for p in $$params; do echo -G$$p; done) -f $(EGRESS_F) $(EGRESS_MODELS); \
	  echo "lint: $$build (slang)"; \
	  $(SLANG_LINT_EGRESS) $$(for p in $$params; do echo -G $$p; done) -f $(EGRESS_F) $(EGRESS_MODELS); \
	done

format-check:
	@status=0; for file in $(RTL_SOURCES); do \
	  verible-verilog-format --verify $$file > /dev/null 2>&1 \
	    || { echo "format: $$file differs from verible-verilog-format"; status=1; }; \
	done; exit $$status

test: model-selftest
	$(PYTHON) dv/scripts/run_tests.py $(SUITES) --sim="$(SIM_CMD)" \
	  --random-init="$(SIM_RANDOM_INIT)" --param="$(SIM_PARAM)" \
	  --build $(BUILD)/test --jobs $(JOBS)

test-verilator:
	$(PYTHON) dv/scripts/run_tests.py $(TOP_SUITES) --verilator="$(VERILATOR_BIN)" \
	  --large-opt=$(VERILATOR_LARGE_OPT) --skip $(VERILATOR_SKIP) \
	  --build $(BUILD)/test-verilator --jobs $(JOBS) --timeout $(VERILATOR_TIMEOUT)

model-selftest:
	cd dv/model && $(PYTHON) -m pytest -q -p no:cacheprovider .
	cd dv/model && $(PYTHON) check_bandwidth.py
	cd dv/model && $(PYTHON) dnd_float_model.py
	cd dv/model && $(PYTHON) check_failover.py

elab:
	@set -e; mkdir -p $(BUILD)/elab; for build in $(BUILDS); do \
	  case $$build in default) params="";; nodrift) params="$(PARAMS_nodrift)";; noregen) params="$(PARAMS_noregen)";; twoport) params="$(PARAMS_twoport)";; esac; \
	  echo "elab: $$build"; \
	  $(ELAB_CMD) $${params:+$(ELAB_PARAM) $$params} -f $(RTL_F); \
	done
	@set -e; for build in $(EGRESS_BUILDS); do \
	  case $$build in egress) params="$(PARAMS_egress)";; egress_narrow) params="$(PARAMS_egress_narrow)";; esac; \
	  echo "elab: $$build"; \
	  $(ELAB_EGRESS_CMD) $$(for p in $$params; do echo $(ELAB_PARAM) $$p; done) -f $(EGRESS_F); \
	done

# Egress part of make coverage, with its own data, RTL figure, waivers and cover points
EGRESS_COVERAGE_RUN = $(PYTHON) dv/scripts/run_tests.py $(EGRESS_COVERAGE_SUITES) \
  --list coverage_tests.txt tests.txt --verilator="$(VERILATOR_SIM)" \
  --large-opt=$(VERILATOR_LARGE_OPT) --coverage $(BUILD)/coverage/egress \
  --build $(BUILD)/coverage/egress_runs --jobs $(JOBS)
EGRESS_COVERAGE_CHECK = $(PYTHON) dv/scripts/coverage.py $(BUILD)/coverage/egress \
  --files $(EGRESS_F) --waivers dv/egress/coverage_waivers.txt \
  --plan dv/egress/test_plan.rst --report $(BUILD)/coverage/egress_report.txt

# Runs every listed test under Verilator, then checks the merged RTL coverage and the cover
# points of each block. The reports are written even when a test fails.
coverage:
	@rm -rf $(BUILD)/coverage/data $(BUILD)/coverage/egress; mkdir -p $(BUILD)/coverage; status=0; \
	$(PYTHON) dv/scripts/run_tests.py $(TOP_SUITES) --list coverage_tests.txt \
	  --verilator="$(VERILATOR_SIM)" --large-opt=$(VERILATOR_LARGE_OPT) \
	  --coverage $(BUILD)/coverage/data --build $(BUILD)/coverage --jobs $(JOBS) \
	  > $(BUILD)/coverage/top.txt 2>&1 & top=$$!; \
	$(EGRESS_COVERAGE_RUN) > $(BUILD)/coverage/egress.txt 2>&1 & egress=$$!; \
	$(PYTHON) dv/scripts/run_tests.py $(COVERAGE_SUITES) --verilator="$(VERILATOR_SIM)" \
	  --large-opt=$(VERILATOR_LARGE_OPT) --coverage $(BUILD)/coverage/data \
	  --build $(BUILD)/coverage --jobs $(JOBS) || status=1; \
	wait $$top || status=1; cat $(BUILD)/coverage/top.txt; \
	wait $$egress || status=1; cat $(BUILD)/coverage/egress.txt; \
	$(PYTHON) dv/scripts/coverage.py $(BUILD)/coverage/data \
	  --report $(BUILD)/coverage/report.txt || status=1; \
	$(EGRESS_COVERAGE_CHECK) || status=1; \
	exit $$status

# The egress part of make coverage alone
coverage-egress:
	@rm -rf $(BUILD)/coverage/egress; mkdir -p $(BUILD)/coverage; status=0; \
	$(EGRESS_COVERAGE_RUN) || status=1; \
	$(EGRESS_COVERAGE_CHECK) || status=1; \
	exit $$status

model:
	$(MAKE) -C dv/murphi run

mutants:
	$(PYTHON) dv/mutants/run_mutants.py --sim="$(SIM_CMD)" \
	  --random-init="$(SIM_RANDOM_INIT)" --param="$(SIM_PARAM)" \
	  --build-error="$(SIM_BUILD_ERROR_RE)" --build $(BUILD)/mutants --jobs $(JOBS) $(MUTANTS_FLAGS)

synth:
	@set -eo pipefail; for build in $(SYNTH_BUILDS); do \
	  case $$build in \
	    default) design="dnd_top $(RTL_F) syn/dnd.sdc"; extra="";; \
	    nodrift) design="dnd_top $(RTL_F) syn/dnd.sdc"; extra="$(PARAMS_nodrift)";; \
	    noregen) design="dnd_top $(RTL_F) syn/dnd.sdc"; extra="$(PARAMS_noregen)";; \
	    egress) design="dnd_egress_top $(EGRESS_F) syn/dnd_egress.sdc"; \
	      extra="$(PARAMS_egress) $(EGRESS_MACRO_CELLS)";; \
	    *) echo "synth: unknown build $$build"; exit 1;; \
	  esac; \
	  echo "synth: $$build"; mkdir -p $(BUILD)/synth/$$build; \
	  $(SYN_CMD) $$design $(BUILD)/synth/$$build $(SYN_LIB_DIR) $(SYN_THREADS) rst_n $$extra \
	    > $(BUILD)/synth/$$build/synth.log 2>&1 || { tail -20 $(BUILD)/synth/$$build/synth.log; exit 1; }; \
	done
	@set -o pipefail; status=0; for build in $(SYNTH_BUILDS); do \
	  case $$build in egress) top=dnd_egress_top;; *) top=dnd_top;; esac; \
	  $(PYTHON) syn/synth_report.py $(BUILD)/synth/$$build --top $$top \
	    | tee $(BUILD)/synth/$$build/summary.txt || status=1; \
	done; exit $$status

# Every formal/<job>/<job>.sby, proof and covers; fails on any job not proved or cover unreached
FORMAL_JOBS ?= 2

formal:
	$(PYTHON) formal/run_formal.py --build $(BUILD)/formal --jobs $(FORMAL_JOBS)

clean:
	rm -rf $(BUILD)

# Layout of the unit harnesses on ASAP7 (outside CI)
include pnr/pnr.mk
