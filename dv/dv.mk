# ==============================================================================
# dv.mk
# Reference model, top-level harness and tests
# ==============================================================================

SHELL       := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

BUILD     ?= build
JOBS      ?= $(shell nproc)
VERILATOR ?= verilator
PYTHON    ?= python3
CXX       ?= g++

include dv/programs.mk

# -----------------------------------------------------------------------------
# Sources and folders
# -----------------------------------------------------------------------------
DV_BUILD      := $(BUILD)/dv
DV_SIM_DIR    := $(DV_BUILD)/sim
DV_SIM        := $(DV_SIM_DIR)/akb_tb
DV_UNIT       := $(DV_BUILD)/model_tests
DV_SYN_DIR    := $(BUILD)/synthetic
DV_SYN_GEN    := dv/tests/cases/synthetic/gen_synthetic.py
DV_SYN_NAMES  := syn_positional syn_region syn_dispatch syn_cross \
                 syn_status_turn syn_wrong_path syn_swept_ind syn_btb_ways \
                 syn_deep_call syn_straight syn_pair_loop syn_half_loop \
                 syn_same_target syn_correlated syn_loop_alias syn_sc_xor_older \
                 syn_sc_xor_pair syn_sc_xor_flat syn_sc_noise
DV_SYN_TRACES := $(DV_SYN_NAMES:%=$(DV_SYN_DIR)/%.trace)
DV_DIR_DIR    := $(BUILD)/directed
DV_DIR_GEN    := dv/tests/cases/directed/gen_directed.py
DV_DIR_NAMES  := dir_ind_pair dir_ind_thread dir_disc_nt dir_disc_never dir_fall_loop2 dir_fall_loop3 \
                 dir_fall_loop4 dir_fall_loop5 dir_p3_alt
DV_DIR_TRACES := $(DV_DIR_NAMES:%=$(DV_DIR_DIR)/%.trace)
DV_KNOWN      := dv/tests/known_issues.txt
DV_RUNNER     := dv/scripts/run_tests.py

MODEL_SRC   := dv/model/akb_model.cpp
MODEL_HDR   := dv/model/akb_model.h dv/model/akb_model_defs.h
HARNESS_SRC := dv/harness/tb_main.cpp dv/harness/tb_env.cpp
HARNESS_HDR := dv/harness/tb_env.h dv/harness/tb_probe_log.h
PROBES_VLT  := dv/harness/akb_probes.vlt
COV_VLT     := dv/harness/akb_cov.vlt
RTL_FILES   := $(shell find rtl -name '*.v' -o -name '*.sv' -o -name '*.vh' -o -name '*.f')

DV_FLISTS := -f rtl/akb.f \
             $(if $(wildcard rtl/akb_macros.f),-f rtl/akb_macros.f) \
             $(if $(wildcard rtl/akb_chk.f),-f rtl/akb_chk.f)

# One build serves the tests and the coverage figures. COV_VFLAGS= gives a
# build without coverage, which writes no data.
COV_VFLAGS ?= --coverage-line --coverage-user
DV_COV_DIR ?= $(BUILD)/coverage/data/dv

DV_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra
DV_VBASE    := --cc --exe --build -j $(JOBS) --top-module akb_top --assert \
               --x-assign unique --x-initial unique --x-initial-edge -Wno-fatal -Wno-lint -Wno-style \
               --output-split 4000 --output-split-cfuncs 4000 -LDFLAGS -lz
DV_VFLAGS   := $(DV_VBASE) $(COV_VFLAGS)

# The optimization level goes to the simulation code and the harness only.
# The construction and settle code is large, runs once and compiles far
# faster unoptimized. Link-time optimization of the simulation code with
# Verilator's runtime inlines the assertion enable query that every
# assertion makes at every clock edge. It costs about a tenth more build
# time, so DV_LTO= suits a build that runs few cycles. The inner quotes keep
# each setting in one word on the command line that Verilator gives to make.
DV_LTO ?= -flto
DV_OPT := -MAKEFLAGS "'OPT_FAST=-O2 $(DV_LTO)'" -MAKEFLAGS "'OPT_GLOBAL=-O2 $(DV_LTO)'" -MAKEFLAGS OPT_SLOW=-O0 \
          $(if $(DV_LTO),-LDFLAGS "-O2 -flto=$(JOBS)")

.PHONY: sim model-tests synthetic test dv-clean replay replay-record replay-selftest

# -----------------------------------------------------------------------------
# Model unit tests
# -----------------------------------------------------------------------------
model-tests: $(DV_UNIT)
	$(DV_UNIT)

$(DV_UNIT): $(MODEL_SRC) $(MODEL_HDR) dv/model/tests/model_tests.cpp
	@mkdir -p $(@D)
	$(CXX) $(DV_CXXFLAGS) -Idv/model -o $@ $(MODEL_SRC) dv/model/tests/model_tests.cpp

# -----------------------------------------------------------------------------
# Verilated top level with bound checkers, harness and model
# -----------------------------------------------------------------------------
sim: $(DV_SIM)

$(DV_SIM): $(RTL_FILES) $(MODEL_SRC) $(MODEL_HDR) $(HARNESS_SRC) $(HARNESS_HDR) $(PROBES_VLT) $(COV_VLT)
	@mkdir -p $(DV_SIM_DIR)
	$(VERILATOR) $(DV_VFLAGS) $(PROBES_VLT) $(COV_VLT) $(DV_FLISTS) --Mdir $(DV_SIM_DIR) -o akb_tb \
	    $(DV_OPT) -CFLAGS "$(filter-out -O%,$(DV_CXXFLAGS)) -I$(CURDIR)/dv/model -I$(CURDIR)/dv/harness" \
	    $(HARNESS_SRC) $(MODEL_SRC) > $(DV_BUILD)/sim-build.log 2>&1 || \
	    { tail -40 $(DV_BUILD)/sim-build.log; exit 1; }
	@echo "sim: $@"

# -----------------------------------------------------------------------------
# Synthetic programs and committed paths
# -----------------------------------------------------------------------------
synthetic: $(DV_SYN_TRACES) $(DV_DIR_TRACES)

$(DV_SYN_TRACES) &: $(DV_SYN_GEN)
	$(PYTHON) $(DV_SYN_GEN) -o $(DV_SYN_DIR) $(DV_SYN_NAMES)

# Directed programs reuse the assembler and interpreter of the synthetic ones
$(DV_DIR_TRACES) &: $(DV_DIR_GEN) $(DV_SYN_GEN)
	$(PYTHON) $(DV_DIR_GEN) -o $(DV_DIR_DIR) $(DV_DIR_NAMES)

# -----------------------------------------------------------------------------
# Top-level tests
# -----------------------------------------------------------------------------
test: $(DV_SIM) $(DV_UNIT) programs $(DV_SYN_TRACES) $(DV_DIR_TRACES)
	$(if $(ONLY),,rm -rf $(DV_COV_DIR))
	$(PYTHON) $(DV_RUNNER) --sim $(DV_SIM) --model-tests $(DV_UNIT) \
	    $(if $(COV_VFLAGS),--coverage $(DV_COV_DIR)) \
	    --programs $(PROGRAMS_OUT) --program-names "$(PROGRAMS)" \
	    --synthetic $(DV_SYN_DIR) --synthetic-names "$(DV_SYN_NAMES)" \
	    --directed $(DV_DIR_DIR) --directed-names "$(DV_DIR_NAMES)" \
	    --known $(DV_KNOWN) --record $(DV_BUILD)/results.txt --jobs $(JOBS) $(if $(ONLY),--only $(ONLY))

# -----------------------------------------------------------------------------
# Replay of recorded runs at the ports
# -----------------------------------------------------------------------------
# replay-record records the runs of dv/scripts/replay.py on the RTL of the
# commit REPLAY_BASE, and replay runs them again on the RTL of the tree
# REPLAY_TREE in the port-only build. Both builds take this tree's harness
# and model, and both power up at zero, because the model takes the unreset
# return-stack entries from the record.
REPLAY_REF    ?=
REPLAY_BASE   ?= HEAD
REPLAY_TREE   ?= .
REPLAY_PORTS  ?= all
REPLAY_DIR    := $(BUILD)/replay
REPLAY_SIM     = $(REPLAY_DIR)/ports-$(notdir $(abspath $(REPLAY_TREE)))
REPLAY_SCRIPT := dv/scripts/replay.py
REPLAY_PLANT  ?= pair_rate.loop.LOOP:2000:16
REPLAY_SOURCE := $(HARNESS_SRC) $(HARNESS_HDR) $(MODEL_SRC) $(MODEL_HDR)
REPLAY_OPT    := -MAKEFLAGS OPT_FAST=-O2 -MAKEFLAGS OPT_GLOBAL=-O2 -MAKEFLAGS OPT_SLOW=-O0
REPLAY_RUNNER  = --programs $(PROGRAMS_OUT) --program-names "$(PROGRAMS)" \
                 --synthetic $(DV_SYN_DIR) --synthetic-names "$(DV_SYN_NAMES)" \
                 --directed $(DV_DIR_DIR) --directed-names "$(DV_DIR_NAMES)" \
                 --harness $$(cat $(REPLAY_SOURCE) | sha256sum | cut -c1-16) --jobs $(JOBS) $(if $(ONLY),--only $(ONLY))

# Commit of the tree under test, for the first line of the replay
REPLAY_LABEL   = label="$(REPLAY_TREE)"; \
                 head=$$(git -C $(REPLAY_TREE) rev-parse --short HEAD 2>/dev/null) && \
                 label="$$head$$(git -C $(REPLAY_TREE) diff --quiet HEAD -- rtl || echo ' with changes to rtl')" || true

# Simulator of the RTL in tree $(1), in folder $(2), with the options $(3).
# The file lists name their files from the tree root. The build is skipped
# when the RTL, harness, model and options are those of the last build.
define replay_build
	@mkdir -p $(2)
	@digest=$$(cd $(1) && find rtl -type f | LC_ALL=C sort | xargs sha256sum | sha256sum | cut -c1-16)-$$(cat \
	    $(REPLAY_SOURCE) | sha256sum | cut -c1-16)-$$(echo '$(3)' | sha256sum | cut -c1-16); \
	if [ "$$(cat $(2)/digest 2>/dev/null)" = "$$digest" ] && [ -x $(2)/akb_tb ]; then \
	    echo "replay: simulator in $(2) is up to date"; exit 0; fi; \
	rm -f $(2)/digest; \
	echo "replay: building the simulator of the RTL in $(1)"; \
	cd $(1) && OBJCACHE=$$(command -v ccache || true) CCACHE_DIR=$(abspath $(BUILD))/ccache \
	    $(VERILATOR) $(DV_VBASE) $(3) -f rtl/akb.f $(if $(wildcard $(1)/rtl/akb_macros.f),-f rtl/akb_macros.f) \
	    $(if $(wildcard $(1)/rtl/akb_chk.f),-f rtl/akb_chk.f) --Mdir $(abspath $(2)) -o akb_tb $(REPLAY_OPT) \
	    -CFLAGS "$(filter-out -O%,$(DV_CXXFLAGS)) -I$(CURDIR)/dv/model -I$(CURDIR)/dv/harness" \
	    $(addprefix $(CURDIR)/,$(HARNESS_SRC) $(MODEL_SRC)) > $(abspath $(2))/build.log 2>&1 || \
	    { tail -40 $(abspath $(2))/build.log; exit 1; }; \
	echo "$$digest" > $(abspath $(2))/digest
endef

replay-check-ref:
	@test -n "$(REPLAY_REF)" || { echo "replay: REPLAY_REF must name the folder of records"; exit 1; }

replay-record: replay-check-ref programs $(DV_SYN_TRACES) $(DV_DIR_TRACES)
	@commit=$$(git rev-parse --verify "$(REPLAY_BASE)^{commit}"); \
	    tree=$(REPLAY_DIR)/base-$$commit; \
	    if [ ! -d $$tree/rtl ]; then \
	        rm -rf $$tree.part && mkdir -p $$tree.part && git archive $$commit rtl | tar -x -C $$tree.part; \
	        mv $$tree.part $$tree; fi; \
	    $(MAKE) -f dv/dv.mk --no-print-directory replay-build-record REPLAY_BUILD_TREE=$$tree; \
	    $(PYTHON) $(REPLAY_SCRIPT) record --sim $(REPLAY_DIR)/record-sim/akb_tb --ref $(REPLAY_REF) \
	        --commit $$commit $(REPLAY_RUNNER)

replay: replay-check-ref programs $(DV_SYN_TRACES) $(DV_DIR_TRACES)
	@$(MAKE) -f dv/dv.mk --no-print-directory replay-build-ports
	@$(REPLAY_LABEL); \
	    $(PYTHON) $(REPLAY_SCRIPT) replay --sim $(REPLAY_SIM)/akb_tb --ref $(REPLAY_REF) \
	        --label "$$label" --ports $(REPLAY_PORTS) $(REPLAY_RUNNER)

# The replay must fail at a port bit flipped in a copy of one record, a
# deliberate test bug given as RUN:CYCLE:BIT of pmu_event_o
replay-selftest: replay-check-ref
	@$(MAKE) -f dv/dv.mk --no-print-directory replay-build-ports
	@$(REPLAY_LABEL); \
	    run=$(word 1,$(subst :, ,$(REPLAY_PLANT))); cycle=$(word 2,$(subst :, ,$(REPLAY_PLANT))); \
	    planted=$(REPLAY_DIR)/planted; \
	    $(PYTHON) $(REPLAY_SCRIPT) plant --ref $(REPLAY_REF) --run $$run --cycle $$cycle \
	        --bit $(word 3,$(subst :, ,$(REPLAY_PLANT))) --out $$planted; \
	    status=0; $(PYTHON) $(REPLAY_SCRIPT) replay --sim $(REPLAY_SIM)/akb_tb --ref $$planted \
	        --label "$$label" --ports all $(REPLAY_RUNNER) --only $$run \
	        > $(REPLAY_DIR)/selftest.log 2>&1 || status=$$?; \
	    cat $(REPLAY_DIR)/selftest.log; \
	    if [ $$status -ne 0 ] && grep -q "outputs of cycle $$cycle differ from the recorded run: pmu_event_o" \
	        $(REPLAY_DIR)/selftest.log; then echo "replay-selftest: 1 passed, 0 failed"; \
	    else echo "replay-selftest: the replay did not stop at the planted bit in cycle $$cycle"; \
	        echo "replay-selftest: 0 passed, 1 failed"; exit 1; fi

.PHONY: replay-check-ref replay-build-record replay-build-ports

replay-build-record:
	$(call replay_build,$(REPLAY_BUILD_TREE),$(REPLAY_DIR)/record-sim,$(CURDIR)/$(PROBES_VLT))

replay-build-ports:
	$(call replay_build,$(REPLAY_TREE),$(REPLAY_SIM),-CFLAGS -DAKB_PORT_ONLY)

dv-clean:
	rm -rf $(DV_BUILD) $(DV_SYN_DIR) $(DV_DIR_DIR)
