# Unit tests of the streaming FFT core.

ROOT := $(abspath ../../..)
BUILD ?= ../../../build/unit_fft
BUILD := $(abspath $(BUILD))

VERILATOR ?= verilator
JOBS ?= $(shell nproc)
CXX := $(strip $(OBJCACHE) g++)
CXXFLAGS := -std=c++17 -O2 -Wall -Wextra
RTL ?= $(ROOT)/rtl
FFT_PKG := $(wildcard $(RTL)/fft/*_pkg.sv)
RTL_SV := $(RTL)/pkg/ctg_pkg.sv $(FFT_PKG) $(filter-out $(FFT_PKG),$(wildcard $(RTL)/fft/*.sv)) \
	$(wildcard $(RTL)/common/*.sv)
CHECKER_SV := $(RTL)/sva/ctg_handshake_checker.sv $(RTL)/sva/ctg_fifo_sync_checker.sv \
	$(RTL)/sva/ctg_fifo_async_checker.sv $(RTL)/sva/ctg_ram_sp_checker.sv \
	$(RTL)/sva/ctg_ram_1r1w_checker.sv $(RTL)/sva/ctg_common_bind.sv \
	$(wildcard $(RTL)/sva/ctg_fft_*.sv)
TB_SV := ctg_fft_core_tb.sv
TB_CPP := $(abspath ctg_fft_core_test.cpp fft_reference.cpp fft_stimulus.cpp)
TB_H := fft_reference.h fft_stimulus.h

VFLAGS := --cc --exe --build --build-jobs $(JOBS) --no-timing --assert \
	--x-assign unique --x-initial unique -O2 -CFLAGS "-O2 -std=c++17"

# Sources reach Verilator relative to this folder, so that the generated C++ is the same in
# every copy of the tree and the mutant copies find it in the compiler cache.
relative = $(patsubst $(ROOT)/%,../../../%,$(1))

RUN_FLAGS := +verilator+rand+reset+2

# Each test is name:binary:arguments, with the sizes of each build
SIZES_10 := 16 32 64 128 256 512 1024
SIZES_8 := 16 32 64 128 256
TESTS := \
	reference_float:model_check:reference \
	model_agrees:model_check:model \
	$(foreach n,$(SIZES_10),fft10_directed_n$(n):core10:+case=directed_n$(n)) \
	$(foreach n,$(SIZES_10),fft10_random_n$(n):core10:+case=random_n$(n)+blocks=40) \
	fft10_mixed_sizes:core10:+case=mixed_sizes+blocks=300 \
	fft10_gaps:core10:+case=gaps+blocks=120 \
	fft10_idle_noise:core10:+case=idle_noise+blocks=40 \
	fft10_reset:core10:+case=reset \
	fft10_target3:core10:+case=target3+tones=50 \
	$(foreach n,$(SIZES_8),fft8_directed_n$(n):core8:+case=directed_n$(n)) \
	$(foreach n,$(SIZES_8),fft8_random_n$(n):core8:+case=random_n$(n)+blocks=40) \
	fft8_mixed_sizes:core8:+case=mixed_sizes+blocks=300 \
	fft8_gaps:core8:+case=gaps+blocks=120 \
	fft8_reset:core8:+case=reset \
	size_check_min:guard:3+10 \
	size_check_max:guard:4+11 \
	size_check_order:guard:9+8

.PHONY: mutant-case run-cases test target3 build lint clean

# A binary that failed to build leaves its cases failing, not skipped.
test:
	@-$(MAKE) --no-print-directory -k build
	@$(MAKE) --no-print-directory run-cases

run-cases:
	@passed=0; failed=0; seed=0; \
	for entry in $(TESTS); do \
	  name=$${entry%%:*}; rest=$${entry#*:}; binary=$${rest%%:*}; args=$${rest#*:}; \
	  seed=$$((seed + 1)); log=$(BUILD)/$$name.log; \
	  case " $(SELECTED) " in *" $$entry "*) ;; *) continue ;; esac; \
	  if [ "$$binary" = model_check ]; then \
	    command="$(BUILD)/model_check $$args $$seed"; \
	  elif [ "$$binary" = guard ]; then \
	    command="./parameter_guard.sh $(ROOT) $$(echo "$$args" | tr '+' ' ')"; \
	  else \
	    command="$(BUILD)/$$binary/run $(RUN_FLAGS) +verilator+seed+$$((seed + 100)) \
	      $$(echo "$$args" | sed 's/+/ +/g') +seed=$$seed"; \
	  fi; \
	  if $$command > $$log 2>&1; then \
	    passed=$$((passed + 1)); sed -n '/^Target 3/,/^bit-exact/p' $$log; tail -n 1 $$log; \
	    echo "PASS $$name"; \
	  else \
	    failed=$$((failed + 1)); tail -n 24 $$log; echo "FAIL $$name"; \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

target3: $(BUILD)/core10/run
	$(BUILD)/core10/run $(RUN_FLAGS) +verilator+seed+7 +case=target3 +tones=1200 +seed=3

build: $(BUILD)/core10/run $(BUILD)/core8/run $(BUILD)/model_check

$(BUILD)/core%/run: $(TB_CPP) $(TB_H) $(TB_SV) $(RTL_SV) $(CHECKER_SV)
	@mkdir -p $(@D)
	@rm -f $@
	$(VERILATOR) $(VFLAGS) --Mdir $(@D) -o run --top-module ctg_fft_core_tb -GLOG2_MAX=$* \
	  -CFLAGS -DCTG_LOG2_MAX=$* -CFLAGS -I$(abspath .) \
	  $(call relative,$(RTL_SV) $(CHECKER_SV)) $(TB_SV) $(TB_CPP) \
	  > $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; exit 1; }

# The model's FFT is compiled here, so this folder does not depend on its build.
$(BUILD)/model_check: model_check.cpp fft_reference.cpp fft_stimulus.cpp $(TB_H) $(ROOT)/dv/model/fft.cpp $(ROOT)/dv/model/fft.h
	@mkdir -p $(@D)
	@rm -f $@
	$(CXX) $(CXXFLAGS) model_check.cpp fft_reference.cpp fft_stimulus.cpp $(ROOT)/dv/model/fft.cpp -o $@

lint:
	@mkdir -p $(BUILD)
	@printf '`verilator_config\nlint_off -rule UNUSEDPARAM -file "*/ctg_pkg.sv"\n' > $(BUILD)/lint.vlt
	$(VERILATOR) --lint-only -Wall --assert $(BUILD)/lint.vlt $(RTL_SV) $(CHECKER_SV) $(TB_SV) \
	  --top-module ctg_fft_core_tb

clean:
	rm -rf $(BUILD)

# One case for a mutant row: make mutant-case CASE=NAME
SELECTED = $(if $(CASE),$(filter $(CASE):%,$(TESTS)),$(TESTS))
MUTANT_BINARY = $(word 2,$(subst :, ,$(SELECTED)))
MUTANT_TARGET = $(if $(filter core%,$(MUTANT_BINARY)),$(BUILD)/$(MUTANT_BINARY)/run,$(if $(filter model_check,$(MUTANT_BINARY)),$(BUILD)/model_check))

mutant-case:
	@test -n "$(CASE)" -a -n "$(SELECTED)" || { echo "FAIL $(CASE): no such case"; exit 2; }
	@$(if $(MUTANT_TARGET),$(MAKE) --no-print-directory $(MUTANT_TARGET) || { echo "FAIL $(CASE): $(MUTANT_BINARY) was not built"; exit 2; })
	@$(MAKE) --no-print-directory run-cases CASE=$(CASE)
