# Unit tests of ctg_cube.

ROOT := $(abspath ../../..)
BUILD ?= $(ROOT)/build/unit_cube
BUILD := $(abspath $(BUILD))

VERILATOR ?= verilator
JOBS ?= $(shell nproc)
RTL ?= $(ROOT)/rtl
RTL_SV := $(RTL)/pkg/ctg_pkg.sv $(RTL)/cube/ctg_cube_pkg.sv $(wildcard $(RTL)/common/*.sv) \
	$(RTL)/cube/ctg_cube_fe_in.sv $(RTL)/cube/ctg_cube_issue.sv $(RTL)/cube/ctg_cube_queue.sv $(RTL)/cube/ctg_cube_wb_in.sv \
	$(RTL)/cube/ctg_cube_read.sv $(RTL)/cube/ctg_cube_write_arb.sv $(RTL)/cube/ctg_cube.sv
CHECKER_SV := $(RTL)/sva/ctg_handshake_checker.sv $(RTL)/sva/ctg_fifo_sync_checker.sv \
	$(RTL)/sva/ctg_fifo_async_checker.sv $(RTL)/sva/ctg_ram_sp_checker.sv \
	$(RTL)/sva/ctg_ram_1r1w_checker.sv $(RTL)/sva/ctg_cube_checker.sv \
	$(RTL)/sva/ctg_common_bind.sv $(RTL)/sva/ctg_cube_bind.sv \
	$(RTL)/sva/ctg_skid_buffer_checker.sv $(RTL)/sva/ctg_skid_buffer_bind.sv

VFLAGS := --cc --exe --build --build-jobs $(JOBS) --no-timing --assert \
	--x-assign unique --x-initial unique -O2 -CFLAGS -O2

# Sources reach Verilator relative to this folder, so that the generated C++ is the same in
# every copy of the tree and the mutant copies find it in the compiler cache.
relative = $(patsubst $(ROOT)/%,../../../%,$(1))

RUN_FLAGS := +verilator+rand+reset+2

# Each test is name:arguments
TESTS := \
	small:+test=small+seed=1 \
	medium:+test=medium+seed=2 \
	abort:+test=abort+seed=3 \
	reset:+test=reset+seed=4 \
	default_stall:+test=default_stall+seed=5+stall_offset=0 \
	default_stall_late:+test=default_stall+seed=6+stall_offset=5000 \
	read:+test=read+seed=7 \
	read_abort:+test=read_abort+seed=8 \
	clients:+test=clients+seed=9 \
	angle_read:+test=angle_read+seed=11 \
	priority:+test=priority+seed=12 \
	drop_late_chirps:+test=drop_late_chirps+seed=13 \
	drop_two_per_buffer:+test=drop_two_per_buffer+seed=14 \
	drop_buffer_retaken:+test=drop_buffer_retaken+seed=15 \
	default_stall_random:+test=default_stall_random+seed=10+stall_offset=1728

.PHONY: mutant-case test build lint clean stall-model stall-random-sweep

test: build
	@passed=0; failed=0; \
	for entry in $(SELECTED); do \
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
	  $(call relative,$(RTL_SV) $(CHECKER_SV)) ctg_cube_tb.sv $(abspath ctg_cube_test.cpp) \
	  > $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; exit 1; }

# Constants of the shared package that this unit does not use are waived there.
lint:
	@mkdir -p $(BUILD)
	@printf '`verilator_config\nlint_off -rule UNUSEDPARAM -file "*/ctg_pkg.sv"\n' > $(BUILD)/lint.vlt
	$(VERILATOR) --lint-only -Wall $(BUILD)/lint.vlt $(RTL_SV) --top-module ctg_cube
	$(VERILATOR) --lint-only -Wall --assert $(BUILD)/lint.vlt $(RTL_SV) $(CHECKER_SV) \
	  --top-module ctg_cube
	slang --quiet $(RTL_SV) $(CHECKER_SV) --top ctg_cube

# Backlog model of the random-stall case, about 100 s for 5,000 default frames
stall-model:
	@mkdir -p $(BUILD)
	$(CC) -O2 -Wall -o $(BUILD)/stall_backlog stall_backlog.c
	$(BUILD)/stall_backlog 5000

# Default frames with a random stall point per chirp period on more seeds, outside CI
SWEEP_SEEDS ?= 20 21 22 23 24 25 26 27 28 29 30 31 32 33 34 35
stall-random-sweep: build
	@failed=0; for seed in $(SWEEP_SEEDS); do \
	  $(BUILD)/run +verilator+rand+reset+2 +test=default_stall_random +seed=$$seed \
	    +stall_offset=$$((seed * 577)) > $(BUILD)/sweep_$$seed.log 2>&1 || failed=$$((failed + 1)); \
	  tail -n 2 $(BUILD)/sweep_$$seed.log; \
	done; echo "$$failed seeds failed"; test $$failed -eq 0

clean:
	rm -rf $(BUILD)

# One case for a mutant row: make mutant-case CASE=NAME
SELECTED = $(if $(CASE),$(filter $(CASE):%,$(TESTS)),$(TESTS))

mutant-case:
	@test -n "$(CASE)" -a -n "$(SELECTED)" || { echo "FAIL $(CASE): no such case"; exit 2; }
	@$(MAKE) --no-print-directory build || { echo "FAIL cube_$(CASE): run was not built"; exit 2; }
	@$(MAKE) --no-print-directory test CASE=$(CASE)
