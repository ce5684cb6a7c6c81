# ==============================================================================
# unit.mk
# Build settings shared by the unit testbenches
# ==============================================================================

ifndef UNIT_MK
UNIT_MK := 1

BUILD     ?= build
VERILATOR ?= verilator

# Compile jobs of one build. The unit builds run beside each other under the
# parent make, so each takes two jobs rather than the job count, or one on a
# single core. The count also sets how many files Verilator groups the model
# into, so the same count gives the same objects, and ccache hits, on every
# machine of two cores or more.
ifndef UNIT_BUILD_JOBS
UNIT_BUILD_JOBS := $(shell cores=$$(nproc); echo $$(( cores < 2 ? cores : 2 )))
endif

# Build flags, given the optimization level of the model code and, for a
# large model, split. A split build compiles the construction and settle code
# apart and unoptimized, in functions of at most 4000 statements. A small
# model compiles faster as one file, because a split build first makes two
# precompiled headers. The runtime library is compiled alike in every build,
# so ccache compiles it once.
#
# Loops of more than 32 turns stay loops. Unrolled, the 64-bit read and write
# loops of the register file models made two thirds of the C++ of akb_bfn.
UNIT_SPLIT  := -MAKEFLAGS OPT_SLOW=-O0 --output-split 4000 --output-split-cfuncs 4000
UNIT_SINGLE := -MAKEFLAGS VM_PARALLEL_BUILDS=0

unit_vflags = -j $(UNIT_BUILD_JOBS) --unroll-count 32 -MAKEFLAGS OPT_FAST=$(1) -MAKEFLAGS OPT_GLOBAL=-O1 \
              $(if $(filter split,$(2)),$(UNIT_SPLIT),$(UNIT_SINGLE))

endif
