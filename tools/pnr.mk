# ==============================================================================
# pnr.mk
# Per-unit synthesis and layout with gatesyn and laypnr
# ==============================================================================

LAYPNR       ?= $(shell command -v laypnr)
PNR_DIR      := $(BUILD)/pnr
# Largest first, so that make -j pnr ends soonest
PNR_UNITS    := akb_hist akb_ftq akb_train akb_bfn akb_l0 akb_ras akb_sc akb_loop \
                akb_pipe akb_btb akb_ind akb_ctl
PNR_CORES    ?= 1
# Units that make pnr synthesizes or lays out side by side
PNR_JOBS     ?= 3
# gatesyn gives the same netlist at any thread count. laypnr gives the same
# layout for the same inputs at two threads, with which the clock arrival
# rows of the unit constraints were measured, and no other count was
# compared, so every layout runs with two whatever PNR_CORES says.
PNR_THREADS  := 2
PNR_CONFIG   := syn/config.mk
PNR_SDC      := syn/akb_unit.sdc
PNR_REPORT   := syn/pnr_report.py
PNR_TOP      := rtl/akb_top.v
PNR_LIB_SRCS := rtl/lib/akb_ram_sp.v rtl/lib/akb_ram_1r1w.v rtl/lib/akb_clkgate.v

# Without a skew limit the laypnr tree of akb_bfn reached its registers some
# 220 ps after its macros at the slow corner (CTS-0901, skew 219 ps), and that
# of akb_btb 145 ps, which cost thousands of hold buffers at the ports. Under
# about 58 ps the limit leaves the tree no room (CTS-0911).
PNR_CTS_ARGS_akb_bfn := -sink_clustering_enable -repair_clock_nets -max_skew 60
PNR_CTS_ARGS_akb_btb := $(PNR_CTS_ARGS_akb_bfn)

# akb_pipe takes the hook of pnr_price.tcl in place of the unit hook, which
# that file runs first
PNR_PRE_CTS_akb_pipe := $(CURDIR)/tools/pnr_price.tcl

# Where the stock flow keeps a unit's files
pnr_results = $(PNR_DIR)/$(1)/results/asap7/$(1)/base
pnr_logs    = $(PNR_DIR)/$(1)/logs/asap7/$(1)/base
pnr_reports = $(PNR_DIR)/$(1)/reports/asap7/$(1)/base

# ----------------------------------------------------------------------------
# All units
# ----------------------------------------------------------------------------

.PHONY: pnr pnr-report $(addprefix pnr-,$(PNR_UNITS)) $(addprefix pnr-synth-,$(PNR_UNITS)) \
        $(addprefix pnr-layout-,$(PNR_UNITS))

# Every unit is synthesized before the first layout starts. With synthesis
# and layout mixed, make -j started the layouts in no set order, and akb_hist
# came after the small units. A unit that fails still lets the others run
# (make -k), and the table then fails on its missing reports.
pnr:
	-$(MAKE) -j$(PNR_JOBS) -k $(addprefix pnr-synth-,$(PNR_UNITS))
	-$(MAKE) -j$(PNR_JOBS) -k $(addprefix pnr-layout-,$(PNR_UNITS))
	$(MAKE) pnr-report

pnr-report:
	python3 $(PNR_REPORT) --dir $(PNR_DIR) --sdc $(PNR_SDC) --top $(PNR_TOP) $(PNR_UNITS) \
	    | tee $(PNR_DIR)/report.txt

# ----------------------------------------------------------------------------
# Synthesis of one unit
# ----------------------------------------------------------------------------

# Flat netlist with every register in its written polarity, and the inner
# stages beside it for the equivalence check. gatesyn only warns (SDC-002)
# when the constraints stop on a port without a budget, and then leaves the
# later ports without delays (SDC-006), so both messages fail the step.
$(addprefix pnr-synth-,$(PNR_UNITS)): pnr-synth-%:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@for lib in $(SYNTH_LIBS); do test -f $$lib || { echo "pnr: $$lib is missing"; exit 1; }; done
	rm -rf $(PNR_DIR)/$*
	mkdir -p $(PNR_DIR)/$*
	cp $(PNR_SDC) $(PNR_DIR)/$*/$*.sdc
	DESIGN_NAME=$* AKB_IDEAL_CLOCKS=1 TMPDIR=/tmp $(GATESYN) --top $* $(addprefix --lib ,$(SYNTH_LIBS)) \
	    --threads $(PNR_CORES) $(addprefix --dont-use ,$(SYNTH_DONT_USE)) \
	    --sdc $(PNR_SDC) --same-polarity --ignore-assertions --stages $(PNR_DIR)/$*/stages \
	    -I rtl/include -D AKB_ASAP7_CELLS -o $(PNR_DIR)/$*/$*.synth.v \
	    $(PNR_LIB_SRCS) $$(sed -e 's|//.*||' rtl/flist/$*.f) 2>&1 | tee $(PNR_DIR)/$*/synth.log
	@if grep -E '\[SDC-00[26]\]' $(PNR_DIR)/$*/synth.log; then \
	    echo "pnr: the unit constraints of $* did not apply in full"; \
	    rm -f $(PNR_DIR)/$*/$*.synth.v; exit 1; fi

# ----------------------------------------------------------------------------
# Layout of one unit
# ----------------------------------------------------------------------------

# The -o options keep the stock flow from running its own synthesis over the
# netlist placed in its results folder. The stock flow runs serially and
# stops at its first error (-j1 -S), because its rules for the constraint
# copies race under -j and the -k of make pnr must not reach it.
#
# The flow's folders and the copies of an earlier layout are removed first.
# Otherwise the flow would take the stages of that layout as done, and a run
# that stopped early would leave its reports for the table to read.
$(addprefix pnr-,$(PNR_UNITS)): pnr-%: pnr-synth-%
	$(MAKE) pnr-layout-$*

$(addprefix pnr-layout-,$(PNR_UNITS)): pnr-layout-%:
	@test -n "$(LAYPNR)" || { echo "pnr: laypnr is not on the path"; exit 1; }
	@test -s $(PNR_DIR)/$*/$*.synth.v || { echo "pnr: $(PNR_DIR)/$*/$*.synth.v is missing"; exit 1; }
	@test -s $(PNR_DIR)/$*/$*.sdc || { echo "pnr: $(PNR_DIR)/$*/$*.sdc is missing"; exit 1; }
	rm -rf $(addprefix $(PNR_DIR)/$*/,logs reports results objects $*.final.v $*.final.sdc flow.log)
	mkdir -p $(call pnr_results,$*) $(call pnr_logs,$*)
	cp $(PNR_DIR)/$*/$*.synth.v $(call pnr_results,$*)/1_2_yosys.v
	cp $(PNR_DIR)/$*/$*.sdc $(call pnr_results,$*)/1_2_yosys.sdc
	$(MAKE) -j1 -S -C $(FLOW_HOME) -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(CURDIR)/$(PNR_CONFIG) DESIGN_NAME=$* DESIGN_NICKNAME=$* \
	    WORK_HOME=$(abspath $(PNR_DIR)/$*) OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_THREADS) \
	    SYNTH_NETLIST_FILES=$(abspath $(PNR_DIR)/$*/$*.synth.v) \
	    $(if $(PNR_CTS_ARGS_$*),'CTS_ARGS=$(PNR_CTS_ARGS_$*)') \
	    $(if $(PNR_PRE_CTS_$*),PRE_CTS_TCL=$(PNR_PRE_CTS_$*)) \
	    -o $(abspath $(call pnr_results,$*))/1_2_yosys.v \
	    -o $(abspath $(call pnr_results,$*))/1_2_yosys.sdc \
	    finish 2>&1 | tee $(PNR_DIR)/$*/flow.log
	cp $(call pnr_results,$*)/6_final.v $(PNR_DIR)/$*/$*.final.v
	cp $(call pnr_results,$*)/6_final.sdc $(PNR_DIR)/$*/$*.final.sdc
