# Updraft-KVS build and test targets

SHELL := /bin/bash
PYTHON ?= python3
BUILDS := full noput noido onetable
UNITS := rx ctx val lock wr rd txq rxq tx csr
LINT_WAIVERS := rtl/lint/verilator.vlt
PYTEST := $(PYTHON) -m pytest -p no:cacheprovider
export PYTHONPATH := $(CURDIR)/dv:$(PYTHONPATH)

.PHONY: ci lint lint-verilator lint-slang test test-unit test-top tables elab model formal synth pnr clean

# Run what CI runs
ci: lint elab test coverage formal mutants

# Lint every shipped build
lint: lint-verilator lint-slang

lint-verilator:
	@for build in $(BUILDS); do \
	  echo "lint: verilator, build $$build"; \
	  verilator --lint-only -Wall --top-module ukv_top $(LINT_WAIVERS) -f rtl/build_$$build.f || exit 1; \
	done

# Width casts stay explicit where a parameter decides whether they change the
# width, so slang's useless-cast warning is off
SLANG_WAIVERS := -Wno-useless-cast

lint-slang:
	@for build in $(BUILDS); do \
	  echo "lint: slang, build $$build"; \
	  slang --top ukv_top -Wextra $(SLANG_WAIVERS) --error-limit=20 -f rtl/build_$$build.f || exit 1; \
	done

# Check the generated tables, then run unit and top-level tests
tables:
	$(PYTHON) scripts/gen_tables.py --check

test: tables
	$(PYTEST) -q -rxXf dv/unit dv/top

test-unit: tables
	$(PYTEST) -q -rxXf dv/unit

test-top: tables
	$(PYTEST) -q -rxXf dv/top

# Protocol models, outside CI
include model/model.mk

# Bounded ordering check and cover of the transmit queue, depth in formal/txq/txq.sby
formal:
	sby -f -d build/formal/txq/bmc formal/txq/txq.sby bmc
	sby -f -d build/formal/txq/cover formal/txq/txq.sby cover

clean:
	rm -rf build

# Coverage and mutants
include mk/verify.mk

# Synthesis, layout and equivalence steps
include tools/flow.mk
