# Dornoch-DPLL make targets: lint, test, elab (run by CI), model, mutants
include tools/tools.mk

.DEFAULT_GOAL := all
SHELL := /bin/bash
PYTHON ?= python3
RTL_F := rtl/dnd.f
BUILD := build
JOBS ?= $(shell nproc)

# Shipped builds and their top parameters
BUILDS := default nodrift noregen
PARAMS_default :=
PARAMS_nodrift := DRIFT_EN=0
PARAMS_noregen := REGEN_EN=0

UNIT_SUITES := $(patsubst %/tests.txt,%,$(sort $(wildcard dv/unit/*/tests.txt)))
TOP_SUITES := $(patsubst %/tests.txt,%,$(wildcard dv/top/tests.txt))
SUITES ?= $(UNIT_SUITES) $(TOP_SUITES)

VERILATOR_LINT := verilator --lint-only -Wall -Wno-DECLFILENAME --top-module dnd_top
SLANG_LINT := slang --top dnd_top --error-limit=20

.PHONY: all lint test elab model mutants mutants-table model-selftest clean

all: lint test elab

lint:
	@set -e; for build in $(BUILDS); do \
	  case $$build in default) params="";; nodrift) params="$(PARAMS_nodrift)";; noregen) params="$(PARAMS_noregen)";; esac; \
	  echo "lint: $$build (Verilator -Wall)"; \
	  $(VERILATOR_LINT) $${params:+-G$$params} -f $(RTL_F); \
	  echo "lint: $$build (slang)"; \
	  $(SLANG_LINT) $${params:+-G $$params} -f $(RTL_F); \
	done

test: model-selftest
	$(PYTHON) dv/scripts/run_tests.py $(SUITES) --sim="$(SIM_CMD)" \
	  --random-init="$(SIM_RANDOM_INIT)" --param="$(SIM_PARAM)" \
	  --build $(BUILD)/test --jobs $(JOBS)

model-selftest:
	cd dv/model && $(PYTHON) -m pytest -q -p no:cacheprovider .
	cd dv/model && $(PYTHON) check_bandwidth.py
	cd dv/model && $(PYTHON) dnd_float_model.py

elab:
	@set -e; mkdir -p $(BUILD)/elab; for build in $(BUILDS); do \
	  case $$build in default) params="";; nodrift) params="$(PARAMS_nodrift)";; noregen) params="$(PARAMS_noregen)";; esac; \
	  echo "elab: $$build"; \
	  $(ELAB_CMD) $${params:+$(ELAB_PARAM) $$params} -f $(RTL_F); \
	done

model:
	$(MAKE) -C dv/murphi run

mutants:
	$(PYTHON) dv/mutants/run_mutants.py --sim="$(SIM_CMD)" \
	  --random-init="$(SIM_RANDOM_INIT)" --param="$(SIM_PARAM)" \
	  --build-error="$(SIM_BUILD_ERROR_RE)" --build $(BUILD)/mutants --jobs $(JOBS) $(MUTANTS_FLAGS)

clean:
	rm -rf $(BUILD)
