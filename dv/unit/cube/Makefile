# Unit tests of ctg_cube.

ROOT := $(abspath ../../..)
BUILD ?= $(ROOT)/build/unit_cube
BUILD := $(abspath $(BUILD))

VERILATOR ?= verilator
RTL ?= $(ROOT)/rtl
RTL_SV := $(RTL)/pkg/ctg_pkg.sv $(RTL)/cube/ctg_cube_pkg.sv $(wildcard $(RTL)/common/*.sv) \
	$(RTL)/cube/ctg_cube_fe_in.sv $(RTL)/cube/ctg_cube_issue.sv $(RTL)/cube/ctg_cube.sv
CHECKER_SV := $(RTL)/sva/ctg_handshake_checker.sv $(RTL)/sva/ctg_fifo_sync_checker.sv \
	$(RTL)/sva/ctg_fifo_async_checker.sv $(RTL)/sva/ctg_ram_sp_checker.sv \
	$(RTL)/sva/ctg_ram_1r1w_checker.sv $(RTL)/sva/ctg_cube_checker.sv \
	$(RTL)/sva/ctg_common_bind.sv $(RTL)/sva/ctg_cube_bind.sv

VFLAGS := --cc --exe --build --build-jobs 2 --no-timing --assert \
	--x-assign unique --x-initial unique -O2 -CFLAGS -O2
RUN_FLAGS := +verilator+rand+reset+2

# Each test is name:arguments
TESTS := \
	small:+test=small+seed=1 \
	medium:+test=medium+seed=2 \
	abort:+test=abort+seed=3 \
	reset:+test=reset+seed=4 \
	default_stall:+test=default_stall+seed=5+stall_offset=0 \
	default_stall_late:+test=default_stall+seed=6+stall_offset=5000

.PHONY: mutant-test test build lint clean

test: build
	@passed=0; failed=0; \
	for entry in $(TESTS); do \
	  name=$${entry%%:*}; args=$${entry#*:}; \
	  if $(BUILD)/run $(RUN_FLAGS) +verilator+seed+$$(( $${#name} + 21 )) \
	       $$(echo "$$args" | sed 's/+/ +/g') > $(BUILD)/$$name.log 2>&1; then \
	    passed=$$((passed + 1)); tail -n 2 $(BUILD)/$$name.log; echo "PASS cube_$$name"; \
	  else \
	    failed=$$((failed + 1)); tail -n 20 $(BUILD)/$$name.log; echo "FAIL cube_$$name"; \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

build: $(BUILD)/run

$(BUILD)/run: ctg_cube_test.cpp ctg_cube_tb.sv $(RTL_SV) $(CHECKER_SV)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) --Mdir $(@D) -o run --top-module ctg_cube_tb \
	  $(RTL_SV) $(CHECKER_SV) ctg_cube_tb.sv $(abspath ctg_cube_test.cpp) \
	  > $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; exit 1; }

# Constants of the shared package that this unit does not use are waived there.
lint:
	@mkdir -p $(BUILD)
	@printf '`verilator_config\nlint_off -rule UNUSEDPARAM -file "*/ctg_pkg.sv"\n' > $(BUILD)/lint.vlt
	$(VERILATOR) --lint-only -Wall $(BUILD)/lint.vlt $(RTL_SV) --top-module ctg_cube
	$(VERILATOR) --lint-only -Wall --assert $(BUILD)/lint.vlt $(RTL_SV) $(CHECKER_SV) \
	  --top-module ctg_cube
	slang --quiet $(RTL_SV) $(CHECKER_SV) --top ctg_cube

clean:
	rm -rf $(BUILD)

# The mutant runs use the whole unit set
mutant-test: test
