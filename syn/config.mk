CZA_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

export DESIGN_NAME ?= cza_acl_top
export PLATFORM = asap7

# the file list is read at run time so that rtl/cza_acl.f stays the only list
CZA_FILE_LIST ?= $(CZA_ROOT)/rtl/cza_acl.f
export VERILOG_FILES ?= $(addprefix $(CZA_ROOT)/,$(shell sed -e 's|//.*||' -e 's|\#.*||' $(CZA_FILE_LIST)))
export VERILOG_DEFINES = -D CZA_ASAP7_MACROS
export SDC_FILE = $(CZA_ROOT)/syn/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# the bank dispatcher's probe-count trees unroll past the front end's default limit of 4,000
export SYNTH_SLANG_ARGS = --unroll-limit=1000000

# the overflow CAM entries (64 x 658 bits) are flops because every entry is searched in every
# cycle, and they are the largest array left outside the RAM wrappers
export SYNTH_MEMORY_MAX_BITS = 42112
export ADDER_MAP_FILE =

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2
