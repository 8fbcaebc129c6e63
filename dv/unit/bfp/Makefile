ROOT      := ../../..
BUILD     ?= $(ROOT)/build/unit_bfp
VERILATOR ?= verilator
JOBS      ?= $(shell nproc)
SEED      ?= 1

TOP     := ctg_bfp_codec_tb
SOURCES := $(ROOT)/rtl/pkg/ctg_pkg.sv \
           $(ROOT)/rtl/bfp/ctg_bfp_encoder.sv \
           $(ROOT)/rtl/bfp/ctg_bfp_decoder.sv \
           $(ROOT)/rtl/sva/ctg_handshake_checker.sv \
           $(TOP).sv
TESTS   := bfp_codec_test.cpp

.PHONY: mutant-case test clean

test: $(BUILD)/V$(TOP)
	SEED=$(SEED) CASE=$(CASE) $(BUILD)/V$(TOP)

$(BUILD)/V$(TOP): $(SOURCES) $(TESTS) waivers.vlt
	@mkdir -p $(BUILD)
	$(VERILATOR) --cc --exe --build -j $(JOBS) --assert -Wall \
	  --top-module $(TOP) --Mdir $(BUILD) -o V$(TOP) \
	  -CFLAGS "-O1 -std=c++17" waivers.vlt $(SOURCES) $(abspath $(TESTS))

clean:
	rm -rf $(BUILD)

# One case for a mutant row: make mutant-case CASE=NAME
mutant-case:
	@test -n "$(CASE)" || { echo "FAIL: no case named"; exit 2; }
	@$(MAKE) --no-print-directory $(BUILD)/V$(TOP) || { echo "FAIL $(CASE): V$(TOP) was not built"; exit 2; }
	@$(MAKE) --no-print-directory test CASE=$(CASE)
