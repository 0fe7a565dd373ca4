# Sarria-NPU synthesis on ASAP7

SN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
SN_BUILD ?= full

export PLATFORM = asap7
export DESIGN_NAME = sn_top
export DESIGN_NICKNAME = sn_top
export FLOW_VARIANT = $(SN_BUILD)
export WORK_HOME = $(SN_ROOT)/build/syn

# Sources
export VERILOG_FILES = $(addprefix $(SN_ROOT)/,$(shell grep -v '^\s*\(//\|#\|$$\)' $(SN_ROOT)/rtl/sn_top.f))
export SDC_FILE = $(SN_ROOT)/syn/constraints.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export YOSYS_FLAGS = -v 3 -t

# Hierarchy
# Mapped as one flat netlist, abc did not finish the full build in over an
# hour. The keep list in synth_keep.tcl splits it into one abc run per unit
# and per large block, and timing.tcl still times the whole netlist.
export SYNTH_CANONICALIZE_TCL = $(SN_ROOT)/syn/synth_keep.tcl

# abc script
# The speed script had not finished one attention head (about 200k gates)
# when the area script had mapped it in under five minutes, so we use the
# area script. It still maps against the clock period and sizes for delay.
export ABC_AREA = 1

# Layout cut with the array and lanes at full size
ifeq ($(SN_BUILD),cut)
  export VERILOG_TOP_PARAMS = C_CAP 32 H_CAP 4 F_CAP 336 P_ROPE_CAP 32
else ifneq ($(SN_BUILD),full)
  $(error SN_BUILD must be full or cut)
endif

# Keep the adder map empty. The flow then skips extract_fa and abc maps the
# adders together with the surrounding logic.
export ADDER_MAP_FILE =

# Memory macros
SN_MACROS = fakeram7_64x256 fakeram7_256x256 fakeram7_2048x39 fakeram7_256x32
export ADDITIONAL_LEFS = $(foreach m,$(SN_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(SN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
