# ==============================================================================
# mutants.mk
# Mutant runs against the unit and top-level testbenches
# ==============================================================================

SHELL         := /bin/bash
.SHELLFLAGS   := -eu -o pipefail -c

PYTHON        ?= python3
BUILD         ?= build
JOBS          ?= $(shell nproc)
MUTANT_JOBS   ?= $(JOBS)
MUTANT_UNITS  ?=
MUTANT_IDS    ?=
MUTANT_COMMIT ?=

.PHONY: mutants mutants-inputs mutants-record

# The top-level rows run cut copies of the programs and synthetic traces and
# the model unit tests of the work tree, so these are built first
mutants: mutants-inputs
	$(PYTHON) dv/mutants/run.py --build $(BUILD) --jobs $(MUTANT_JOBS) \
	    $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS)) $(if $(MUTANT_IDS),--ids $(MUTANT_IDS)) \
	    $(if $(MUTANT_COMMIT),--commit $(MUTANT_COMMIT))

mutants-inputs:
	$(MAKE) --no-print-directory -f dv/dv.mk BUILD=$(BUILD) JOBS=$(JOBS) \
	    programs synthetic $(BUILD)/dv/model_tests

mutants-record:
	$(PYTHON) dv/mutants/run.py --build $(BUILD) --record
