# ==============================================================================
# hist.mk
# History unit testbench
# ==============================================================================

include dv/tb/unit.mk

HIST_TB_DIR := dv/tb/hist
HIST_OUT    := $(BUILD)/hist
HIST_CYCLES := 100000

# Runs as size:seed:harts. One hart owns the whole FTQ, two harts own a half
# each and run side by side.
HIST_SIZES  := full proof
HIST_RUNS   := full:1:1 full:2:1 full:3:2 full:6:2 proof:4:1 proof:5:2

HIST_PARAMS_full  := 48 36 8
HIST_PARAMS_proof := 4 4 2

HIST_RTL := $(shell cat rtl/flist/akb_hist.f)
HIST_CHK := rtl/chk/akb_hist_chk.sv rtl/chk/akb_hist_bind.sv
HIST_SRC := $(HIST_TB_DIR)/hist_tb.cpp $(HIST_TB_DIR)/hist_model.h $(HIST_TB_DIR)/hist.vlt

HIST_VFLAGS := --cc --exe --build $(call unit_vflags,-O1,split) --assert $(COV_VFLAGS) --x-assign unique --x-initial unique \
               -Irtl/include --top-module akb_hist

hist_word = $(word $(2),$(HIST_PARAMS_$(1)))

# -----------------------------------------------------------------------------
# Build, one model per size
# -----------------------------------------------------------------------------

$(HIST_OUT)/%/Vakb_hist: $(HIST_SRC) $(HIST_RTL) $(HIST_CHK) rtl/include/akb_defs.vh \
                         rtl/include/akb_hash.vh
	@mkdir -p $(@D)
	$(VERILATOR) $(HIST_VFLAGS) -Mdir $(@D) -o Vakb_hist \
	  -GFTQ_DEPTH=$(call hist_word,$*,1) -GRS_DEPTH=$(call hist_word,$*,2) \
	  -GSNAP_INTERVAL=$(call hist_word,$*,3) \
	  -CFLAGS "-std=c++17 -I$(abspath $(HIST_TB_DIR)) -DTB_FTQ_DEPTH=$(call hist_word,$*,1) \
	           -DTB_RS_DEPTH=$(call hist_word,$*,2) -DTB_SNAP_INTERVAL=$(call hist_word,$*,3)" \
	  $(HIST_TB_DIR)/hist.vlt $(HIST_RTL) $(HIST_CHK) $(abspath $(HIST_TB_DIR)/hist_tb.cpp) > $(@D)/build.log 2>&1 || \
	  { tail -40 $(@D)/build.log; exit 1; }

# -----------------------------------------------------------------------------
# Run every seed from a random start state
# -----------------------------------------------------------------------------

# Each run is a target of its own, so that the runs share the job slots of
# the calling make. A run of the full size takes minutes, and one after
# another they held up the top-level tests.
hist_run_target = hist-run-$(subst :,-,$(1))
HIST_RUN_TARGETS := $(foreach run,$(HIST_RUNS),$(call hist_run_target,$(run)))

.PHONY: test-hist $(HIST_RUN_TARGETS)

$(HIST_RUN_TARGETS): hist-run-%:
	@run=$*; size=$${run%%-*}; rest=$${run#*-}; seed=$${rest%%-*}; harts=$${rest#*-}; \
	log=$(HIST_OUT)/$$size/seed$$seed.log; status=$(HIST_OUT)/$$size/seed$$seed.status; \
	rm -f $$status; \
	if $(HIST_OUT)/$$size/Vakb_hist +seed=$$seed +harts=$$harts +cycles=$(HIST_CYCLES) \
	     +verilator+rand+reset+2 +verilator+seed+$$seed \
	     $(call cov_arg,hist/$$size-seed$$seed) > $$log 2>&1 && \
	   grep -q ': 1 passed, 0 failed' $$log; then \
	  echo passed > $$status; \
	else \
	  echo failed > $$status; \
	fi

test-hist: $(foreach size,$(HIST_SIZES),$(HIST_OUT)/$(size)/Vakb_hist)
	@rm -f $(HIST_OUT)/*/seed*.status
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(HIST_RUN_TARGETS)
	@passed=0; failed=0; \
	for run in $(HIST_RUNS); do \
	  size=$${run%%:*}; rest=$${run#*:}; seed=$${rest%%:*}; harts=$${rest#*:}; \
	  log=$(HIST_OUT)/$$size/seed$$seed.log; \
	  if [ "$$(cat $(HIST_OUT)/$$size/seed$$seed.status 2>/dev/null)" = passed ]; then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); \
	    echo "FAIL $$size seed $$seed harts $$harts"; tail -20 $$log 2>/dev/null || true; \
	  fi; \
	done; \
	echo "test-hist: $$passed passed, $$failed failed"; \
	test $$failed -eq 0
