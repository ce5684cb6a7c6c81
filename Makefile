# ==============================================================================
# Makefile
# Lint, elaboration, tests and synthesis of Arkabutla-BPU
# ==============================================================================

SHELL       := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all

BUILD       := build
TOP         := akb_top
FLIST       := rtl/akb.f
MACRO_FLIST := rtl/akb_macros.f
CHK_FLIST   := rtl/akb_chk.f
MACRO_FILES := $(shell sed -e 's|//.*||' $(MACRO_FLIST))
JOBS        ?= $(shell nproc)

VERILATOR ?= verilator
SLANG     ?= slang

# Compiler cache for the simulator builds, so that a rebuild after a small
# change compiles only the split files that differ
OBJCACHE ?= $(if $(shell command -v ccache),ccache)
export OBJCACHE
CCACHE_DIR ?= $(abspath $(BUILD))/ccache
CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_DIR CCACHE_BASEDIR

# Shipped builds: the full design and the small build for proofs
BUILDS       := full proof
PARAMS_full  :=
PARAMS_proof := FTQ_DEPTH=4 RS_DEPTH=4 SNAP_INTERVAL=2

UNITS := akb_ctl akb_pipe akb_l0 akb_btb akb_bfn akb_sc akb_loop akb_ind akb_ras \
         akb_hist akb_ftq akb_train

LIB_TB_DIR     := $(BUILD)/infra/test-lib
LIB_TB_FLIST   := dv/tb/lib/lib_tb.f
RESET_TB_DIR   := $(BUILD)/reset
RESET_TB_FLIST := dv/tb/reset/reset_tb.f

# Every simulator build carries coverage, so the test runs give the coverage
# data. COV_VFLAGS= builds without it. The counters that line coverage puts
# in combinational blocks make Verilator report a loop through the retire
# decision of akb_ftq that the plain build does not have, so that warning is
# off in coverage builds.
COV_VFLAGS ?= --coverage-line --coverage-user -Wno-UNOPTFLAT
COV_DIR    := $(BUILD)/coverage
COV_DATA   := $(COV_DIR)/data
COV_STAMP  := $(COV_DIR)/tests.done
cov_arg     = $(if $(COV_VFLAGS),+verilator+coverage+file+$(COV_DATA)/$(1).dat)

include tools/flow.mk
include tools/pnr.mk
include dv/tb/unit.mk
include dv/tb/bfn/bfn.mk
include dv/tb/train/train.mk
include dv/tb/hist/hist.mk
include dv/tb/ftq/ftq.mk
include dv/tb/ctl/ctl.mk
include dv/tb/sc/sc.mk

.PHONY: all ci lint test test-dv test-lib test-lib-2state $(addprefix lint-,$(BUILDS)) lint-chk \
        coverage formal mutants

all: lint elab test

# The command of continuous integration
ci: lint elab test coverage formal mutants

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------

LINT_DIR := $(BUILD)/lint

lint: $(addprefix lint-,$(BUILDS)) lint-chk

$(addprefix lint-,$(BUILDS)): lint-%:
	@mkdir -p $(LINT_DIR)
	@echo "lint: $* build"
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) $(addprefix -G,$(PARAMS_$*)) \
	    lint/waivers.vlt -f $(MACRO_FLIST) -f $(FLIST) 2>&1 | tee $(LINT_DIR)/verilator-$*.log
	$(SLANG) --top $(TOP) $(addprefix -G,$(PARAMS_$*)) -Wextra -Werror -f lint/slang.f \
	    -f $(MACRO_FLIST) -f $(FLIST) 2>&1 | tee $(LINT_DIR)/slang-$*.log

# Checkers and binds are read with the design they watch
lint-chk:
	@mkdir -p $(LINT_DIR)
	@echo "lint: checkers"
	$(SLANG) --top $(TOP) -Wextra -Werror -f lint/slang.f \
	    -f $(MACRO_FLIST) -f $(FLIST) -f $(CHK_FLIST) 2>&1 | tee $(LINT_DIR)/slang-chk.log

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

# Unit testbenches of the units that have their own, the reset testbench and
# the register map check, longest first
UNIT_TESTS := test-hist test-train test-bfn test-sc test-ftq test-ctl test-reset test-regs

.PHONY: test-units test-dv-prep

# Builds, traces and unit runs go in parallel first, the top-level build and
# the history testbench, which take longest, at the front. The top-level runs
# follow alone, because each has a wall-clock limit. The stamp marks coverage
# data from a finished run, passed or not.
test:
	@rm -f $(COV_STAMP)
	@status=0; \
	    $(MAKE) -j $(JOBS) --output-sync=target test-dv-prep test-units test-lib || status=$$?; \
	    $(MAKE) test-dv || status=$$?; \
	    mkdir -p $(COV_DIR); touch $(COV_STAMP); exit $$status

test-units: $(UNIT_TESTS)

$(UNIT_TESTS) test-lib-2state: | $(COV_DATA)/units

$(COV_DATA)/units:
	mkdir -p $(addprefix $(COV_DATA)/,lib bfn sc train hist ftq ctl) $@

test-dv-prep:
	@test -f dv/dv.mk || { echo "test: dv/dv.mk is missing"; exit 1; }
	$(MAKE) -f dv/dv.mk -j $(JOBS) --output-sync=target sim programs synthetic

test-dv:
	@test -f dv/dv.mk || { echo "test: dv/dv.mk is missing"; exit 1; }
	$(MAKE) -f dv/dv.mk test DV_COV_DIR=$(COV_DATA)/dv

test-lib: test-lib-2state test-lib-4state

# C header and Verilog include against the interface register table
.PHONY: test-regs
test-regs:
	python3 dv/scripts/check_regs.py --doc doc/interface.rst --header sw/include/akb_regs.h \
	    --include rtl/include/akb_regs.vh

test-lib-2state:
	@mkdir -p $(LIB_TB_DIR)
	$(VERILATOR) --binary --timing --assert --x-assign unique --x-initial unique $(COV_VFLAGS) \
	    --top-module akb_lib_tb -f $(LIB_TB_FLIST) --Mdir $(LIB_TB_DIR)/obj -o akb_lib_tb \
	    $(call unit_vflags,-O0) 2>&1 | tee $(LIB_TB_DIR)/build.log
	$(LIB_TB_DIR)/obj/akb_lib_tb +verilator+rand+reset+2 +verilator+seed+1 $(call cov_arg,lib/2state) 2>&1 \
	    | tee $(LIB_TB_DIR)/2state.log

# ----------------------------------------------------------------------------
# Coverage
# ----------------------------------------------------------------------------

COV_SOURCES := rtl dv/harness dv/model dv/tb dv/tests dv/scripts dv/dv.mk dv/programs.mk

# Data of a finished `make test` newer than every source is used as it is.
# Otherwise the tests run first, and their own result is left to `make test`.
coverage:
	@if [ -f $(COV_STAMP) ] && [ -z "$$(find $(COV_SOURCES) -newer $(COV_STAMP) -type f | head -1)" ]; \
	then echo "coverage: data of the last make test"; \
	else $(MAKE) test || echo "coverage: make test failed, the figures cover what ran"; fi
	python3 dv/coverage/coverage.py --data $(COV_DATA) --exclusions dv/coverage/exclusions.txt \
	    --plan doc/verification.rst --out $(COV_DIR) --expect "lib dv bfn sc train hist ftq ctl"

# ----------------------------------------------------------------------------
# Proofs and mutants
# ----------------------------------------------------------------------------

FORMAL_MK  := dv/formal/formal.mk
MUTANTS_MK := dv/mutants/mutants.mk

formal:
	@test -f $(FORMAL_MK) || { echo "formal: $(FORMAL_MK) is missing"; exit 1; }
	$(MAKE) -f $(FORMAL_MK) formal BUILD=$(BUILD) JOBS=$(JOBS) FORMAL_DIR=$(BUILD)/formal FORMAL_JOBS=$(JOBS)

mutants:
	@test -f $(MUTANTS_MK) || { echo "mutants: $(MUTANTS_MK) is missing"; exit 1; }
	$(MAKE) -f $(MUTANTS_MK) mutants BUILD=$(BUILD) JOBS=$(JOBS)
