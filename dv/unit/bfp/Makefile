ROOT      := ../../..
BUILD     ?= $(ROOT)/build/unit_bfp
VERILATOR ?= verilator
SEED      ?= 1

TOP     := ctg_bfp_codec_tb
SOURCES := $(ROOT)/rtl/pkg/ctg_pkg.sv \
           $(ROOT)/rtl/bfp/ctg_bfp_encoder.sv \
           $(ROOT)/rtl/bfp/ctg_bfp_decoder.sv \
           $(ROOT)/rtl/sva/ctg_handshake_checker.sv \
           $(TOP).sv
TESTS   := bfp_codec_test.cpp

.PHONY: mutant-test test clean

test: $(BUILD)/V$(TOP)
	SEED=$(SEED) $(BUILD)/V$(TOP)

$(BUILD)/V$(TOP): $(SOURCES) $(TESTS) waivers.vlt
	$(VERILATOR) --cc --exe --build -j 2 --assert -Wall \
	  --top-module $(TOP) --Mdir $(BUILD) -o V$(TOP) \
	  -CFLAGS "-O1 -std=c++17" waivers.vlt $(SOURCES) $(abspath $(TESTS))

clean:
	rm -rf $(BUILD)

# The mutant runs use the whole unit set
mutant-test: test
