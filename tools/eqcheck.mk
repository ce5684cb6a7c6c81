# ==============================================================================
# eqcheck.mk
# Unit netlists of the layout flow against the RTL
# ==============================================================================

EQCHECK ?= eqcheck

EQ_DIR      := $(BUILD)/eqcheck
EQ_PNR_DIR  ?= $(BUILD)/pnr
EQ_UNITS    ?= $(UNITS)
EQ_WALL     ?= 1800
EQ_THREADS  ?= 1
EQ_LIB_SRCS := rtl/lib/akb_ram_sp.v rtl/lib/akb_ram_1r1w.v rtl/lib/akb_clkgate.v

# Netlist under proof: final (routed) or synth (synthesized), as the layout
# flow leaves them in its unit folders
EQ_NETLIST ?= final

# Units whose tables run on the gated clock
EQ_TWO_CLOCKS  := akb_bfn akb_sc akb_loop
EQ_CLOCKS_ONE  := ['clk']
EQ_CLOCKS_TWO  := ['clk', 'clk_tables']

eq_clocks = $(if $(filter $(1),$(EQ_TWO_CLOCKS)),$(EQ_CLOCKS_TWO),$(EQ_CLOCKS_ONE))

# ----------------------------------------------------------------------------
# All units
# ----------------------------------------------------------------------------

.PHONY: eqcheck eqcheck-report $(addprefix eqcheck-,$(EQ_UNITS))

# Every unit runs, and the table fails on any unit without a proof. Only
# the folders of the units named are cleared, so units can be proved in
# turns as their layouts finish.
eqcheck:
	@test -n "$(FLOW_HOME)" || { echo "eqcheck: FLOW_HOME is not set"; exit 1; }
	rm -rf $(addprefix $(EQ_DIR)/$(EQ_NETLIST)/,$(EQ_UNITS))
	-$(MAKE) -k $(addprefix eqcheck-,$(EQ_UNITS))
	$(MAKE) eqcheck-report

eqcheck-report:
	@mkdir -p $(EQ_DIR)/$(EQ_NETLIST)
	@report=$(EQ_DIR)/$(EQ_NETLIST)/report.txt; status=0; \
	    printf '%-12s %-9s %-6s %-28s %s\n' unit netlist exit verdict "netlist read" > $$report; \
	    for unit in $(EQ_UNITS); do \
	      result=$(EQ_DIR)/$(EQ_NETLIST)/$$unit/result.txt; \
	      if [ -f $$result ]; then code=$$(sed -n 1p $$result); verdict=$$(sed -n 2p $$result); \
	        source=$$(sed -n 3p $$result); \
	      else code=none; verdict="no run"; source=-; fi; \
	      read -r path _ digest <<< "$$source" || true; \
	      if [ "$$code" = 0 ] && [ "$$(sha256sum "$$path" 2>/dev/null | cut -c1-16)" != "$$digest" ]; then \
	        code=stale; verdict="netlist changed since proof"; fi; \
	      [ "$$code" = 0 ] || status=1; \
	      printf '%-12s %-9s %-6s %-28s %s\n' $$unit $(EQ_NETLIST) $$code "$$verdict" "$${source:--}" >> $$report; \
	    done; \
	    left="$(filter-out $(EQ_UNITS),$(UNITS))"; \
	    [ -z "$$left" ] || echo "not named in EQ_UNITS, so not checked: $$left" >> $$report; \
	    cat $$report; \
	    if [ $$status = 0 ]; then echo "eqcheck: every unit named proved equivalent"; \
	    else echo "eqcheck: some units have no proof"; fi; \
	    exit $$status

# ----------------------------------------------------------------------------
# One unit
# ----------------------------------------------------------------------------

# The checker refuses inputs in its working folder, so the netlist, the
# reference and the hints are copied one folder below it.
$(addprefix eqcheck-,$(EQ_UNITS)): eqcheck-%:
	@unit_dir=$(EQ_DIR)/$(EQ_NETLIST)/$*; \
	    netlist=$(EQ_PNR_DIR)/$*/$*.$(EQ_NETLIST).v; stages=$(EQ_PNR_DIR)/$*/stages; \
	    rm -rf $$unit_dir; mkdir -p $$unit_dir/in; \
	    if [ ! -f $$netlist ]; then \
	      printf 'none\nno netlist at %s\n' $$netlist > $$unit_dir/result.txt; \
	      echo "eqcheck-$*: no netlist at $$netlist"; exit 1; fi; \
	    cp $$netlist $$unit_dir/in/net.v; \
	    echo "$$netlist sha256 $$(sha256sum $$unit_dir/in/net.v | cut -c1-16)" > $$unit_dir/source.txt; \
	    if [ -d $$stages ]; then cp -r $$stages $$unit_dir/in/stages; else mkdir $$unit_dir/in/stages; fi
	$(GATESYN) ref --top $* $(addprefix --lib ,$(SYNTH_LIBS)) --ignore-assertions \
	    -I rtl/include -D AKB_ASAP7_CELLS --findings $(EQ_DIR)/$(EQ_NETLIST)/$*/in/ref.findings \
	    -o $(EQ_DIR)/$(EQ_NETLIST)/$*/in/ref.v \
	    $(EQ_LIB_SRCS) $$(sed -e 's|//.*||' rtl/flist/$*.f) > $(EQ_DIR)/$(EQ_NETLIST)/$*/ref.log 2>&1 \
	    || { printf 'none\nreference not written\n' > $(EQ_DIR)/$(EQ_NETLIST)/$*/result.txt; \
	         tail -5 $(EQ_DIR)/$(EQ_NETLIST)/$*/ref.log; exit 1; }
	@libs=""; for lib in $(SYNTH_LIBS); do libs="$$libs$${libs:+, }'$$lib'"; done; \
	{ echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: '$*'"; \
	   echo "verilog_design2_top: '$*'"; \
	   echo "liberty_files: [$$libs]"; \
	   echo "mode: replace"; \
	   echo "golden_x: free"; \
	   echo "coarse_cells: true"; \
	   echo "clock: $(call eq_clocks,$*)"; \
	   $(if $(filter $*,$(EQ_TWO_CLOCKS)),echo "control_rule: off";) \
	   echo "hints: ['in/stages']"; \
	   echo "budget_wall_s: $(EQ_WALL)"; \
	   echo "threads: $(EQ_THREADS)"; \
	   echo "report_json: report.json"; \
	   echo "log_file: eqcheck.log"; } > $(EQ_DIR)/$(EQ_NETLIST)/$*/job.yaml
	@cd $$(realpath $(EQ_DIR)/$(EQ_NETLIST)/$*) && start=$$(date +%s); \
	    code=0; $(EQCHECK) --config job.yaml > run.log 2>&1 || code=$$?; \
	    verdict=$$(sed -n 's/.*Verdict: \([^(]*[^ (]\) *(exit.*/\1/p' run.log | tail -1); \
	    printf '%s\n%s, %s s\n%s\n' $$code "$${verdict:-no verdict}" $$(( $$(date +%s) - start )) \
	        "$$(cat source.txt)" > result.txt; \
	    echo "eqcheck-$*: exit $$code, $${verdict:-no verdict}"; \
	    exit $$code
