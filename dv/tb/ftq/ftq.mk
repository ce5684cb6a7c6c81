# ==============================================================================
# ftq.mk
# FTQ testbench against its queue model
# ==============================================================================

include dv/tb/unit.mk

FTQ_TB_DIR := dv/tb/ftq
FTQ_OUT    := $(BUILD)/ftq
FTQ_SEEDS  := 1 2 3
FTQ_DEPTHS := 48 4

FTQ_SRC := $(FTQ_TB_DIR)/ftq_tb.f $(FTQ_TB_DIR)/akb_ftq_tb.sv $(shell cat rtl/flist/akb_ftq.f) \
           rtl/chk/akb_ftq_chk.sv rtl/chk/akb_ftq_bind.sv rtl/include/akb_defs.vh

# The testbench model mixes integer and vector widths on purpose
FTQ_VFLAGS := --binary --timing $(call unit_vflags,-O0) --assert $(COV_VFLAGS) --x-assign unique --x-initial unique \
              -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC --top-module akb_ftq_tb

# -----------------------------------------------------------------------------
# Build, one model per queue depth
# -----------------------------------------------------------------------------
$(FTQ_OUT)/d%/tb: $(FTQ_SRC)
	@mkdir -p $(@D)
	$(VERILATOR) $(FTQ_VFLAGS) -GFTQ_DEPTH=$* -f $(FTQ_TB_DIR)/ftq_tb.f -Mdir $(@D) -o tb \
	  > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

# -----------------------------------------------------------------------------
# Every seed at every depth from a random start state
# -----------------------------------------------------------------------------
.PHONY: test-ftq
test-ftq: $(foreach depth,$(FTQ_DEPTHS),$(FTQ_OUT)/d$(depth)/tb)
	@passed=0; failed=0; \
	for depth in $(FTQ_DEPTHS); do \
	  for seed in $(FTQ_SEEDS); do \
	    log=$(FTQ_OUT)/d$$depth/seed$$seed.log; \
	    if $(FTQ_OUT)/d$$depth/tb +seed=$$seed +verilator+rand+reset+2 \
	         +verilator+seed+$$seed $(call cov_arg,ftq/d$$depth-seed$$seed) > $$log 2>&1 && \
	       grep -q ': 1 passed, 0 failed' $$log; then \
	      passed=$$((passed + 1)); \
	    else \
	      failed=$$((failed + 1)); \
	      echo "FAIL depth $$depth seed $$seed"; tail -20 $$log; \
	    fi; \
	  done; \
	done; \
	echo "test-ftq: $$passed passed, $$failed failed"; \
	test $$failed -eq 0
