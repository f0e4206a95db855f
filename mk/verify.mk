# Coverage and mutant targets

PYTHON ?= python3
JOBS ?= $(shell nproc)
TEST_MARKS ?= not long

# Units whose mutant rows are run; a unit joins once its own tests pass
MUTANT_UNITS ?= rx ctx val lock wr rd txq rxq tx csr cache
MUTANT_JOBS ?= $(JOBS)
MUTANT_TIMEOUT ?= 1200
MUTANT_ONLY ?=
# Set to yes when the run shares the machine with other jobs, so that each row starts only on an idle core
MUTANT_BESIDE ?=

# Tests measured for coverage
COVERAGE_TESTS ?= dv/unit dv/top
COVERAGE_JOBS ?= $(JOBS)

# Seed regression, outside CI: SEEDS runs from SEED_START, or the named CASES (or all)
SEEDS ?= 10
SEED_START ?= 1
REGRESS_JOBS ?=
REGRESS_BUILD ?= yes
CASES ?=
SET ?=

.PHONY: mutants mutants-draw mutants-check coverage coverage-report coverage-check coverage-times regress

# Add rows for units that have fewer than their share of the table
mutants-draw:
	$(PYTHON) scripts/mutants.py draw

# Confirm each row's old text is still in the RTL
mutants-check:
	$(PYTHON) scripts/mutants.py check

# Apply each row to its own copy of the tree and run its test there
mutants:
	$(PYTHON) scripts/mutants.py run --units "$(MUTANT_UNITS)" --only "$(MUTANT_ONLY)" \
	  --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) $(if $(filter yes,$(MUTANT_BESIDE)),--beside)

# Build the tests with line coverage, run them and report per unit
coverage:
	$(PYTHON) scripts/coverage.py --jobs $(COVERAGE_JOBS) --marks "$(TEST_MARKS)" $(COVERAGE_TESTS)

# Report the last coverage run again without running the tests
coverage-report:
	$(PYTHON) scripts/coverage.py --report-only --missed 20

# Keep the test times of the last coverage run, from which parallel runs start the longest tests first
coverage-times:
	$(PYTHON) scripts/coverage.py --save-times

# Place each coverage exclusion on its statement, without running the tests
coverage-check:
	$(PYTHON) scripts/coverage.py --check-exclusions

# Run the mixed-traffic scenarios (single requests, conditional requests, batches) on many seeds with one build
regress:
	$(PYTHON) dv/top/regress.py --seeds $(SEEDS) --seed-start $(SEED_START) $(if $(REGRESS_JOBS),--jobs $(REGRESS_JOBS)) \
	  $(if $(filter no,$(REGRESS_BUILD)),--no-build) $(if $(CASES),--cases $(CASES)) $(foreach item,$(SET),--set '$(item)')
