# ==============================================================================
# flow.mk
# Team tool steps: elaboration check, synthesis, four-state simulation
# ==============================================================================

GATESYN ?= gatesyn
POPPY   ?= poppy

MACRO_NAMES := $(basename $(notdir $(MACRO_FILES)))

# ----------------------------------------------------------------------------
# Elaboration check
# ----------------------------------------------------------------------------

ELAB_DIR   := $(BUILD)/elab
ELAB_BOXES := --blackbox akb_clkgate \
              $(foreach name,$(MACRO_NAMES),--blackbox $(name)) \
              $(foreach file,$(MACRO_FILES),--ours $(file))

.PHONY: elab $(addprefix elab-,$(BUILDS))

elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(ELAB_DIR)
	@echo "elab: $* build"
	$(GATESYN) lint --top $(TOP) --rules chip --no-latches $(ELAB_BOXES) \
	    $(foreach param,$(PARAMS_$*),-G $(param)) -f $(FLIST) 2>&1 | tee $(ELAB_DIR)/$*.log

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------

SYNTH_DIR       := $(BUILD)/synth
ASAP7_LIB_DIR    = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS := AO_RVT_SS_nldm_211120.lib.gz \
                   INVBUF_RVT_SS_nldm_220122.lib.gz \
                   OA_RVT_SS_nldm_211120.lib.gz \
                   SEQ_RVT_SS_nldm_220123.lib \
                   SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_LIBS       = $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_,$(SYNTH_CELL_LIBS)) \
                   $(addprefix $(ASAP7_LIB_DIR)/,$(addsuffix .lib,$(MACRO_NAMES)))
SYNTH_DONT_USE  := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_SDC       := syn/akb_top.sdc

.PHONY: synth

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@for lib in $(SYNTH_LIBS); do test -f $$lib || { echo "synth: $$lib is missing"; exit 1; }; done
	rm -rf $(SYNTH_DIR)
	mkdir -p $(SYNTH_DIR)
	$(GATESYN) tools/synth.tcl top=$(TOP) flist=$(FLIST) sdc=$(SYNTH_SDC) out=$(SYNTH_DIR) \
	    'libs=$(SYNTH_LIBS)' 'units=$(UNITS)' threads=$(JOBS) 'dont_use=$(SYNTH_DONT_USE)' \
	    defines=AKB_ASAP7_CELLS 2>&1 | tee $(SYNTH_DIR)/synth.log
	status=0; \
	    python3 tools/synth_report.py --top $(TOP) --results $(SYNTH_DIR)/results.txt \
	        --clocks $(SYNTH_DIR)/clocks.txt --netlist $(SYNTH_DIR)/$(TOP).v \
	        --record $(SYNTH_DIR)/registers.tsv > $(SYNTH_DIR)/report.txt || status=1; \
	    { echo; echo "Layout estimate of the synthesis run:"; grep -h '\[FLOW-040\]' $(SYNTH_DIR)/synth.log; } \
	        >> $(SYNTH_DIR)/report.txt || status=1; \
	    cat $(SYNTH_DIR)/report.txt; \
	    exit $$status

# ----------------------------------------------------------------------------
# Wrapper testbench in four states
# ----------------------------------------------------------------------------

.PHONY: test-lib-4state

test-lib-4state:
	@mkdir -p $(LIB_TB_DIR)
	$(POPPY) sim -f $(LIB_TB_FLIST) --top akb_lib_tb --seed 1 2>&1 | tee $(LIB_TB_DIR)/4state.log

# ----------------------------------------------------------------------------
# Reset testbench in four states
# ----------------------------------------------------------------------------

.PHONY: test-reset

# The result line shows that the run reached its end
test-reset:
	@mkdir -p $(RESET_TB_DIR)
	$(POPPY) sim -f $(RESET_TB_FLIST) --top akb_reset_tb --seed 1 2>&1 | tee $(RESET_TB_DIR)/sim.log
	@grep -q "test-reset: 1 passed, 0 failed" $(RESET_TB_DIR)/sim.log \
	    || { echo "test-reset: the testbench did not pass"; exit 1; }

# ----------------------------------------------------------------------------
# Equivalence check and gate-level runs
# ----------------------------------------------------------------------------

include tools/eqcheck.mk
include tools/gate.mk
