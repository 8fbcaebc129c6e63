# Unit tests of the common library.

ROOT := $(abspath ../../..)
BUILD ?= $(ROOT)/build/unit_common
BUILD := $(abspath $(BUILD))

VERILATOR ?= verilator
JOBS ?= $(shell nproc)
RTL ?= $(ROOT)/rtl
COMMON_SV := $(wildcard $(RTL)/common/*.sv)
CHECKER_SV := $(RTL)/sva/ctg_fifo_sync_checker.sv $(RTL)/sva/ctg_fifo_async_checker.sv \
	$(RTL)/sva/ctg_ram_sp_checker.sv $(RTL)/sva/ctg_ram_1r1w_checker.sv \
	$(RTL)/sva/ctg_handshake_checker.sv $(RTL)/sva/ctg_common_bind.sv

VFLAGS := --cc --exe --build --build-jobs $(JOBS) --no-timing --assert \
	--x-assign unique --x-initial unique -O2 -CFLAGS -O2
RUN_FLAGS := +verilator+rand+reset+2

# Each test is name:build:arguments
TESTS := \
	async_adc_to_core:async_d8:+mode=adc_to_core+seed=1 \
	async_core_to_adc:async_d8:+mode=core_to_adc+seed=2 \
	async_d2_adc_to_core:async_d2:+mode=adc_to_core+seed=3 \
	async_d2_core_to_adc:async_d2:+mode=core_to_adc+seed=4 \
	async_wide_adc_to_core:async_wide_d8:+mode=adc_to_core+seed=11 \
	sync_d4:sync_d4:+depth=4+seed=5 \
	sync_d5:sync_d5:+depth=5+seed=6 \
	sync_d2:sync_d2:+depth=2+seed=7 \
	sync_wide_d5:sync_wide_d5:+depth=5+seed=10 \
	toggle_adc_to_core:toggle:+mode=adc_to_core+seed=8 \
	toggle_core_to_adc:toggle:+mode=core_to_adc+seed=9

BINARIES := async_d8 async_d2 async_wide_d8 sync_d4 sync_d5 sync_d2 sync_wide_d5 toggle

.PHONY: mutant-case test build lint clean

test: build
	@passed=0; failed=0; \
	for entry in $(SELECTED); do \
	  name=$${entry%%:*}; rest=$${entry#*:}; binary=$${rest%%:*}; args=$${rest#*:}; \
	  if $(BUILD)/$$binary/run $(RUN_FLAGS) +verilator+seed+$$(( $${#name} + 11 )) \
	       $$(echo "$$args" | sed 's/+/ +/g') > $(BUILD)/$$name.log 2>&1; then \
	    passed=$$((passed + 1)); tail -n 2 $(BUILD)/$$name.log; echo "PASS common_$$name"; \
	  else \
	    failed=$$((failed + 1)); tail -n 20 $(BUILD)/$$name.log; echo "FAIL common_$$name"; \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

build: $(addprefix $(BUILD)/,$(addsuffix /run,$(BINARIES)))

# The wide build has two groups of read copies.
$(BUILD)/async_wide_d8/run: ctg_fifo_async_test.cpp ctg_fifo_async_tb.sv $(COMMON_SV) $(CHECKER_SV)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) --Mdir $(@D) -o run --top-module ctg_fifo_async_tb \
	  -GWIDTH=64 -GLOG2_DEPTH=3 \
	  $(COMMON_SV) $(CHECKER_SV) ctg_fifo_async_tb.sv $(abspath ctg_fifo_async_test.cpp) \
	  > $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; exit 1; }

$(BUILD)/async_d%/run: ctg_fifo_async_test.cpp ctg_fifo_async_tb.sv $(COMMON_SV) $(CHECKER_SV)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) --Mdir $(@D) -o run --top-module ctg_fifo_async_tb \
	  -GLOG2_DEPTH=$(if $(filter 8,$*),3,1) \
	  $(COMMON_SV) $(CHECKER_SV) ctg_fifo_async_tb.sv $(abspath ctg_fifo_async_test.cpp) \
	  > $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; exit 1; }

# The wide build has two groups of address copies.
$(BUILD)/sync_wide_d%/run: ctg_fifo_sync_test.cpp $(COMMON_SV) $(CHECKER_SV)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) --Mdir $(@D) -o run --top-module ctg_fifo_sync \
	  -GWIDTH=64 -GDEPTH=$* \
	  $(COMMON_SV) $(CHECKER_SV) $(abspath ctg_fifo_sync_test.cpp) \
	  > $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; exit 1; }

$(BUILD)/sync_d%/run: ctg_fifo_sync_test.cpp $(COMMON_SV) $(CHECKER_SV)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) --Mdir $(@D) -o run --top-module ctg_fifo_sync \
	  -GWIDTH=32 -GDEPTH=$* \
	  $(COMMON_SV) $(CHECKER_SV) $(abspath ctg_fifo_sync_test.cpp) \
	  > $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; exit 1; }

$(BUILD)/toggle/run: ctg_sync_toggle_test.cpp ctg_sync_toggle_tb.sv $(COMMON_SV) $(CHECKER_SV)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) --Mdir $(@D) -o run --top-module ctg_sync_toggle_tb \
	  $(COMMON_SV) $(CHECKER_SV) ctg_sync_toggle_tb.sv $(abspath ctg_sync_toggle_test.cpp) \
	  > $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; exit 1; }

LINT_TOPS := ctg_ram_sp ctg_ram_1r1w ctg_sync_2ff ctg_rst_sync ctg_cross_gate ctg_sync_toggle \
	ctg_fifo_sync ctg_fifo_async ctg_clock_gate

lint:
	@for module in $(LINT_TOPS); do \
	  $(VERILATOR) --lint-only -Wall --top-module $$module $(COMMON_SV) || exit 1; \
	done
	$(VERILATOR) --lint-only -Wall --assert -I$(RTL)/common --top-module ctg_fifo_async \
	  $(COMMON_SV) $(CHECKER_SV)
	$(VERILATOR) --lint-only -Wall --assert -I$(RTL)/common --top-module ctg_fifo_sync \
	  $(COMMON_SV) $(CHECKER_SV)
	slang --quiet $(COMMON_SV) $(CHECKER_SV)

clean:
	rm -rf $(BUILD)

# One case for a mutant row: make mutant-case CASE=NAME
SELECTED = $(if $(CASE),$(filter $(CASE):%,$(TESTS)),$(TESTS))
MUTANT_BINARY = $(word 2,$(subst :, ,$(SELECTED)))

mutant-case:
	@test -n "$(CASE)" -a -n "$(SELECTED)" || { echo "FAIL $(CASE): no such case"; exit 2; }
	@$(MAKE) --no-print-directory $(BUILD)/$(MUTANT_BINARY)/run || { echo "FAIL common_$(CASE): run was not built"; exit 2; }
	@$(MAKE) --no-print-directory test CASE=$(CASE) BINARIES=$(MUTANT_BINARY)
