# Cotinga-RSP build and check targets.

BUILD ?= $(CURDIR)/build
BUILDS := head full
JOBS ?= $(shell nproc)
export BUILD JOBS

# One compiler cache for the tests and the mutant copies, inside the build folder
ifneq ($(shell command -v ccache),)
export CCACHE_DIR ?= $(BUILD)/ccache
endif

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

LINT_FLAGS := --lint-only -Wall --timing rtl/lint_waivers.vlt

.PHONY: all lint lint-format format elab test long target1 target2 target3 target4 sweep mutants mutants-draw synth synth-unit loads place pnr clean \
        formal coverage \
        $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS)) unit-test top-test model-test

all: lint elab test

# LINT

lint: $(addprefix lint-,$(BUILDS)) lint-format

# Every RTL file must be as the formatter leaves it with the project's flags.
VERIBLE_FORMAT ?= verible-verilog-format
FORMAT_FLAGS := --flagfile=rtl/verible_format.flags

lint-format:
	@command -v $(VERIBLE_FORMAT) > /dev/null || { echo "lint: $(VERIBLE_FORMAT) not found"; exit 1; }
	@status=0; \
	for file in $$(find rtl -name '*.sv' | sort); do \
	  $(VERIBLE_FORMAT) $(FORMAT_FLAGS) --verify $$file > /dev/null 2>&1 || { echo "lint: $$file is not formatted"; status=1; }; \
	done; \
	[ $$status -eq 0 ] && echo "lint format: clean"; exit $$status

# Formats every RTL file in place.
format:
	@for file in $$(find rtl -name '*.sv' | sort); do $(VERIBLE_FORMAT) $(FORMAT_FLAGS) --inplace $$file || exit 1; done

$(addprefix lint-,$(BUILDS)): lint-%:
	$(VERILATOR) $(LINT_FLAGS) -f rtl/$*.f --top-module ctg_rsp_$*
	$(VERILATOR) $(LINT_FLAGS) --assert -f rtl/$*.f -f rtl/sva_$*.f --top-module ctg_rsp_$*
	$(SLANG) --quiet -f rtl/$*.f --top ctg_rsp_$*
	$(SLANG) --quiet -f rtl/$*.f -f rtl/sva_$*.f --top ctg_rsp_$*
	@echo "lint $*: clean"

# ELABORATION

elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(BUILD)/elab
	scripts/elab.sh $* $(BUILD)/elab

# TESTS

# With coverage among the goals (make test coverage) the tests are built with coverage, so one run
# gives both the results and the counters.
COVERAGE ?= $(if $(filter coverage,$(MAKECMDGOALS)),1,0)

test:
	COVERAGE=$(COVERAGE) scripts/run_tests.sh $(BUILD)

unit-test model-test top-test:
	COVERAGE=$(COVERAGE) scripts/run_tests.sh $(BUILD) $@

long target1 target2:
	$(MAKE) -C dv/tests $@ BUILD=$(BUILD)/harness

# Latency from the last ADC sample to the detection interrupt, default frame with 1,024 detections
target4:
	$(MAKE) -C dv/tests target4 BUILD=$(BUILD)/harness

# The target is measured on the range FFT core's 18-bit output, which only its unit testbench sees.
target3:
	$(MAKE) -C dv/unit/fft target3 BUILD=$(BUILD)/unit_fft

sweep:
	$(MAKE) -C dv/unit/model sweep BUILD=$(BUILD)/model

# FORMAL

# SymbiYosys proofs of dv/formal, FORMAL_JOBS tasks at a time
FORMAL_JOBS ?= 2

formal:
	dv/formal/run.sh $(BUILD)/formal $(FORMAL_JOBS)

# COVERAGE

# Counters of the instrumented test run, merged and reported per unit
coverage: test
	dv/coverage/run.sh $(BUILD)/coverage

# MUTANTS

# New rows only: make mutants-draw UNIT=cfar CONTROL=1 DATA=1 TEST=unit/cfar:ca_ca
mutants-draw:
	scripts/mutants_draw.sh $(UNIT) $(CONTROL) $(DATA) $(TEST)

MUTANT_JOBS ?= $(shell nproc)

mutants:
	MUTANT_JOBS=$(MUTANT_JOBS) scripts/mutants_run.sh $(BUILD)/mutants

# SYNTHESIS

# make synth synthesizes the head build, make synth SYNTH_BUILD=full the full build.
SYNTH_BUILD ?= head

synth:
	DESIGN_NAME=ctg_rsp_$(SYNTH_BUILD) CTG_FILE_LIST=$(CURDIR)/rtl/$(SYNTH_BUILD).f \
	  syn/run.sh synth $(BUILD)/syn/$(SYNTH_BUILD)

# One unit alone, with the full build's sources: make synth-unit SYNTH_UNIT=ctg_dfft
# Top parameters as for make place: SYNTH_UNIT=ctg_seq SYNTH_PARAMS="FULL 1"
SYNTH_UNIT ?= ctg_dfft
SYNTH_PARAMS ?=

synth-unit:
	DESIGN_NAME=$(SYNTH_UNIT) VERILOG_TOP_PARAMS="$(SYNTH_PARAMS)" CTG_FILE_LIST=$(CURDIR)/rtl/full.f \
	  syn/run.sh synth $(BUILD)/syn/$(SYNTH_UNIT)

# Direct loads and same-cycle reach of every input of one unit: make loads LOADS_UNIT=ctg_cfar
# Top parameters as for make synth-unit: LOADS_UNIT=ctg_seq LOADS_PARAMS="FULL 1"
LOADS_UNIT ?= ctg_cfar
LOADS_PARAMS ?=

loads:
	scripts/unit_loads.sh $(LOADS_UNIT) $(BUILD)/loads/$(LOADS_UNIT) . $(call unit_list,$(LOADS_UNIT)) "$(LOADS_PARAMS)"


# One unit of the head build through placement and the flow's repair_timing: make place PLACE_UNIT=ctg_ifm
# A reduced run sets top parameters: PLACE_UNIT=ctg_adc_halfband_filter PLACE_PARAMS="LANES 1"
PLACE_UNIT ?= ctg_adc
PLACE_PARAMS ?=

# Units of the head build's stream port come from the head build's list, every other unit from the full build's.
HEAD_ONLY_UNITS := ctg_out ctg_out_packer ctg_out_sender
unit_list = $(CURDIR)/rtl/$(if $(filter $(HEAD_ONLY_UNITS),$(1)),head,full).f

place:
	DESIGN_NAME=$(PLACE_UNIT) VERILOG_TOP_PARAMS="$(PLACE_PARAMS)" CTG_FILE_LIST=$(call unit_list,$(PLACE_UNIT)) \
	  syn/run.sh place $(BUILD)/place/$(PLACE_UNIT)

# One unit through clock tree synthesis and routing: make pnr PNR_UNIT=ctg_bfp
PNR_UNIT ?= ctg_bfp
PNR_PARAMS ?=

pnr:
	DESIGN_NAME=$(PNR_UNIT) VERILOG_TOP_PARAMS="$(PNR_PARAMS)" CTG_FILE_LIST=$(call unit_list,$(PNR_UNIT)) \
	  syn/run.sh pnr $(BUILD)/pnr/$(PNR_UNIT)

# GATE-LEVEL CHECKS
# A synthesized netlist in the C++ harness (one short frame against the model) and from X in
# Icarus Verilog, outside CI. The head build's netlist from make synth is the default, and the
# top in the netlist picks the case. Another netlist: make gate GATE_NETLIST=...
GATE_NETLIST ?= $(BUILD)/syn/head/results/asap7/ctg_rsp_head/base/1_2_yosys.v

.PHONY: gate
gate:
	dv/gate/run.sh $(GATE_NETLIST) $(BUILD)/gate

clean:
	rm -rf $(BUILD)
