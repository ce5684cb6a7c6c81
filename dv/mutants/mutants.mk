# =============================================================================
# mutants.mk
# Mutant runs against the unit testbenches
# =============================================================================

PYTHON        ?= python3
MUTANT_JOBS   ?= 2
MUTANT_UNITS  ?=
MUTANT_COMMIT ?=

.PHONY: mutants mutants-record mutants-eqy

# Rows caught by the top-level test are listed as pending and not run
mutants:
	$(PYTHON) dv/mutants/run.py --jobs $(MUTANT_JOBS) \
	    $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS)) $(if $(MUTANT_COMMIT),--commit $(MUTANT_COMMIT))

mutants-record:
	$(PYTHON) dv/mutants/run.py --record

# Equivalence of a survivor against its original module
EQY_OUT := build/mutants-eqy

mutants-eqy:
	@mkdir -p $(EQY_OUT)/M10
	$(PYTHON) dv/mutants/apply_row.py M10 $(EQY_OUT)/M10/akb_ftq_retire.v
	eqy -f -d $(EQY_OUT)/M10/eqy dv/mutants/eqy/m10.eqy
