# =============================================================================
# mutants.mk
# Mutant runs against the unit testbenches
# =============================================================================

PYTHON        ?= python3
MUTANT_JOBS   ?= 2
MUTANT_UNITS  ?=
MUTANT_COMMIT ?=

.PHONY: mutants mutants-record

# Rows caught by the top-level test are listed as pending and not run
mutants:
	$(PYTHON) dv/mutants/run.py --jobs $(MUTANT_JOBS) \
	    $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS)) $(if $(MUTANT_COMMIT),--commit $(MUTANT_COMMIT))

mutants-record:
	$(PYTHON) dv/mutants/run.py --record
