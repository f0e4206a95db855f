# Updraft-KVS build and test targets

SHELL := /bin/bash
PYTHON ?= python3
BUILDS := full noput noido onetable
UNITS := rx ctx val lock wr rd txq rxq tx cache csr
LINT_WAIVERS := rtl/lint/verilator.vlt
PYTEST := $(PYTHON) -m pytest -p no:cacheprovider
export PYTHONPATH := $(CURDIR)/dv:$(PYTHONPATH)

# Parallel jobs of the test, coverage, formal and mutant targets
JOBS ?= $(shell nproc)

# Tests of make test and CI; the long target measurements run in make targets
TEST_MARKS := not long

.PHONY: ci ci-checks lint lint-verilator lint-slang lint-format test test-unit test-top targets tables elab model formal formal-faults synth \
  pnr clean

# Run what CI runs; the coverage run is the test run, and fails on a failed test as well.
# The proofs, lint and the build checks run beside the coverage run, because each is one
# process for seconds to minutes, and each target prints its output when it ends. The
# mutant run starts beside them too, but takes a core only when one is idle, so it fills
# the tail of the coverage run and of the longest proof without slowing them.
ci: tables
	$(MAKE) --no-print-directory -j 5 --output-sync=target MUTANT_BESIDE=yes ci-checks mutants

ci-checks: coverage formal lint elab

# Lint every shipped build and check the layout of every RTL source
lint: lint-verilator lint-slang lint-format

lint-verilator:
	@for build in $(BUILDS); do \
	  echo "lint: verilator, build $$build"; \
	  verilator --lint-only -Wall --top-module ukv_top $(LINT_WAIVERS) -f rtl/build_$$build.f || exit 1; \
	done

# Width casts stay explicit where a parameter decides whether they change the
# width, so slang's useless-cast warning is off
SLANG_WAIVERS := -Wno-useless-cast

# Slang exits 0 on warnings, so every warning that is not waived is made an error
lint-slang:
	@for build in $(BUILDS); do \
	  echo "lint: slang, build $$build"; \
	  slang --top ukv_top -Wextra $(SLANG_WAIVERS) -Werror --error-limit=20 -f rtl/build_$$build.f || exit 1; \
	done

# Every RTL source must be laid out as the Verible formatter writes it
RTL_SOURCES := $(sort $(wildcard rtl/*.sv rtl/*/*.sv rtl/*/*/*.sv))

lint-format:
	@echo "lint: verible format, $(words $(RTL_SOURCES)) files"
	@bad=0; for file in $(RTL_SOURCES); do \
	  verible-verilog-format --verify $$file > /dev/null || { echo "lint: $$file is not formatted"; bad=1; }; \
	done; exit $$bad

# Check the generated tables, then run unit and top-level tests
tables:
	$(PYTHON) scripts/gen_tables.py --check

test: tables
	$(PYTEST) -q -rxXf -n $(JOBS) -m "$(TEST_MARKS)" dv/unit dv/top

test-unit: tables
	$(PYTEST) -q -rxXf -n $(JOBS) -m "$(TEST_MARKS)" dv/unit

test-top: tables
	$(PYTEST) -q -rxXf -n $(JOBS) -m "$(TEST_MARKS)" dv/top

# Run the long target measurements, the contention over seeds and the intake
# measurement, outside CI
targets: tables
	$(PYTEST) -q -rxXf -n $(JOBS) -m long dv/top
	UKV_TARGETS=1 $(PYTEST) -q -rxXf dv/top/test_targets.py

# Protocol models, outside CI
include model/model.mk

# Formal proofs and covers, each with its engine and depth in its .sby file, the longest
# first, so that the share proof (about seven minutes) does not start last
FORMAL_RUNS := ctx/ctx_share:prove cache/cache:bmc lock/lock:bmc txq/txq:bmc txq/txq_flow:progress txq/txq_flow:cover \
  lock/lock:cover txq/txq_flow:delivery ctx/ctx_share:cover rd/rd_tags:prove rd/rd_tags:cover txq/txq:cover \
  ctx/ctx_free:prove ctx/ctx_free:cover ctx/ctx_decide:prove ctx/ctx_decide:cover cache/cache:cover

FORMAL_JOBS ?= $(JOBS)

formal:
	@printf '%s\n' $(FORMAL_RUNS) | xargs -n 1 -P $(FORMAL_JOBS) bash scripts/formal_run.sh

# Plant each fault of formal/faults.csv in a copy of the tree and expect its proof to fail
formal-faults:
	$(PYTHON) scripts/formal_faults.py

clean:
	rm -rf build

# Coverage and mutants
include mk/verify.mk

# Synthesis, layout and equivalence steps
include tools/flow.mk
