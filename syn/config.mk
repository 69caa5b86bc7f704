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

# every module is kept and mapped by ABC on its own, because the flat run spent more than an
# hour in ABC on about a million gates; the slang front end gives each instance its own
# module, so the 32 H3 units and 16 banks are still mapped one by one
export SYNTH_HIERARCHICAL ?= 1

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

# layout, one unit per run
export CORE_UTILIZATION ?= 40
export CORE_MARGIN ?= 2
export PLACE_DENSITY ?= 0.55
export HOLD_SLACK_MARGIN ?= 10
export NUM_CORES ?= 3
export PRE_CTS_TCL = $(CZA_ROOT)/syn/hold_repair.tcl

# units whose inputs reach RAM macro pins through little logic. the macros' hold time of 50 ps
# at BC leaves those paths within a few ps of zero after routing, so the repair before routing
# aims at 25 ps (cza_touched_list ended at -3.4 ps after a repair to 10)
ifneq ($(filter cza_touched_list cza_bloom_filter cza_default_table cza_entry_compare,$(DESIGN_NAME)),)
export HOLD_SLACK_MARGIN = 25
endif

# the flow's CTS arguments plus -no_insertion_delay, which puts the RAM macros on the same tree
# as the flip-flops. by default CTS builds them a tree of their own and pads the faster tree
# with delay buffers sized from placement estimates, although the fakeram Liberty gives the
# macros no internal clock delay to balance against
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -no_insertion_delay
export PRE_GLOBAL_ROUTE_TCL = $(CZA_ROOT)/syn/hold_repair.tcl

# at 40 percent the hold buffers on the slot RAM write data found no free sites next to the macros
ifeq ($(DESIGN_NAME),cza_entry_compare)
export CORE_UTILIZATION = 30
endif

# the core is sized for the 1,700 port bits rather than the cells, and the entry flops and
# compare logic are spread out to ease pin access on M2
ifeq ($(DESIGN_NAME),cza_overflow_cam)
export CORE_UTILIZATION = 25
export PLACE_DENSITY = 0.45
endif

# about 4,000 port bits, so the core is sized for the pins rather than the cells
ifeq ($(DESIGN_NAME),cza_cmd_processor)
export CORE_UTILIZATION = 25
endif

# pieces of the command processor and the update engine, each at shipped parameters. the die
# edge holds about ten pin slots per micron, so the pin-heavy ones get a core sized for their
# ports (cleanup 7,211 port bits on 8,209 cells, bank channel 7,590 on 14,711, CAM lookup 1,484
# on 4,742, command decode 1,472, whose pins did not fit at 7 percent, cleanup at 3 percent with a
# 627 um die perimeter against 692 um needed). the router's memory grows with the die, and the
# bank channel's 274 um die at 2 percent ran out of memory at 23.5 GB, so these cores are no
# larger than their pins need
ifeq ($(DESIGN_NAME),cza_cleanup)
export CORE_UTILIZATION = 2.4
endif
ifeq ($(DESIGN_NAME),cza_bank_channel)
export CORE_UTILIZATION = 4
endif
ifeq ($(DESIGN_NAME),cza_cam_lookup)
export CORE_UTILIZATION = 25
endif
ifeq ($(DESIGN_NAME),cza_cmd_decode)
export CORE_UTILIZATION = 5
endif
ifneq ($(filter cza_init_walk cza_generation,$(DESIGN_NAME)),)
export CORE_UTILIZATION = 10
endif

# units too large for one layout run are built smaller; -G replaces the whole configuration
# struct, so every field is given, and the rows default to the shipped 512
cza_cfg = cza_pkg::cza_cfg_t'{tuples:$(1), banks:$(2), rows:$(or $(4),512), cam_entries:$(3), \
  bloom_words:128, queue_depth:8, reorder_entries:64, update_interval:16, \
  touched_records:512, relocation_depth:3, default_sets:4096, cmd_fifo_words:64, \
  rsp_fifo_entries:16}

CFG_cza_mask_hash = $(call cza_cfg,2,16,64)
CFG_cza_bloom_filter = $(call cza_cfg,4,16,64)
CFG_cza_bank_dispatch = $(call cza_cfg,2,2,64)
CFG_cza_reorder_resolve = $(call cza_cfg,32,4,64)
CFG_cza_overflow_cam = $(call cza_cfg,32,16,4)
CFG_cza_update_engine = $(call cza_cfg,8,4,16)
CFG_cza_bloom_counters = $(call cza_cfg,4,2,4)
CFG_cza_cmd_processor = $(call cza_cfg,4,2,4)

# the Bloom counters at 4 tuples, four counter macros, with clock tree clusters of at most 20 um
# instead of 50, because at 8 tuples the macros' clock pins hung on long leaf wires and took
# the clock long after the flip-flops
ifeq ($(DESIGN_NAME),cza_bloom_counters)
export CTS_ARGS += -sink_clustering_max_diameter 20
endif

# the entry compare at 256 rows, four slot macros instead of eight, because detailed routing
# of the shipped 512 rows on a 298 um die ran out of memory
CFG_cza_entry_compare = $(call cza_cfg,32,16,64,256)

# connection-tracking flow table: its own file list for cza_ct_top and every cza_ct_ unit
ifneq ($(filter cza_ct_%,$(DESIGN_NAME)),)
CZA_FILE_LIST = $(CZA_ROOT)/rtl/ct/cza_ct.f
endif

# flow table units and bank pieces at the shipped build; the pin-heavy ones get a core sized
# for their ports (bank issue 2,452 port bits, update 7,952, event buffer 3,785, command
# processor 7,567)
ifeq ($(DESIGN_NAME),cza_ct_bank_issue)
export CORE_UTILIZATION = 8
endif
ifeq ($(DESIGN_NAME),cza_ct_bank_update)
export CORE_UTILIZATION = 4
endif
ifeq ($(DESIGN_NAME),cza_ct_bank_events)
export CORE_UTILIZATION = 30
endif
ifeq ($(DESIGN_NAME),cza_ct_cmd_proc)
export CORE_UTILIZATION = 4
endif

# flow table units built smaller, with two banks; every other field is the shipped value
cza_ct_cfg = cza_ct_pkg::cza_ct_cfg_t'{banks:$(1), rows:256, queue_depth:8, inflight:64, \
  result_fifo_depth:8, event_buffer_depth:8, event_fifo_entries:64, cmd_fifo_words:64, \
  rsp_fifo_words:64}

CFG_cza_ct_dispatch = $(call cza_ct_cfg,2)
CFG_cza_ct_events = $(call cza_ct_cfg,2)

# reduced builds of both blocks
ifneq ($(CFG_$(DESIGN_NAME)),)
export VERILOG_TOP_PARAMS = CFG {$(CFG_$(DESIGN_NAME))}
endif

ifeq ($(DESIGN_NAME),cza_ct_events)
export CORE_UTILIZATION = 30
endif

# one bank channel of the lookup dispatcher at shipped parameters, 2,673 port bits on 21,024
# cells (2,992 um2). the ports need about 270 um of die edge and a core at 40 percent gives
# about 360 um, so the core is sized for the cells. above about 75 percent the pins no longer fit
ifeq ($(DESIGN_NAME),cza_dispatch_channel)
export CORE_UTILIZATION = 40
endif

# pieces of the flow table's bank engine at the shipped build. the read stage holds the twelve
# way RAM macros, and the forwarding piece is one way's rows, laid out once for both ways.
# the die edge holds about ten pin slots per micron, so each core is sized for its ports
# (read 13,353 port bits, forward 7,547, stages 3,719, retire 1,370)
ifeq ($(DESIGN_NAME),cza_ct_bank_read)
export CORE_UTILIZATION = 30
endif
ifeq ($(DESIGN_NAME),cza_ct_bank_forward)
export CORE_UTILIZATION = 8
endif
ifeq ($(DESIGN_NAME),cza_ct_bank_stages)
export CORE_UTILIZATION = 12
endif
ifeq ($(DESIGN_NAME),cza_ct_bank_retire)
export CORE_UTILIZATION = 30
endif

# register block and hash pieces at the shipped build, each core sized for its ports: one matrix
# slice 3,486 port bits on 20,872 cells (2,717 um2), the keyed hash 7,227 on 15,875 (2,147 um2),
# the command decoder 852 on 528 cells (42 um2)
ifeq ($(DESIGN_NAME),cza_ct_hash_matrix)
export CORE_UTILIZATION = 28
endif
ifeq ($(DESIGN_NAME),cza_ct_hash)
export CORE_UTILIZATION = 5
endif
ifeq ($(DESIGN_NAME),cza_ct_cmd_decode)
export CORE_UTILIZATION = 9
endif

# pieces of the flow table's relocation at the shipped build, each core sized for its ports
# (resident 7,091 port bits on 1,594.7 um2, levels 5,569 on 2,213.7, far rows of one way 3,777
# on 765.3, steps 2,392 on 407.6); the search, 765 port bits on 1,130.2 um2, keeps the default
ifeq ($(DESIGN_NAME),cza_ct_relocate_resident)
export CORE_UTILIZATION = 4
endif
ifeq ($(DESIGN_NAME),cza_ct_relocate_levels)
export CORE_UTILIZATION = 9
endif
ifeq ($(DESIGN_NAME),cza_ct_relocate_far)
export CORE_UTILIZATION = 7
endif
ifeq ($(DESIGN_NAME),cza_ct_relocate_steps)
export CORE_UTILIZATION = 10
endif
