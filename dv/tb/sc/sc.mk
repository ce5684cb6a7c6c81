# ==============================================================================
# sc.mk
# Statistical corrector testbench
# ==============================================================================

include dv/tb/unit.mk

SC_TB_DIR := dv/tb/sc
SC_OUT    := $(BUILD)/sc
SC_SEEDS  := 1 2 3

SC_SRC := $(SC_TB_DIR)/sc_tb.f $(SC_TB_DIR)/akb_sc_tb.sv $(shell cat rtl/flist/akb_sc.f) \
          rtl/lib/akb_ram_1r1w.v rtl/chk/akb_sc_chk.sv rtl/chk/akb_sc_bind.sv \
          rtl/include/akb_defs.vh rtl/include/akb_hash.vh

SC_VFLAGS := --binary --timing $(call unit_vflags,-O1) --assert $(COV_VFLAGS) --x-assign unique --x-initial unique \
             --top-module akb_sc_tb

$(SC_OUT)/tb: $(SC_SRC)
	@mkdir -p $(@D)
	$(VERILATOR) $(SC_VFLAGS) -f $(SC_TB_DIR)/sc_tb.f -Mdir $(@D) -o tb \
	  > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

.PHONY: test-sc
test-sc: $(SC_OUT)/tb
	@passed=0; failed=0; \
	for seed in $(SC_SEEDS); do \
	  log=$(SC_OUT)/seed$$seed.log; \
	  if $(SC_OUT)/tb +seed=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed \
	       $(call cov_arg,sc/seed$$seed) > $$log 2>&1 && grep -q ': 1 passed, 0 failed' $$log; then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); \
	    echo "FAIL seed $$seed"; tail -20 $$log; \
	  fi; \
	done; \
	echo "test-sc: $$passed passed, $$failed failed"; \
	test $$failed -eq 0
