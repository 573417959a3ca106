# OpenROAD flow configuration. LANES and SPM_KB select the build: make pnr
# runs the layout build (2, 16), make synth the shipped build (8, 128).
PROJECT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
LANES ?= 2
SPM_KB ?= 16

export PLATFORM = asap7
export DESIGN_NAME = tmx_top
export DESIGN_NICKNAME = tmx_l$(LANES)_s$(SPM_KB)

export VERILOG_FILES := $(shell python3 $(PROJECT_DIR)/syn/flist.py $(PROJECT_DIR)/rtl/tmx.f)
export VERILOG_INCLUDE_DIRS = $(PROJECT_DIR)/rtl/include
export VERILOG_DEFINES = -D TMX_MACROS
export VERILOG_TOP_PARAMS = LANES $(LANES) SPM_KB $(SPM_KB)
export SDC_FILE = $(PROJECT_DIR)/syn/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Every array over 4,096 bits is an ASAP7 macro behind the RAM wrappers, so
# the flow's memory limit stays at its 4,096 bits
export SYNTH_MEMORY_MAX_BITS = 4096
export SYNTH_HIERARCHICAL = 1

# SRAM macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_128x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_128x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE :=

export CORE_UTILIZATION = 35
export PLACE_DENSITY = 0.55

# Hold repair aims 5 ps past zero, because the clock tree's delay buffers
# can leave an input-to-register hold path a fraction of a picosecond short
# after repair at a zero margin. A larger margin adds hold buffers, and the
# hold repair of tmx_seq and tmx_spm, whose endpoints short of hold are
# mostly input-to-register paths, reaches the flow's buffer limit at 20 ps
# and at 5 ps alike.
export HOLD_SLACK_MARGIN = 5
