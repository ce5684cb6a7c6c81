# ==============================================================================
# bfn.mk
# Neural predictor sum and direction testbench
# ==============================================================================

include dv/tb/unit.mk

BFN_TB_DIR := dv/tb/bfn
BFN_OUT    := $(BUILD)/bfn
BFN_SEEDS  := 1 2 3
BFN_DEPTHS := 36 4

BFN_RTL := $(shell cat rtl/flist/akb_bfn.f) \
           rtl/lib/akb_ram_1r1w.v \
           rtl/macros/fakeregfile_128x64.v \
           rtl/macros/fakeregfile_64x64.v
BFN_CHK := rtl/chk/akb_bfn_chk.sv \
           rtl/chk/akb_bfn_bind.sv \
           rtl/chk/akb_ram_1r1w_chk.sv \
           rtl/chk/akb_ram_sp_chk.sv \
           rtl/chk/akb_rst_sync_chk.sv \
           rtl/chk/akb_lib_bind.sv

BFN_VFLAGS := --cc --exe --build $(call unit_vflags,-O1) --assert $(COV_VFLAGS) --x-assign unique --x-initial unique \
              -Irtl/include --top-module akb_bfn

# -----------------------------------------------------------------------------
# Build, one model per stack depth
# -----------------------------------------------------------------------------

$(BFN_OUT)/rs%/Vakb_bfn: $(BFN_TB_DIR)/tb_bfn.cpp $(BFN_TB_DIR)/bfn.vlt $(BFN_RTL) $(BFN_CHK) \
                          rtl/include/akb_defs.vh rtl/include/akb_hash.vh
	@mkdir -p $(@D)
	$(VERILATOR) $(BFN_VFLAGS) -GRS_DEPTH=$* -Mdir $(@D) -o Vakb_bfn \
	  -CFLAGS "-std=c++17 -DRS_DEPTH=$*" \
	  $(BFN_TB_DIR)/bfn.vlt $(BFN_RTL) $(BFN_CHK) $(abspath $(BFN_TB_DIR)/tb_bfn.cpp) > $(@D)/build.log 2>&1 || \
	  { tail -40 $(@D)/build.log; exit 1; }

# -----------------------------------------------------------------------------
# Run every seed at every depth from a random start state
# -----------------------------------------------------------------------------

.PHONY: test-bfn
test-bfn: $(foreach depth,$(BFN_DEPTHS),$(BFN_OUT)/rs$(depth)/Vakb_bfn)
	@passed=0; failed=0; \
	for depth in $(BFN_DEPTHS); do \
	  for seed in $(BFN_SEEDS); do \
	    log=$(BFN_OUT)/rs$$depth/seed$$seed.log; \
	    if $(BFN_OUT)/rs$$depth/Vakb_bfn +seed=$$seed +verilator+rand+reset+2 \
	         +verilator+seed+$$seed $(call cov_arg,bfn/rs$$depth-seed$$seed) > $$log 2>&1 && \
	       grep -q ': 1 passed, 0 failed' $$log; then \
	      passed=$$((passed + 1)); \
	    else \
	      failed=$$((failed + 1)); \
	      echo "FAIL depth $$depth seed $$seed"; tail -20 $$log; \
	    fi; \
	  done; \
	done; \
	echo "test-bfn: $$passed passed, $$failed failed"; \
	test $$failed -eq 0
