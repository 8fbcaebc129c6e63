# Unit tests of ctg_aoa.

ROOT := $(abspath ../../..)
BUILD ?= $(ROOT)/build/unit_aoa
BUILD := $(abspath $(BUILD))

VERILATOR ?= verilator
JOBS ?= $(shell nproc)
RTL ?= $(ROOT)/rtl
MODEL := $(ROOT)/dv/model
RTL_SV := $(RTL)/pkg/ctg_pkg.sv $(RTL)/fft/ctg_fft_twiddle_pkg.sv $(RTL)/aoa/ctg_aoa_pkg.sv \
	$(wildcard $(RTL)/common/*.sv) $(RTL)/aoa/ctg_aoa_fetch.sv $(RTL)/aoa/ctg_aoa_correct.sv \
	$(RTL)/aoa/ctg_aoa_beam.sv $(RTL)/aoa/ctg_aoa_peak.sv $(RTL)/aoa/ctg_aoa_table.sv \
	$(RTL)/aoa/ctg_aoa.sv
CHECKER_SV := $(RTL)/sva/ctg_handshake_checker.sv $(RTL)/sva/ctg_fifo_sync_checker.sv \
	$(RTL)/sva/ctg_fifo_async_checker.sv $(RTL)/sva/ctg_ram_sp_checker.sv \
	$(RTL)/sva/ctg_ram_1r1w_checker.sv $(RTL)/sva/ctg_aoa_checker.sv $(RTL)/sva/ctg_common_bind.sv \
	$(RTL)/sva/ctg_aoa_bind.sv $(RTL)/sva/ctg_aoa_table_checker.sv $(RTL)/sva/ctg_aoa_table_bind.sv \
	$(RTL)/sva/ctg_aoa_order_checker.sv $(RTL)/sva/ctg_aoa_order_bind.sv

MODEL_CPP := $(MODEL)/angle.cpp $(MODEL)/backend.cpp $(MODEL)/bfp.cpp $(MODEL)/config.cpp \
	$(MODEL)/fft.cpp $(MODEL)/output.cpp

VFLAGS := --cc --exe --build --build-jobs $(JOBS) --no-timing --assert \
	--x-assign unique --x-initial unique -O2 -CFLAGS -O2 -CFLAGS -I$(MODEL)

# Sources reach Verilator relative to this folder, so that the generated C++ is the same in
# every copy of the tree and the mutant copies find it in the compiler cache.
relative = $(patsubst $(ROOT)/%,../../../%,$(1))

RUN_FLAGS := +verilator+rand+reset+2

# Each test is name:arguments
TESTS := \
	s1_grid16:+test=s1_grid16+seed=1 \
	s3_grid32x8:+test=s3_grid32x8+seed=2 \
	s12_grid512:+test=s12_grid512+seed=3 \
	s2_grid1x512:+test=s2_grid1x512+seed=4 \
	s12_grid4x4:+test=s12_grid4x4+seed=5 \
	s5_edges:+test=s5_edges+seed=6 \
	ties:+test=ties+seed=7 \
	saturate:+test=saturate+seed=8 \
	errors:+test=errors+seed=9 \
	abort:+test=abort+seed=10 \
	disabled:+test=disabled+seed=11 \
	tiny_grid:+test=tiny_grid+seed=12 \
	dr5:+test=dr5+seed=13 \
	fetch_bound:+test=fetch_bound+seed=14 \
	mac_bound:+test=mac_bound+seed=15 \
	s12_burst_errors:+test=s12_burst_errors+seed=16 \
	idle_phases:+test=idle_phases+seed=17 \
	abort_offsets:+test=abort_offsets+seed=18

.PHONY: test build lint elab clean run-set mutant-case

# REDUCED BUILD
# The unit at its layout size, with the checkers bound. Calibration and steering entries of
# the receivers left out read back as zero, and the expected fields leave those receivers out.
REDUCED_PARAMS := -GMACS=2 -GMANTISSA_QUEUE_DEPTH=2
REDUCED_TESTS := \
	reduced_s3_grid32x8:+test=s3_grid32x8+seed=2 \
	reduced_s12_grid512:+test=s12_grid512+seed=3 \
	reduced_s5_edges:+test=s5_edges+seed=6 \
	reduced_errors:+test=errors+seed=9 \
	reduced_abort:+test=abort+seed=10 \
	reduced_s12_burst_errors:+test=s12_burst_errors+seed=16 \
	reduced_idle_phases:+test=idle_phases+seed=17 \
	reduced_abort_offsets:+test=abort_offsets+seed=18

test: build
	@$(MAKE) --no-print-directory run-set SET="$(TESTS) $(REDUCED_TESTS)"

run-set:
	@passed=0; failed=0; \
	for entry in $(SET); do \
	  name=$${entry%%:*}; args=$${entry#*:}; \
	  dir=$(BUILD); case $$name in reduced_*) dir=$(BUILD)/reduced ;; esac; \
	  if $$dir/run $(RUN_FLAGS) +verilator+seed+$$(( $${#name} + 41 )) \
	       $$(echo "$$args" | sed 's/+/ +/g') > $$dir/$$name.log 2>&1; then \
	    passed=$$((passed + 1)); tail -n 3 $$dir/$$name.log; echo "PASS aoa_$$name"; \
	  else \
	    failed=$$((failed + 1)); tail -n 20 $$dir/$$name.log; echo "FAIL aoa_$$name"; \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

build: $(BUILD)/run $(BUILD)/reduced/run

$(BUILD)/run: ctg_aoa_test.cpp ctg_aoa_tb.sv $(RTL_SV) $(CHECKER_SV) $(MODEL_CPP) $(wildcard $(MODEL)/*.h)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) --Mdir $(@D) -o run --top-module ctg_aoa_tb \
	  $(call relative,$(RTL_SV) $(CHECKER_SV)) ctg_aoa_tb.sv $(abspath ctg_aoa_test.cpp) $(MODEL_CPP) \
	  > $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; exit 1; }

$(BUILD)/reduced/run: ctg_aoa_test.cpp ctg_aoa_tb.sv $(RTL_SV) $(CHECKER_SV) $(MODEL_CPP) $(wildcard $(MODEL)/*.h)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) $(REDUCED_PARAMS) --Mdir $(@D) -o run --top-module ctg_aoa_tb \
	  $(call relative,$(RTL_SV) $(CHECKER_SV)) ctg_aoa_tb.sv $(abspath ctg_aoa_test.cpp) $(MODEL_CPP) \
	  > $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; exit 1; }

lint:
	@mkdir -p $(BUILD)
	@printf '`verilator_config\nlint_off -rule UNUSEDPARAM -file "*/ctg_pkg.sv"\n' > $(BUILD)/lint.vlt
	$(VERILATOR) --lint-only -Wall $(BUILD)/lint.vlt $(RTL_SV) --top-module ctg_aoa
	$(VERILATOR) --lint-only -Wall --assert $(BUILD)/lint.vlt $(RTL_SV) $(CHECKER_SV) --top-module ctg_aoa
	slang --quiet $(RTL_SV) $(CHECKER_SV) --top ctg_aoa

# Yosys on the unit alone, with the checks of the project elaboration
elab:
	@mkdir -p $(BUILD)/elab
	@printf '%s\n' "read_slang --top ctg_aoa $(RTL_SV)" "hierarchy -check -top ctg_aoa" "proc" \
	    "select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr" "flatten" "opt_clean" \
	    "check -assert" "tee -o $(BUILD)/elab/ctg_aoa.stat stat" > $(BUILD)/elab/ctg_aoa.ys
	@yosys -q -l $(BUILD)/elab/ctg_aoa.log -s $(BUILD)/elab/ctg_aoa.ys > /dev/null 2>&1 \
	  || { echo "elab ctg_aoa: FAILED, see $(BUILD)/elab/ctg_aoa.log"; exit 1; }
	@grep -q "Found and reported 0 problems" $(BUILD)/elab/ctg_aoa.log \
	  || { echo "elab ctg_aoa: check summary missing"; exit 1; }
	@echo "elab ctg_aoa: no latch, loop, undriven or multiply driven net"

clean:
	rm -rf $(BUILD)

# One case for a mutant row: make mutant-case CASE=NAME
SELECTED = $(filter $(CASE):%,$(TESTS))

mutant-case:
	@test -n "$(CASE)" -a -n "$(SELECTED)" || { echo "FAIL aoa_$(CASE): no such case"; exit 2; }
	@$(MAKE) --no-print-directory $(BUILD)/run || { echo "FAIL aoa_$(CASE): run was not built"; exit 2; }
	@$(MAKE) --no-print-directory run-set SET="$(SELECTED)"
