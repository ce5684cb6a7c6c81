# ==============================================================================
# ctl.mk
# Register and mode-control testbench
# ==============================================================================

include dv/tb/unit.mk

CTL_TB_DIR := dv/tb/ctl
CTL_OUT    := $(BUILD)/ctl
CTL_SEEDS  := 1 2

CTL_SRC := $(CTL_TB_DIR)/ctl_tb.f $(CTL_TB_DIR)/akb_ctl_tb.sv $(shell cat rtl/flist/akb_ctl.f) \
           rtl/chk/akb_ctl_chk.sv rtl/chk/akb_ctl_bind.sv rtl/include/akb_defs.vh \
           rtl/include/akb_regs.vh

# The testbench compares narrow fields through 32-bit checks
CTL_VFLAGS := --binary --timing $(call unit_vflags,-O0) --assert $(COV_VFLAGS) --x-assign unique --x-initial unique \
              -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC --top-module akb_ctl_tb

$(CTL_OUT)/tb: $(CTL_SRC)
	@mkdir -p $(@D)
	$(VERILATOR) $(CTL_VFLAGS) -f $(CTL_TB_DIR)/ctl_tb.f -Mdir $(@D) -o tb \
	  > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

.PHONY: test-ctl
test-ctl: $(CTL_OUT)/tb
	@passed=0; failed=0; \
	for seed in $(CTL_SEEDS); do \
	  log=$(CTL_OUT)/seed$$seed.log; \
	  if $(CTL_OUT)/tb +seed=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed \
	       $(call cov_arg,ctl/seed$$seed) > $$log 2>&1 && grep -q ': 1 passed, 0 failed' $$log; then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); \
	    echo "FAIL seed $$seed"; tail -20 $$log; \
	  fi; \
	done; \
	echo "test-ctl: $$passed passed, $$failed failed"; \
	test $$failed -eq 0
