export DESIGN_NAME     = qlb_top
export DESIGN_NICKNAME = qlb_top
export PLATFORM        = asap7

export SYN_DIR  := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export REPO_DIR := $(abspath $(SYN_DIR)/..)

# SOURCES
# The feed handler's list adds its own files to the block's, so either top can be synthesized
QLB_SOURCES := $(filter %.sv %.v,$(shell cat $(REPO_DIR)/rtl/qlb.f))
FH_SOURCES  := $(filter-out $(QLB_SOURCES),$(filter %.sv %.v,$(shell cat $(REPO_DIR)/rtl/qlb_fh.f)))
export VERILOG_FILES = $(addprefix $(REPO_DIR)/rtl/,$(QLB_SOURCES) $(FH_SOURCES)) \
                       $(REPO_DIR)/rtl/asap7/qlb_ram_asap7.sv
export VERILOG_DEFINES = -DQLB_ASAP7
export SDC_FILE        = $(SYN_DIR)/constraints.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE     =
# The strike tables loop over all 4,096 strikes, past the frontend's default unroll limit of 4,000
export SYNTH_SLANG_ARGS   = --unroll-limit=65536
# Per-pass times at the end of the log
export YOSYS_FLAGS        = -v 3 -d

# RAM MACROS
export ADDITIONAL_LEFS  = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS  = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
export CORNER        = WC
export CORNERS       = WC BC
export WC_LIB_FILES  = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES  = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
