# ==============================================================================
# formal_sim.mk
# Proof properties as SVA in the simulator
# ==============================================================================

POPPY           ?= poppy
FORMAL_SVA_DIR  ?= build/formal/sva
FORMAL_SVA_SEED ?= 1

.PHONY: formal-sva

# The simulator exits non-zero on a failed assertion or assumption
formal-sva:
	@mkdir -p $(FORMAL_SVA_DIR)
	$(POPPY) sim -f dv/formal/sva.f --top akb_fv_sva_tb --seed $(FORMAL_SVA_SEED) \
	    2>&1 | tee $(FORMAL_SVA_DIR)/sim-$(FORMAL_SVA_SEED).log
	@grep -q "akb_fv_sva_tb: done" $(FORMAL_SVA_DIR)/sim-$(FORMAL_SVA_SEED).log \
	    || { echo "formal-sva: the testbench did not finish"; exit 1; }
