# ==============================================================================
# programs.mk
# Build and trace the RV64GC test programs
# ==============================================================================

BUILD ?= build

# The including Makefile keeps its own default goal.
PROGRAMS_SAVED_GOAL := $(.DEFAULT_GOAL)

PROGRAMS := \
  interp_switch \
  interp_call \
  interp_goto \
  quicksort \
  mergesort \
  heapsort \
  hash_open \
  hash_chain \
  bst \
  avl \
  trie \
  matrix_check \
  kmp \
  edit_distance \
  huffman \
  nqueens

# -----------------------------------------------------------------------------
# Tools and flags
# -----------------------------------------------------------------------------
PROGRAMS_SOURCE := dv/tests/cases/programs
PROGRAMS_OUT    := $(BUILD)/programs
PROGRAMS_SCRIPT := dv/scripts/spike_trace.py

RISCV_PREFIX  ?= riscv64-unknown-elf-
RISCV_CC      := $(RISCV_PREFIX)gcc
RISCV_OBJCOPY := $(RISCV_PREFIX)objcopy
RISCV_NM      := $(RISCV_PREFIX)nm
# Loop idiom recognition is turned off so that copy and clear loops stay in
# the programs' own code rather than in the library's byte loops.
RISCV_CFLAGS  := -march=rv64gc -mabi=lp64d -O2 -mcmodel=medany -std=gnu17 \
                 -fno-tree-loop-distribute-patterns \
                 -Wall -Wextra -Werror --specs=picolibc.specs -nostartfiles \
                 -T $(PROGRAMS_SOURCE)/link.ld
HOST_CC       ?= cc
HOST_CFLAGS   := -O2 -std=gnu17 -Wall -Wextra -Werror
PYTHON        ?= python3
SPIKE_ISA     := rv64gc

# The suite is kept small, so a program must commit 150,000 to 400,000
# instructions.
PROGRAMS_MIN_COUNT := 150000
PROGRAMS_MAX_COUNT := 400000

ifeq ($(origin SPIKE),undefined)
SPIKE := $(shell $(PYTHON) $(PROGRAMS_SCRIPT) --find-spike 2>/dev/null)
endif

PROGRAMS_COMMON := \
  $(PROGRAMS_SOURCE)/crt0.S \
  $(PROGRAMS_SOURCE)/main.c \
  $(PROGRAMS_SOURCE)/bench.h \
  $(PROGRAMS_SOURCE)/link.ld

PROGRAMS_ELFS   := $(PROGRAMS:%=$(PROGRAMS_OUT)/%.elf)
PROGRAMS_TRACES := $(PROGRAMS:%=$(PROGRAMS_OUT)/%.trace)
PROGRAMS_IMAGES := $(PROGRAMS:%=$(PROGRAMS_OUT)/%.bin) \
                   $(PROGRAMS:%=$(PROGRAMS_OUT)/%.base)
PROGRAMS_HOST   := $(PROGRAMS:%=$(PROGRAMS_OUT)/host/%.pass)

.PHONY: programs programs-host programs-clean

programs: $(PROGRAMS_ELFS) $(PROGRAMS_TRACES) $(PROGRAMS_IMAGES)
	@cat $(PROGRAMS:%=$(PROGRAMS_OUT)/%.stats) > $(PROGRAMS_OUT)/summary.txt
	@echo "programs: $(words $(PROGRAMS)) passed under Spike"

# -----------------------------------------------------------------------------
# ELF and memory image
# -----------------------------------------------------------------------------
$(PROGRAMS_OUT)/%.elf: $(PROGRAMS_SOURCE)/%.c $(PROGRAMS_COMMON)
	@mkdir -p $(@D)
	$(RISCV_CC) $(RISCV_CFLAGS) -I$(PROGRAMS_SOURCE) -o $@ \
	  $(PROGRAMS_SOURCE)/crt0.S $(PROGRAMS_SOURCE)/main.c $<

$(PROGRAMS_OUT)/%.bin: $(PROGRAMS_OUT)/%.elf
	$(RISCV_OBJCOPY) -O binary $< $@

$(PROGRAMS_OUT)/%.base: $(PROGRAMS_OUT)/%.elf
	@base=$$($(RISCV_NM) -P $< | awk '$$1 == "__image_start" { print $$3 }'); \
	  test -n "$$base" || { echo "$<: no __image_start symbol" >&2; exit 1; }; \
	  printf '%x\n' 0x$$base > $@

# -----------------------------------------------------------------------------
# Spike run and trace
# -----------------------------------------------------------------------------
# The commit log is large, so it is removed once the trace is written. A
# failing run keeps it for inspection.
$(PROGRAMS_OUT)/%.trace: $(PROGRAMS_OUT)/%.elf $(PROGRAMS_SCRIPT)
	@test -x "$(SPIKE)" || { echo "spike not found (python package spike)" >&2; exit 1; }
	@tohost=$$($(RISCV_NM) -P $< | awk '$$1 == "tohost" { print $$3 }'); \
	  test -n "$$tohost" || { echo "$<: no tohost symbol" >&2; exit 1; }; \
	  $(SPIKE) --isa=$(SPIKE_ISA) -l --log-commits --log=$(PROGRAMS_OUT)/$*.log $< || \
	    { echo "$<: spike exited with status $$?" >&2; exit 1; }; \
	  $(PYTHON) $(PROGRAMS_SCRIPT) --tohost $$tohost -o $@ \
	    --stats $(PROGRAMS_OUT)/$*.stats \
	    --min-count $(PROGRAMS_MIN_COUNT) --max-count $(PROGRAMS_MAX_COUNT) \
	    $(PROGRAMS_OUT)/$*.log || exit 1; \
	  rm -f $(PROGRAMS_OUT)/$*.log

# -----------------------------------------------------------------------------
# Host cross-check of the expected checksums
# -----------------------------------------------------------------------------
programs-host: $(PROGRAMS_HOST)
	@echo "programs-host: $(words $(PROGRAMS)) checksums match"

$(PROGRAMS_OUT)/host/%.pass: $(PROGRAMS_SOURCE)/%.c $(PROGRAMS_SOURCE)/host.c $(PROGRAMS_SOURCE)/bench.h
	@mkdir -p $(@D)
	$(HOST_CC) $(HOST_CFLAGS) -I$(PROGRAMS_SOURCE) -o $(@D)/$* \
	  $(PROGRAMS_SOURCE)/host.c $<
	$(@D)/$* > $@.tmp || { cat $@.tmp; exit 1; }
	@mv $@.tmp $@

programs-clean:
	rm -rf $(PROGRAMS_OUT)

.DEFAULT_GOAL := $(PROGRAMS_SAVED_GOAL)
