# ==============================================================================
# formal.mk
# Proofs of the repair, train-once and recency stack invariants
# ==============================================================================

SHELL       := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

SBY         ?= sby
BUILD       ?= build
JOBS        ?= $(shell nproc)
FORMAL_DIR  ?= $(BUILD)/formal
FORMAL_SRC  := dv/formal
FORMAL_JOBS ?= $(JOBS)

# -----------------------------------------------------------------------------
# Proofs, as file.task
# -----------------------------------------------------------------------------

FORMAL_PROOFS := akb_rs.prefix \
                 akb_rs.order_rep \
                 akb_rs.order_final_spec \
                 akb_rs.unique_rep \
                 akb_rs.unique_final \
                 akb_rs.unique_spec \
                 akb_rs.update \
                 akb_repair.hist \
                 akb_repair.hist_count \
                 akb_repair.ras \
                 akb_repair.replica \
                 akb_repair.cover \
                 akb_train.retire \
                 akb_train.jobs \
                 akb_train.cover \
                 akb_progress.one_hart \
                 akb_progress.two_hart

# Longest first, so that the short proofs fill in beside them
FORMAL_LONG   := akb_train.retire akb_rs.order_final_spec akb_train.jobs akb_repair.ras \
                 akb_rs.order_rep akb_rs.unique_final
FORMAL_ORDER  := $(FORMAL_LONG) $(filter-out $(FORMAL_LONG),$(FORMAL_PROOFS))

# Checks that fail on the design today. Each is a known issue: a failure is
# reported and does not fail the target, any other result does.
FORMAL_KNOWN  :=

FORMAL_DEPS   := $(wildcard $(FORMAL_SRC)/*.sv $(FORMAL_SRC)/*.svh $(FORMAL_SRC)/*.sby $(FORMAL_SRC)/*.f) \
                 $(wildcard rtl/*.v rtl/include/*.vh rtl/flist/*.f)

FORMAL_RESULTS := $(addprefix $(FORMAL_DIR)/,$(addsuffix .result,$(FORMAL_ORDER)))

.PHONY: formal formal-clean

formal:
	@mkdir -p $(FORMAL_DIR)
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j $(FORMAL_JOBS) $(FORMAL_RESULTS)
	@bad=0; total=0; \
	 for proof in $(FORMAL_PROOFS); do \
	   line=$$(cat $(FORMAL_DIR)/$$proof.result); \
	   echo "formal: $$line"; \
	   total=$$(( total + $$(echo "$$line" | sed -n 's/.*, CPU \([0-9]*\)s$$/\1/p' | grep . || echo 0) )); \
	   case "$$line" in \
	     *" proved "*|*" bounded to depth "*|*" covered to depth "*) ;; \
	     *" failed "*) case " $(FORMAL_KNOWN) " in *" $$proof "*) ;; *) bad=1;; esac;; \
	     *) bad=1;; \
	   esac; \
	 done; \
	 echo "formal: proofs took $${total}s CPU"; \
	 start=$$(date +%s); TIMEFORMAT='%3U %3S'; \
	 { time $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) formal-sva > $(FORMAL_DIR)/sva.log 2>&1 \
	   && echo ok > $(FORMAL_DIR)/sva.status || echo failed > $(FORMAL_DIR)/sva.status; } 2> $(FORMAL_DIR)/sva.time; \
	 cpu=$$(awk '{ printf "%d", $$1 + $$2 + 0.5 }' $(FORMAL_DIR)/sva.time); \
	 if [ "$$(cat $(FORMAL_DIR)/sva.status)" = ok ]; then \
	   echo "formal: simulation of the properties passed $$(( $$(date +%s) - start ))s, CPU $${cpu}s"; \
	 else \
	   echo "formal: simulation of the properties failed, log in $(FORMAL_DIR)/sva.log"; bad=1; \
	 fi; \
	 if [ $$bad -ne 0 ]; then echo "formal: FAILED"; exit 1; fi; \
	 echo "formal: passed"

# One proof. Its result line gives the outcome, the depth of a bounded proof
# and the run time in seconds, and an unexpected outcome is never a pass.
$(FORMAL_DIR)/%.result: $(FORMAL_DEPS)
	@mkdir -p $(FORMAL_DIR)
	@file=$(basename $*); task=$(patsubst .%,%,$(suffix $*)); work=$(FORMAL_DIR)/$*; \
	 start=$$(date +%s); \
	 cpu=$$( { TIMEFORMAT='%3U %3S'; time TMPDIR=/tmp $(SBY) -f -d $$work $(FORMAL_SRC)/$$file.sby $$task \
	             > $(FORMAL_DIR)/$*.log 2>&1 || true; } 2>&1 | awk '{ printf "%d", $$1 + $$2 + 0.5 }' ); \
	 secs=$$(( $$(date +%s) - start )); \
	 status=$$(cut -d' ' -f1 $$work/status 2>/dev/null || echo MISSING); \
	 mode=$$(sed -n 's/^mode *//p' $$work/config.sby 2>/dev/null | head -n 1); \
	 depth=$$(sed -n 's/^depth *//p' $$work/config.sby 2>/dev/null | head -n 1); \
	 known=""; case " $(FORMAL_KNOWN) " in *" $* "*) known=" (known issue)";; esac; \
	 case "$$mode:$$status" in \
	   prove:PASS) result="proved (unbounded)";; \
	   bmc:PASS)   result="bounded to depth $$depth";; \
	   cover:PASS) result="covered to depth $$depth";; \
	   *:FAIL)     result="failed$$known, trace in $$work/engine_0";; \
	   *)          result="undecided ($${status:-no status}), log in $(FORMAL_DIR)/$*.log";; \
	 esac; \
	 echo "$* $$result $${secs}s, CPU $${cpu:-?}s" > $@

formal-clean:
	rm -rf $(FORMAL_DIR)

# The same properties as concurrent assertions, run in the simulator
FORMAL_SVA_DIR ?= $(FORMAL_DIR)/sva
include tools/formal_sim.mk
