# Unit tests of ctg_cfar and the detection-list writer.

ROOT := $(abspath ../../..)
BUILD ?= $(ROOT)/build/unit_cfar
BUILD := $(abspath $(BUILD))

VERILATOR ?= verilator
JOBS ?= $(shell nproc)
RTL ?= $(ROOT)/rtl
MODEL := $(ROOT)/dv/model
RTL_SV := $(RTL)/pkg/ctg_pkg.sv $(RTL)/cfar/ctg_cfar_pkg.sv $(wildcard $(RTL)/common/*.sv) \
	$(RTL)/cfar/ctg_cfar_adder_tree.sv $(RTL)/cfar/ctg_cfar_lines.sv $(RTL)/cfar/ctg_cfar_range.sv \
	$(RTL)/cfar/ctg_cfar_sorter.sv $(RTL)/cfar/ctg_cfar_doppler.sv $(RTL)/cfar/ctg_cfar_peak.sv \
	$(RTL)/cfar/ctg_cfar_list.sv $(RTL)/cfar/ctg_cfar.sv $(RTL)/out/ctg_out_list.sv
CHECKER_SV := $(RTL)/sva/ctg_handshake_checker.sv $(RTL)/sva/ctg_fifo_sync_checker.sv \
	$(RTL)/sva/ctg_fifo_async_checker.sv $(RTL)/sva/ctg_ram_sp_checker.sv \
	$(RTL)/sva/ctg_ram_1r1w_checker.sv $(RTL)/sva/ctg_cfar_checker.sv $(RTL)/sva/ctg_cfar_sorter_checker.sv \
	$(RTL)/sva/ctg_out_list_checker.sv $(RTL)/sva/ctg_common_bind.sv $(RTL)/sva/ctg_cfar_bind.sv $(RTL)/sva/ctg_out_list_bind.sv
MODEL_CPP := $(MODEL)/backend.cpp $(MODEL)/bfp.cpp $(MODEL)/config.cpp $(MODEL)/fft.cpp \
	$(MODEL)/output.cpp $(MODEL)/angle.cpp

VFLAGS := --cc --exe --build --build-jobs $(JOBS) --no-timing --assert \
	--x-assign unique --x-initial unique -O2 -CFLAGS -O2 -CFLAGS -I$(MODEL)

# Sources reach Verilator relative to this folder, so that the generated C++ is the same in
# every copy of the tree and the mutant copies find it in the compiler cache.
relative = $(patsubst $(ROOT)/%,../../../%,$(1))

RUN_FLAGS := +verilator+rand+reset+2

# Each test is name:arguments
TESTS := \
	ca_ca:+test=ca_ca+seed=1 \
	go_so:+test=go_so+seed=2 \
	so_go:+test=so_go+seed=3 \
	os_ranks:+test=os_ranks+seed=4 \
	os_range_go:+test=os_range_go+seed=5 \
	limits:+test=limits+seed=6 \
	limits_ca:+test=limits_ca+seed=7 \
	small_doppler:+test=small_doppler+seed=8 \
	widest_nc16:+test=widest_nc16+seed=9 \
	min_rows:+test=min_rows+seed=10 \
	min_rows_off:+test=min_rows_off+seed=11 \
	edges:+test=edges+seed=12 \
	edges_off:+test=edges_off+seed=13 \
	range_only:+test=range_only+seed=14 \
	list_one:+test=list_one+seed=15 \
	list_exact:+test=list_exact+seed=16 \
	list_over:+test=list_over+seed=17 \
	list_full:+test=list_full+seed=18 \
	list_empty:+test=list_empty+seed=25 \
	list_no_angles:+test=list_no_angles+seed=26 \
	abort:+test=abort+seed=19 \
	abort_flush:+test=abort_flush+seed=23 \
	abort_list:+test=abort_list+seed=24 \
	bad_header:+test=bad_header+seed=20 \
	throughput:+test=throughput+seed=21 \
	throughput_default:+test=throughput_default+seed=22

# Outside CI: the largest map, R = 1,024 by Nc = 256
LONG_TESTS := \
	throughput_long:+test=throughput_long+seed=31

.PHONY: test long seeds build lint elab clean mutant-test mutant-case run-set

test: build
	@$(MAKE) --no-print-directory run-set SET="$(TESTS)"

long: build
	@$(MAKE) --no-print-directory run-set SET="$(LONG_TESTS)"

# Outside CI: every CI case again on SEEDS further seeds
SEEDS ?= 40
seeds: build
	@$(MAKE) --no-print-directory run-set \
	  SET="$$(for s in $$(seq 101 $$((100 + $(SEEDS)))); do for e in $(TESTS); do \
	    n=$${e%%:*}; printf "%s " "$$n-$$s:+test=$$n+seed=$$s"; done; done)"

run-set:
	@passed=0; failed=0; \
	for entry in $(SET); do \
	  name=$${entry%%:*}; args=$${entry#*:}; \
	  if $(BUILD)/run $(RUN_FLAGS) +verilator+seed+$$(( $${#name} + 41 )) \
	       $$(echo "$$args" | sed 's/+/ +/g') > $(BUILD)/$$name.log 2>&1; then \
	    passed=$$((passed + 1)); tail -n 2 $(BUILD)/$$name.log; echo "PASS cfar_$$name"; \
	  else \
	    failed=$$((failed + 1)); tail -n 20 $(BUILD)/$$name.log; echo "FAIL cfar_$$name"; \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

build: $(BUILD)/run

$(BUILD)/run: ctg_cfar_test.cpp ctg_cfar_tb.sv $(RTL_SV) $(CHECKER_SV) $(MODEL_CPP) $(wildcard $(MODEL)/*.h)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) --Mdir $(@D) -o run --top-module ctg_cfar_tb \
	  $(call relative,$(RTL_SV) $(CHECKER_SV)) ctg_cfar_tb.sv $(abspath ctg_cfar_test.cpp) $(MODEL_CPP) \
	  > $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; exit 1; }

# Constants of the shared package that these units do not use are waived there.
OUT_SV := $(RTL)/pkg/ctg_pkg.sv $(wildcard $(RTL)/common/*.sv) $(RTL)/out/ctg_out_list.sv
OUT_CHECKER_SV := $(RTL)/sva/ctg_handshake_checker.sv $(RTL)/sva/ctg_fifo_sync_checker.sv \
	$(RTL)/sva/ctg_fifo_async_checker.sv $(RTL)/sva/ctg_ram_sp_checker.sv \
	$(RTL)/sva/ctg_ram_1r1w_checker.sv $(RTL)/sva/ctg_out_list_checker.sv \
	$(RTL)/sva/ctg_common_bind.sv $(RTL)/sva/ctg_out_list_bind.sv

lint:
	@mkdir -p $(BUILD)
	@printf '`verilator_config\nlint_off -rule UNUSEDPARAM -file "*/ctg_pkg.sv"\n' > $(BUILD)/lint.vlt
	$(VERILATOR) --lint-only -Wall $(BUILD)/lint.vlt $(RTL_SV) --top-module ctg_cfar
	$(VERILATOR) --lint-only -Wall --assert $(BUILD)/lint.vlt $(RTL_SV) $(CHECKER_SV) --top-module ctg_cfar
	slang --quiet $(RTL_SV) $(CHECKER_SV) --top ctg_cfar
	$(VERILATOR) --lint-only -Wall $(BUILD)/lint.vlt $(OUT_SV) --top-module ctg_out_list
	$(VERILATOR) --lint-only -Wall --assert $(BUILD)/lint.vlt $(OUT_SV) $(OUT_CHECKER_SV) \
	  --top-module ctg_out_list
	slang --quiet $(OUT_SV) $(OUT_CHECKER_SV) --top ctg_out_list

# Yosys on each unit alone, with the checks of the project elaboration
elab:
	@mkdir -p $(BUILD)/elab
	@for top in ctg_cfar ctg_out_list; do \
	  files="$(RTL_SV)"; [ $$top = ctg_out_list ] && files="$(OUT_SV)"; \
	  printf '%s\n' "read_slang --top $$top $$files" "hierarchy -check -top $$top" "proc" \
	    "select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr" "flatten" "opt_clean" \
	    "check -assert" "tee -o $(BUILD)/elab/$$top.stat stat" > $(BUILD)/elab/$$top.ys; \
	  if ! yosys -q -l $(BUILD)/elab/$$top.log -s $(BUILD)/elab/$$top.ys > /dev/null 2>&1; then \
	    echo "elab $$top: FAILED, see $(BUILD)/elab/$$top.log"; exit 1; fi; \
	  grep -q "Found and reported 0 problems" $(BUILD)/elab/$$top.log \
	    || { echo "elab $$top: check summary missing"; exit 1; }; \
	  echo "elab $$top: no latch, loop, undriven or multiply driven net"; \
	done

clean:
	rm -rf $(BUILD)

# The mutant runs use the whole unit set
mutant-test: test

# One case for a mutant row: make mutant-case CASE=NAME
SELECTED = $(filter $(CASE):%,$(TESTS))

mutant-case:
	@test -n "$(CASE)" -a -n "$(SELECTED)" || { echo "FAIL cfar_$(CASE): no such case"; exit 2; }
	@$(MAKE) --no-print-directory build || { echo "FAIL cfar_$(CASE): run was not built"; exit 2; }
	@$(MAKE) --no-print-directory run-set SET="$(SELECTED)"
