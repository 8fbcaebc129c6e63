ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
SHELL := /bin/bash
BUILD ?= $(ROOT)/build/harness
VERILATOR ?= verilator
SEED ?= 1
HEAD_F ?= $(ROOT)/rtl/head.f
FULL_F ?= $(ROOT)/rtl/full.f
MODEL_BUILD ?= $(BUILD)/model
MODEL_LIB := $(MODEL_BUILD)/libctg_model.a

HARNESS_SRC := $(wildcard $(ROOT)/dv/harness/*.cpp)
TEST_SRC := $(wildcard $(ROOT)/dv/tests/*.cpp)
SOURCES := $(HARNESS_SRC) $(TEST_SRC) $(wildcard $(ROOT)/dv/harness/*.h $(ROOT)/dv/tests/*.h)
RUN := $(ROOT)/dv/tests/run_tests.sh
export CTG_SQNR_SCRIPT := $(ROOT)/dv/tests/sqnr.py

HEAD_BIN := $(BUILD)/head/ctg_head_tests
FULL_BIN := $(BUILD)/full/ctg_full_tests

# BUILD FLAGS
# -O1 builds in about 60 % of the CPU time of -O2 and runs about 15 % slower, which is the shorter
# total for the CI set and for each mutant build. The level goes to the fast code only, because in
# -CFLAGS it would also reach the slow code (set-up and the first evaluation), which runs once and
# is compiled without optimization.
JOBS ?= $(shell nproc)
CXX_OPT ?= -O1
CXX_FLAGS := -std=c++17 -I$(ROOT)/dv/harness -I$(ROOT)/dv/tests -I$(ROOT)/dv/model -I$(ROOT)/dv/scene
VERILATOR_FLAGS := --cc --exe --build --build-jobs $(JOBS) --assert --x-assign unique --x-initial unique \
	-Wno-fatal -O3 --output-groups 0 -CFLAGS "$(CXX_FLAGS)" -MAKEFLAGS OPT_FAST=$(CXX_OPT)

# Verilator's makefile compiles through OBJCACHE, and the cache sits in the build folder.
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(BUILD)/ccache
export CCACHE_BASEDIR ?= $(ROOT)
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

# Bound checkers of each build
HEAD_SVA_F ?= $(ROOT)/rtl/sva_head.f
FULL_SVA_F ?= $(ROOT)/rtl/sva_full.f
# RTL sources named by a file list, so a changed source rebuilds the harness
list_sources = $(addprefix $(ROOT)/,$(filter %.sv,$(shell sed -e 's://.*::' $(1))))
HEAD_RTL := $(call list_sources,$(HEAD_F)) $(call list_sources,$(HEAD_SVA_F))
FULL_RTL := $(call list_sources,$(FULL_F)) $(call list_sources,$(FULL_SVA_F))

# CI SET
HEAD_TESTS := \
	registers_reset_and_map \
	schedule_dither_profiles \
	dither_overrun \
	dr9_overrun_every_frame \
	apply_at_boundary_sweep \
	dr2_adc_reset_then_apply \
	dr2_slave_timeout_then_master \
	dr2_abort_then_apply \
	abort_meets_run_abort_and_adc_reset \
	stream_abort_ends_two_frames \
	dr3_core_reset_before_boundary \
	reset_adc_alone_mid_frame \
	reset_core_alone_mid_frame \
	cascade_sync_and_dither \
	commit_waits_for_adoption \
	stream_random_scenes \
	stream_random_scenes_second \
	stream_stall_reduced

FULL_TESTS := \
	registers_reset_and_map \
	full_cube_writes \
	full_write_stall \
	full_axi_error \
	full_held_buffer_drop \
	full_adc_reset_mid_frame \
	abort_meets_run_abort_and_adc_reset \
	full_core_reset_bursts

LONG_HEAD := target1_default_frame target2_stream_stall apply_at_boundary_sweep_full
LONG_FULL := full_write_stall_default

# Sample-path cases
-include $(ROOT)/dv/tests/frontend.mk
HEAD_TESTS += $(FRONTEND_HEAD_TESTS)
FULL_TESTS += $(FRONTEND_FULL_TESTS)
LONG_HEAD += $(FRONTEND_LONG_TESTS)
LONG_FULL += $(FRONTEND_LONG_FULL_TESTS)

# Back-end cases
include $(ROOT)/dv/tests/backend.mk
FULL_TESTS += $(BACKEND_FULL_TESTS)
include $(ROOT)/dv/tests/review.mk
LONG_FULL += $(BACKEND_LONG_TESTS)

# Memory and register port cases
include $(ROOT)/dv/tests/ports.mk
HEAD_TESTS += $(PORTS_BOTH_TESTS) $(PORTS_HEAD_TESTS)
FULL_TESTS += $(PORTS_FULL_TESTS) $(PORTS_BOTH_TESTS)
LONG_FULL += $(PORTS_LONG_TESTS)

# Angle cases
include $(ROOT)/dv/tests/angle.mk
FULL_TESTS += $(ANGLE_FULL_TESTS)
LONG_FULL += $(ANGLE_LONG_TESTS)

# One case, CASE=head:NAME or full:NAME, on the one build that holds it
CASE_HARNESS = $(firstword $(subst :, ,$(CASE)))
CASE_NAME = $(word 2,$(subst :, ,$(CASE)))
CASE_BIN = $(BUILD)/$(CASE_HARNESS)/ctg_$(CASE_HARNESS)_tests

mutant-case:
	@case "$(CASE_HARNESS)" in head|full) ;; *) echo "FAIL $(CASE): no such build"; exit 2 ;; esac
	@$(MAKE) --no-print-directory $(CASE_HARNESS) || rm -f $(CASE_BIN)
	@$(RUN) $(SEED) $(BUILD)/logs/mutant --bin $(CASE_BIN) $(CASE_NAME)

# The CI set one case a line, and one case on a harness already built, so that a runner can
# place the cases side by side
ci-cases:
	@$(foreach name,$(FULL_TESTS),echo full:$(name);)
	@$(foreach name,$(HEAD_TESTS),echo head:$(name);)

run-case:
	@case "$(CASE_HARNESS)" in head|full) ;; *) echo "FAIL $(CASE): no such build"; exit 2 ;; esac
	@$(RUN) $(SEED) $(BUILD)/logs/test --bin $(CASE_BIN) $(CASE_NAME)

.PHONY: all head full builds test long target1 target2 target3 target4 list clean mutant-case ci-cases run-case FORCE

all: head

$(MODEL_LIB): FORCE
	$(MAKE) -C $(ROOT)/dv/unit/model BUILD=$(MODEL_BUILD) $(MODEL_LIB)

FORCE:

head: $(HEAD_BIN)
full: $(FULL_BIN)

$(HEAD_BIN): $(SOURCES) $(HEAD_F) $(HEAD_SVA_F) $(HEAD_RTL) $(MODEL_LIB)
	@mkdir -p $(BUILD)/head
	cd $(ROOT) && $(VERILATOR) $(VERILATOR_FLAGS) -CFLAGS -DCTG_BUILD_HEAD --top-module ctg_rsp_head \
		-f $(HEAD_F) -f $(HEAD_SVA_F) --Mdir $(BUILD)/head -o ctg_head_tests \
		$(HARNESS_SRC) $(TEST_SRC) $(MODEL_LIB)

$(FULL_BIN): $(SOURCES) $(FULL_F) $(FULL_SVA_F) $(FULL_RTL) $(MODEL_LIB)
	@mkdir -p $(BUILD)/full
	cd $(ROOT) && $(VERILATOR) $(VERILATOR_FLAGS) -CFLAGS -DCTG_BUILD_FULL --top-module ctg_rsp_full \
		-f $(FULL_F) -f $(FULL_SVA_F) --Mdir $(BUILD)/full -o ctg_full_tests \
		$(HARNESS_SRC) $(TEST_SRC) $(MODEL_LIB)

# RUNS
# A build that fails leaves no binary, and the runner then fails its tests.

CI_SET := --bin $(HEAD_BIN) $(HEAD_TESTS) --bin $(FULL_BIN) $(FULL_TESTS)
LONG_SET := --bin $(HEAD_BIN) $(LONG_HEAD) --bin $(FULL_BIN) $(LONG_FULL)

# A stale binary never stands in for a failed build
builds:
	@$(MAKE) --no-print-directory head || rm -f $(HEAD_BIN)
	@$(MAKE) --no-print-directory full || rm -f $(FULL_BIN)

test: builds
	@$(RUN) $(SEED) $(BUILD)/logs/test $(CI_SET)

long: builds
	@$(RUN) $(SEED) $(BUILD)/logs/long $(LONG_SET)

target1:
	@$(MAKE) --no-print-directory head || rm -f $(HEAD_BIN)
	@$(RUN) $(SEED) $(BUILD)/logs/target1 --bin $(HEAD_BIN) target1_default_frame

target2:
	@$(MAKE) --no-print-directory head || rm -f $(HEAD_BIN)
	@$(RUN) $(SEED) $(BUILD)/logs/target2 --bin $(HEAD_BIN) target2_stream_stall

target3:
	@$(MAKE) --no-print-directory head || rm -f $(HEAD_BIN)
	@$(RUN) $(SEED) $(BUILD)/logs/target3 --bin $(HEAD_BIN) target3_sqnr

target4:
	@$(MAKE) --no-print-directory full || rm -f $(FULL_BIN)
	@$(RUN) $(SEED) $(BUILD)/logs/target4 --bin $(FULL_BIN) $(ANGLE_TARGET4)

list:
	@echo "head: $(HEAD_TESTS)"
	@echo "full: $(FULL_TESTS)"
	@echo "long: $(LONG_HEAD) $(LONG_FULL)"

clean:
	rm -rf $(BUILD)
