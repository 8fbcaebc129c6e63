export PLATFORM        = asap7
export DESIGN_NAME     ?= ctg_rsp_head
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

CTG_ROOT      := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
CTG_FILE_LIST ?= $(CTG_ROOT)/rtl/head.f

# SOURCES
# The file list holds one path a line, from the repository root, as the lint and simulation
# tools read it. Checkers under rtl/sva are left out because synthesis ignores assertions
# and their bind statements.
CTG_LIST_LINES := $(shell sed -e 's://.*::' -e 's:\#.*::' $(CTG_FILE_LIST) 2> /dev/null)

ifeq ($(strip $(CTG_LIST_LINES)),)
  $(error file list $(CTG_FILE_LIST) is missing or empty)
endif
ifneq ($(filter -%,$(CTG_LIST_LINES)),)
  $(error file list $(CTG_FILE_LIST) holds options that synthesis does not read)
endif

ctg_path = $(if $(filter /%,$(1)),$(1),$(CTG_ROOT)/$(1))
CTG_LIST_FILES := $(foreach file,$(filter-out +%,$(CTG_LIST_LINES)),$(call ctg_path,$(file)))
CTG_INCLUDE_DIRS := $(foreach dir,$(patsubst +incdir+%,%,$(filter +incdir+%,$(CTG_LIST_LINES))), \
                      $(call ctg_path,$(dir)))

CTG_MACRO_WRAPPERS := $(CTG_ROOT)/rtl/common/ctg_ram_sp_macro.sv \
                      $(CTG_ROOT)/rtl/common/ctg_ram_1r1w_macro.sv

export VERILOG_FILES = $(filter-out $(CTG_ROOT)/rtl/sva/% $(CTG_MACRO_WRAPPERS),$(CTG_LIST_FILES)) \
                       $(CTG_MACRO_WRAPPERS)
export VERILOG_INCLUDE_DIRS = $(CTG_INCLUDE_DIRS)
export VERILOG_DEFINES = +define+CTG_ASAP7_MACROS
export SDC_FILE        = $(CTG_ROOT)/syn/constraint.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# Inferred memories above 4,096 bits must be ROMs, because the RAM wrappers send every larger
# RAM to a macro. The twiddle ROMs of the range FFT (512 x 17 bits) are the largest and are
# built from logic, so the flow limit is raised to them and run.sh checks the RAMs on their own.
export SYNTH_MEMORY_MAX_BITS = 8704

# An empty adder map keeps extracted adders out of the ASAP7 FAx1 and HAxp5 cells and leaves
# them to ABC.
export ADDER_MAP_FILE =

# UNITS
# A build keeps each unit as its own module through synthesis, so the cell statistics give
# cells and area per unit. Slang names a module after its instance, and a name that does not
# exist stops synthesis.
CTG_FRONT_UNITS := tmg adc ifm rfft bfp seq
CTG_END_UNITS := $(if $(filter ctg_rsp_full,$(DESIGN_NAME)),cube dfft cfar aoa out_list,out)
ifneq ($(filter ctg_rsp_head ctg_rsp_full,$(DESIGN_NAME)),)
  export SYNTH_KEEP_MODULES = \
    $(foreach unit,$(CTG_FRONT_UNITS),ctg_$(unit)$$$(DESIGN_NAME).u_front.u_$(unit)) \
    $(foreach unit,$(CTG_END_UNITS),ctg_$(unit)$$$(DESIGN_NAME).u_$(unit))
endif

# RAM MACROS
# Every macro that the RAM wrappers can choose is listed, used or not, so a change of RAM
# shape never needs an edit here.
CTG_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 \
             fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS = $(foreach macro,$(CTG_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(CTG_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
# The macros have one Liberty view, so it serves both corners.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export MACRO_PLACE_HALO  = 2 2
export CORE_UTILIZATION ?= 40

# CLOCK TREE
# The macros' Liberty views carry no clock insertion delay, so the flow's default of a
# separate macro tree padded to the average register latency gains nothing here. That
# default left the packet buffer of ctg_out up to 82 ps short of hold at its write pins.
# Without insertion delay handling the macros are sinks of the one tree with the registers,
# but their heavy clock pins still arrive about 240 ps after the registers' at BC.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -no_insertion_delay

# HOLD REPAIR
# The register files require 50 ps of hold at both corners, slightly more than the clock to
# output time of a flop at BC, so a write pin fed straight from a flop misses hold by about
# 2 ps even with ideal clocks. Repair after clock tree synthesis and global routing aims
# 10 ps above zero, so the extracted parasitics of the routed design do not undo it.
export HOLD_SLACK_MARGIN = 10
