# ==============================================================================
# train.mk
# Training unit testbench
# ==============================================================================

include dv/tb/unit.mk

TRAIN_TB_DIR := dv/tb/train
TRAIN_OUT    := $(BUILD)/train
TRAIN_SEEDS  := 1 2 3 4
TRAIN_DEPTHS := 36 4

# FTQ depth of each build: the full design, and the proof build's at stack
# depth 4, whose halves end after two entries
TRAIN_FTQ_36 := 48
TRAIN_FTQ_4  := 4

TRAIN_RTL := $(shell cat rtl/flist/akb_train.f)
TRAIN_CHK := rtl/chk/akb_train_chk.sv \
             rtl/chk/akb_train_bind.sv
TRAIN_INC := rtl/include/akb_defs.vh \
             rtl/include/akb_hash.vh \
             rtl/include/akb_train_job.vh

TRAIN_VFLAGS := --cc --exe --build $(call unit_vflags,-O1) --assert $(COV_VFLAGS) --x-assign unique --x-initial unique \
                -Irtl/include --top-module akb_train

# -----------------------------------------------------------------------------
# Build, one model per stack depth
# -----------------------------------------------------------------------------

$(TRAIN_OUT)/rs%/Vakb_train: $(TRAIN_TB_DIR)/tb_train.cpp $(TRAIN_TB_DIR)/train.vlt $(TRAIN_TB_DIR)/train.mk \
                             $(TRAIN_RTL) $(TRAIN_CHK) $(TRAIN_INC)
	@mkdir -p $(@D)
	$(VERILATOR) $(TRAIN_VFLAGS) -GRS_DEPTH=$* -GFTQ_DEPTH=$(TRAIN_FTQ_$*) -Mdir $(@D) -o Vakb_train \
	  -CFLAGS "-std=c++17 -DRS_DEPTH=$* -DFTQ_DEPTH=$(TRAIN_FTQ_$*)" \
	  $(TRAIN_TB_DIR)/train.vlt $(TRAIN_RTL) $(TRAIN_CHK) \
	  $(abspath $(TRAIN_TB_DIR)/tb_train.cpp) > $(@D)/build.log 2>&1 || \
	  { tail -40 $(@D)/build.log; exit 1; }

# -----------------------------------------------------------------------------
# Every seed at every depth, from a random start state
# -----------------------------------------------------------------------------

.PHONY: test-train
test-train: $(foreach depth,$(TRAIN_DEPTHS),$(TRAIN_OUT)/rs$(depth)/Vakb_train)
	@passed=0; failed=0; \
	for depth in $(TRAIN_DEPTHS); do \
	  for seed in $(TRAIN_SEEDS); do \
	    log=$(TRAIN_OUT)/rs$$depth/seed$$seed.log; \
	    if $(TRAIN_OUT)/rs$$depth/Vakb_train +seed=$$seed +verilator+rand+reset+2 \
	         +verilator+seed+$$seed $(call cov_arg,train/rs$$depth-seed$$seed) > $$log 2>&1 && \
	       grep -q "^tb_train seed $$seed: [0-9]* passed, 0 failed$$" $$log; then \
	      passed=$$((passed + 1)); \
	    else \
	      failed=$$((failed + 1)); \
	      echo "FAIL depth $$depth seed $$seed"; tail -30 $$log; \
	    fi; \
	  done; \
	done; \
	echo "test-train: $$passed passed, $$failed failed"; \
	test $$failed -eq 0
