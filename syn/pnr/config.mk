# Sarria-NPU unit layout on ASAP7, one unit per run

SN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../..)
UNIT ?= csr

export PLATFORM = asap7
export DESIGN_NAME = sn_$(UNIT)
export DESIGN_NICKNAME = sn_$(UNIT)
# SN_SIZE=layout adds the layout-only sizes below, SN_SIZE=cut keeps the
# units as the cut build of sn_top instantiates them.
SN_SIZE ?= layout
ifeq ($(filter $(SN_SIZE),layout cut),)
  $(error SN_SIZE must be layout or cut)
endif
export FLOW_VARIANT = $(SN_SIZE)
export WORK_HOME ?= $(SN_ROOT)/build/pnr

# Sources
# The unit tops keep their interface ports. slang flattens each one into
# plain ports named after the interface and member (ring.enable), so no
# wrapper is needed.
export VERILOG_FILES = $(addprefix $(SN_ROOT)/,$(shell grep -v '^\s*\(//\|#\|$$\)' $(SN_ROOT)/rtl/sn_top.f))
export SDC_FILE = $(SN_ROOT)/syn/pnr/constraints.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS = --allow-toplevel-iface-ports
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Cut-build parameters, as sn_top passes them
SN_PARAMS_cmd = C_CAP 32 H_CAP 4 F_CAP 336 P_ROPE_CAP 32
SN_PARAMS_wld = F_CAP 336
SN_PARAMS_rope = P_ROPE_CAP 32
SN_PARAMS_nrm = H_CAP 4
SN_PARAMS_att = C_CAP 32
SN_PARAMS_spm = C_CAP 32 H_CAP 4 F_CAP 336
SN_PARAMS_spm_kv = C_CAP 32 H_CAP 4 F_CAP 336

# Layout-only sizes
# A unit past about 40,000 cells is laid out with fewer lanes, rows or
# heads. The parameters below exist for this build only. A built lane or row
# keeps every pipeline stage and adder width, but where lanes meet in a tree
# the nodes fed only by removed or equal lanes fold away in synthesis.
# tmx builds one of its 64 tile rows, since the shared part alone is about
# 18,700 cells (two rows came to 30,165 cells, three to 36,438)
SN_LAYOUT_tmx = BUILT_ROWS 1
# att keeps one head of four lanes, so that each first-level adder of the
# score sum still adds four different products
SN_LAYOUT_att = BUILT_HEADS 1 BUILT_LANES 4
# The K/V bank of sn_spm is laid out alone as spm_kv, at the same context and
# line width, and the spm layout leaves it out. A block has at most as many
# rows as the context, so only 16 code slots keep their maxima.
SN_LAYOUT_spm = C_CAP 16 KV_LANES 32 VEC_LANES 1 SLICE_BANKS 1 KV_BANK 0 AMAX_SLOTS 16
SN_LAYOUT_spm_kv = C_CAP 16 LINE_LANES 32
# ffn builds lane 4 alone, which reads its SIGMOID copy in stage 3 and forms
# the weight straight from the macro output (lanes 0 and 4 came to 28,964 cells)
SN_LAYOUT_ffn = COPIES 1 LOW_LANES 0
# head builds 4 of the 16 MACs of a beat in each of its two dot pipelines, one
# first-level adder of four different products, and a scale queue of 8 beats,
# one request chunk. The row post-processing (a m, the division by 127, b g)
# is laid out alone as head_post, and head passes the row dot on as its logit.
# With 8 MACs and one dot pipeline head came to 20,055 cells.
SN_LAYOUT_head = H_CAP 2 DOT_MACS 4 EMB_LANES 1 SAMPLER 0 DOT_POST 0 SCALE_DEPTH 8
# head_sample builds 8 of the 40 entries of the second row's top-40 list. The
# first list keeps all 40, and every entry has the same compare, insert and
# shift. In a generic Yosys synthesis head_sample came to 37,155 cells with
# both lists whole, against 22,609 with the one list of release 1.1.
SN_LAYOUT_head_sample = SECOND_ENTRIES 8

# sn_dma builds two of the four 32-bit words of its read and write data paths
SN_LAYOUT_dma = BUILT_WORDS 2

# sn_wld fills two of the eight 32-bit slots of each panel line, builds one
# of the four line banks, which hold the tile rows of a beat, and lands table
# reads in a queue of 8 beats instead of 16 (one read chunk at a time)
SN_LAYOUT_wld = BUILT_SLOTS 2 BUILT_BANKS 1 TBL_DEPTH 8
SN_LAYOUT_rope = BUILT_LANES 2

# The vector divider and quantize stage of sn_rnd and the RMS scale of sn_nrm
# are laid out alone as the units rnd_vdiv, rnd_quant and nrm_scale, and their
# parents leave them out. rnd keeps 32 of its 84 alpha entries (both stages
# with all entries came to 31,121 cells). rnd_quant builds two lanes so that
# the head maximum keeps one real compare.
SN_LAYOUT_rnd = BUILT_LANES 1 ALPHA_DEPTH 32 DIVIDER 0 QUANT 0
SN_LAYOUT_rnd_vdiv = BUILT_LANES 1
SN_LAYOUT_rnd_quant = BUILT_LANES 2
# sn_nrm scans lanes 0 and 1, so that the sum of squares and the scan maximum
# keep their first adder and compare, divides in lane 0 only and keeps one
# entry per queue (two read tags). Two dividing lanes with the product queues
# came to 28,068 cells.
SN_LAYOUT_nrm = BUILT_LANES 2 DIVIDE_LANES 1 SCALE 0 DIV_DEPTH 1 TAG_DEPTH 2 CTX_DEPTH 1 OUT_DEPTH 1

ifeq ($(SN_SIZE),layout)
  export VERILOG_TOP_PARAMS = $(SN_PARAMS_$(UNIT)) $(SN_LAYOUT_$(UNIT))
else
  export VERILOG_TOP_PARAMS = $(SN_PARAMS_$(UNIT))
endif

# Gate-level top test
# make gate-test sets SN_GATE. The netlists of the units below keep these
# modules, with the copies of each merged into one by dv/gate/keep.tcl, so
# that Verilator builds a head once instead of four flat copies. The hash of
# the hook's scripts is a variable so that a change to them restarts synth.
SN_GATE_KEEP_att = sn_att_head sn_att_weight sn_rnd_div127
SN_GATE_KEEP_tmx = sn_tmx_dot sn_tmx_acc
ifeq ($(SN_GATE)$(SN_SIZE),1cut)
  ifneq ($(SN_GATE_KEEP_$(UNIT)),)
    export SN_GATE_KEEP = $(SN_GATE_KEEP_$(UNIT))
    export SYNTH_CANONICALIZE_TCL = $(SN_ROOT)/dv/gate/keep.tcl
    export SN_GATE_HOOK = $(firstword $(shell cat $(SN_ROOT)/dv/gate/keep.tcl $(SN_ROOT)/dv/gate/dedup.py | sha256sum))
  endif
endif

# Memory macros
SN_MACROS = fakeram7_64x256 fakeram7_256x256 fakeram7_2048x39 fakeram7_256x32
export ADDITIONAL_LEFS = $(foreach m,$(SN_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(SN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Floorplan
# The exponent tables of the sampler and of the attention weight sit in
# macros 166.6 um tall, longer than the side of a 40% core of head_sample or
# att, so those units get a lower utilization.
CORE_UTILIZATION_head_sample = 20
CORE_UTILIZATION_att = 20
export CORE_UTILIZATION = $(or $(CORE_UTILIZATION_$(UNIT)),40)
export PLACE_DENSITY = 0.60

# Hold margin
# The fakeram libraries give the same 50 ps hold time at BC as at WC, and at
# BC a flop feeding a macro input can lose the little slack that hold repair
# left after global route. The rope tables lost 14.6 ps in detailed route, so
# rope is repaired with a margin.
HOLD_SLACK_MARGIN_rope = 30
# In spm the clock reaches the flops 275 ps (BC) to 372 ps (WC) after the
# clock port, so after CTS about 1,230 paths from input ports, whose SDC delay
# is taken from the port clock, fail hold by up to 232 ps. With the margin of
# 30 ps, repair in CTS reached the tool's cap of 20% new buffers before they
# were met. spm is therefore repaired without a margin in CTS and with 30 ps
# from global route on, and each repair may add up to 40% buffers.
HOLD_SLACK_MARGIN_spm = 30
CTS_HOLD_MARGIN_spm = 0
HOLD_BUFFER_PERCENT_spm = 40
ifneq ($(HOLD_SLACK_MARGIN_$(UNIT)),)
  export HOLD_SLACK_MARGIN = $(HOLD_SLACK_MARGIN_$(UNIT))
endif
# syn/pnr/repair_cts.tcl and syn/pnr/repair.tcl apply the two settings
# below; a unit without them runs the flow's own repair. The hash of the
# hooks is a variable so that a change to them restarts the flow.
ifneq ($(CTS_HOLD_MARGIN_$(UNIT))$(HOLD_BUFFER_PERCENT_$(UNIT)),)
  export SN_CTS_HOLD_MARGIN = $(CTS_HOLD_MARGIN_$(UNIT))
  export SN_HOLD_BUFFER_PERCENT = $(HOLD_BUFFER_PERCENT_$(UNIT))
  export PRE_CTS_TCL = $(SN_ROOT)/syn/pnr/repair_cts.tcl
  export PRE_GLOBAL_ROUTE_TCL = $(SN_ROOT)/syn/pnr/repair.tcl
  export SN_REPAIR_HOOK = $(firstword $(shell cat $(SN_ROOT)/syn/pnr/repair_cts.tcl $(SN_ROOT)/syn/pnr/repair.tcl | sha256sum))
endif

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
