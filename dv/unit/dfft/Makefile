# Unit tests of ctg_dfft.

ROOT := $(abspath ../../..)
BUILD ?= $(ROOT)/build/unit_dfft
BUILD := $(abspath $(BUILD))

VERILATOR ?= verilator
JOBS ?= $(shell nproc)
SLANG ?= slang
RTL ?= $(ROOT)/rtl
MODEL := $(ROOT)/dv/model
FFT_SV := $(RTL)/fft/ctg_fft_pkg.sv $(RTL)/fft/ctg_fft_twiddle_pkg.sv \
	$(filter-out %_pkg.sv,$(wildcard $(RTL)/fft/*.sv))
RTL_SV := $(RTL)/pkg/ctg_pkg.sv $(FFT_SV) $(wildcard $(RTL)/common/*.sv) $(RTL)/bfp/ctg_bfp_encoder.sv \
	$(addprefix $(ROOT)/,$(shell cat $(RTL)/dfft/ctg_dfft.f))
CHECKER_SV := $(RTL)/sva/ctg_handshake_checker.sv $(RTL)/sva/ctg_fifo_sync_checker.sv \
	$(RTL)/sva/ctg_fifo_async_checker.sv $(RTL)/sva/ctg_ram_sp_checker.sv \
	$(RTL)/sva/ctg_ram_1r1w_checker.sv $(RTL)/sva/ctg_common_bind.sv \
	$(RTL)/sva/ctg_fft_normalize_checker.sv $(RTL)/sva/ctg_fft_core_checker.sv \
	$(RTL)/sva/ctg_dfft_checker.sv $(RTL)/sva/ctg_dfft_bind.sv \
	$(RTL)/sva/ctg_skid_buffer_checker.sv $(RTL)/sva/ctg_skid_buffer_bind.sv \
	$(RTL)/sva/ctg_window_table_checker.sv $(RTL)/sva/ctg_window_table_bind.sv
TB_CPP := $(abspath ctg_dfft_test.cpp) $(MODEL)/fft.cpp $(MODEL)/bfp.cpp

VFLAGS := --cc --exe --build --build-jobs $(JOBS) --no-timing --assert \
	--x-assign unique --x-initial unique -O2 -CFLAGS "-O2 -std=c++17 -I$(MODEL)"

# Sources reach Verilator relative to this folder, so that the generated C++ is the same in
# every copy of the tree and the mutant copies find it in the compiler cache.
relative = $(patsubst $(ROOT)/%,../../../%,$(1))

RUN_FLAGS := +verilator+rand+reset+2

# Each test is name:arguments
TESTS := \
	small:+test=small+seed=1 \
	small_seed2:+test=small+seed=11 \
	wide:+test=wide+seed=2 \
	middle:+test=middle+seed=3 \
	saturate:+test=saturate+seed=4 \
	errors:+test=errors+seed=5 \
	middle_seed2:+test=middle+seed=13 \
	abort:+test=abort+seed=6 \
	stall:+test=stall+seed=9 \
	budget:+test=budget+seed=7 \
	budget_default:+test=budget_default+seed=8

.PHONY: mutant-test mutant-case test build lint elab clean

define run_suite
	@passed=0; failed=0; \
	for entry in $(1); do \
	  name=$${entry%%:*}; args=$${entry#*:}; \
	  if $(BUILD)/run $(RUN_FLAGS) +verilator+seed+$$(( $${#name} + 31 )) \
	       $$(echo "$$args" | sed 's/+/ +/g') > $(BUILD)/$$name.log 2>&1; then \
	    passed=$$((passed + 1)); grep '^phase' $(BUILD)/$$name.log; echo "PASS dfft_$$name"; \
	  else \
	    failed=$$((failed + 1)); tail -n 24 $(BUILD)/$$name.log; echo "FAIL dfft_$$name"; \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0
endef

# A testbench that failed to build leaves every case failing, not skipped.
test:
	@-$(MAKE) --no-print-directory build
	$(call run_suite,$(TESTS))

build: $(BUILD)/run

$(BUILD)/run: ctg_dfft_test.cpp ctg_dfft_tb.sv $(RTL_SV) $(CHECKER_SV) $(MODEL)/fft.cpp $(MODEL)/fft.h \
		$(MODEL)/bfp.cpp $(MODEL)/bfp.h
	@mkdir -p $(@D)
	@rm -f $@
	$(VERILATOR) $(VFLAGS) --Mdir $(@D) -o run --top-module ctg_dfft_tb \
	  $(call relative,$(RTL_SV) $(CHECKER_SV)) ctg_dfft_tb.sv $(TB_CPP) \
	  > $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; exit 1; }

# Constants of the shared package that this unit does not use are waived there.
lint:
	@mkdir -p $(BUILD)
	@printf '`verilator_config\nlint_off -rule UNUSEDPARAM -file "*/ctg_pkg.sv"\n' > $(BUILD)/lint.vlt
	$(VERILATOR) --lint-only -Wall $(BUILD)/lint.vlt $(RTL_SV) --top-module ctg_dfft
	$(VERILATOR) --lint-only -Wall --assert $(BUILD)/lint.vlt $(RTL_SV) $(CHECKER_SV) \
	  --top-module ctg_dfft
	$(SLANG) --quiet $(RTL_SV) $(CHECKER_SV) --top ctg_dfft

clean:
	rm -rf $(BUILD)

# The mutant runs use the whole unit set
mutant-test: test

# One case for a mutant row: make mutant-case CASE=NAME
SELECTED = $(filter $(CASE):%,$(TESTS))

mutant-case:
	@test -n "$(CASE)" -a -n "$(SELECTED)" || { echo "FAIL dfft_$(CASE): no such case"; exit 2; }
	@$(MAKE) --no-print-directory build || { echo "FAIL dfft_$(CASE): run was not built"; exit 2; }
	$(call run_suite,$(SELECTED))

# Yosys elaboration of the unit alone, with the checks of the project's elab target
elab:
	@mkdir -p $(BUILD)/elab
	@printf '%s\n' "read_slang --top ctg_dfft $(RTL_SV)" "hierarchy -check -top ctg_dfft" "proc" \
	  'select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr' "flatten" "opt_clean" "check -assert" \
	  "tee -o $(BUILD)/elab/ctg_dfft_stat.txt stat" > $(BUILD)/elab/ctg_dfft.ys
	@cd $(ROOT) && yosys -q -l $(BUILD)/elab/ctg_dfft.log -s $(BUILD)/elab/ctg_dfft.ys > /dev/null 2>&1 || \
	  { echo "elab ctg_dfft: FAILED, see $(BUILD)/elab/ctg_dfft.log"; \
	    grep -E "Warning|ERROR|Error" $(BUILD)/elab/ctg_dfft.log | head -30; exit 1; }
	@grep -q "Found and reported 0 problems" $(BUILD)/elab/ctg_dfft.log || \
	  { echo "elab ctg_dfft: check summary missing"; exit 1; }
	@echo "elab ctg_dfft: no latch, loop, undriven or multiply driven net"
