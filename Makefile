# ============================================================================
# Makefile
# Lint, elaboration, tests and synthesis of Arkabutla-BPU
# ============================================================================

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

# Shipped builds: the full design and the small build for proofs
BUILDS       := full proof
PARAMS_full  :=
PARAMS_proof := FTQ_DEPTH=4 RS_DEPTH=4 SNAP_INTERVAL=2

UNITS := akb_ctl akb_pipe akb_l0 akb_btb akb_bfn akb_loop akb_ind akb_ras \
         akb_hist akb_ftq akb_train

LIB_TB_DIR     := $(BUILD)/infra/test-lib
LIB_TB_FLIST   := dv/tb/lib/lib_tb.f
RESET_TB_DIR   := $(BUILD)/reset
RESET_TB_FLIST := dv/tb/reset/reset_tb.f

include tools/flow.mk
include dv/tb/bfn/bfn.mk
include dv/tb/train/train.mk
include dv/tb/hist/hist.mk
include dv/tb/ftq/ftq.mk
include dv/tb/ctl/ctl.mk

.PHONY: all lint test test-dv test-lib test-lib-2state $(addprefix lint-,$(BUILDS)) lint-chk

all: lint elab test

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

# Unit testbenches of the units that have their own, and the reset testbench
UNIT_TESTS := test-bfn test-train test-hist test-ftq test-ctl test-reset

.PHONY: test-units

test: test-lib test-units test-dv

test-units: $(UNIT_TESTS)

test-dv:
	@test -f dv/dv.mk || { echo "test: dv/dv.mk is missing"; exit 1; }
	$(MAKE) -f dv/dv.mk test

test-lib: test-lib-2state test-lib-4state

test-lib-2state:
	@mkdir -p $(LIB_TB_DIR)
	$(VERILATOR) --binary --timing --assert --x-assign unique --x-initial unique \
	    --top-module akb_lib_tb -f $(LIB_TB_FLIST) --Mdir $(LIB_TB_DIR)/obj -o akb_lib_tb \
	    -j $(JOBS) 2>&1 | tee $(LIB_TB_DIR)/build.log
	$(LIB_TB_DIR)/obj/akb_lib_tb +verilator+rand+reset+2 +verilator+seed+1 2>&1 \
	    | tee $(LIB_TB_DIR)/2state.log
