# Sarria-NPU build and test entry points

SHELL := /bin/bash
BUILD ?= build
PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format
JOBS ?= $(shell nproc)

# Shipped builds: the full engine and the cut build used for layout
CUT_PARAMS := C_CAP=32 H_CAP=4 F_CAP=336 P_ROPE_CAP=32
RTL_F := rtl/sn_top.f
BLACKBOX := --blackboxed-module fakeram7_64x256 --blackboxed-module fakeram7_256x256
CHK_F := rtl/sn_chk.f
MODEL_F := rtl/sn_models.f

VFLAGS_SIM := --binary --timing --assert -j $(JOBS) -Wno-lint -Wno-style -Wno-fatal \
  --x-assign unique --x-initial unique -O2 -CFLAGS -O1
SIM_ARGS := +verilator+rand+reset+2 +verilator+seed+1

UNIT_TESTS := $(sort $(notdir $(patsubst %/,%,$(dir $(wildcard dv/unit/*/files.f)))))
FORMAT_FILES := $(shell find rtl dv -name '*.sv' | sort)

.PHONY: all lint lint-verilator lint-slang lint-format test model-test unit unit-all top-test mutants \
  elab clean

all: lint test elab

# Lint: Verilator -Wall and slang on both shipped builds, then the Verible format check
lint: lint-verilator lint-slang lint-format

lint-verilator:
	$(VERILATOR) --lint-only -Wall rtl/lint/verilator.vlt -f $(MODEL_F) -f $(RTL_F) -f $(CHK_F) \
	  --top-module sn_top
	$(VERILATOR) --lint-only -Wall rtl/lint/verilator.vlt -f $(MODEL_F) -f $(RTL_F) -f $(CHK_F) \
	  --top-module sn_top $(addprefix -G,$(CUT_PARAMS))

lint-slang:
	$(SLANG) --quiet --top sn_top -f $(MODEL_F) -f $(RTL_F) -f $(CHK_F)
	$(SLANG) --quiet --top sn_top -f $(MODEL_F) -f $(RTL_F) -f $(CHK_F) $(addprefix -G ,$(CUT_PARAMS))

lint-format:
	$(VERIBLE_FORMAT) --verify --inplace $(FORMAT_FILES)

# Tests: the model's own tests, the unit testbenches, then the top-level list
test: model-test unit-all top-test

model-test:
	cd dv/model && $(PYTHON) -m pytest -q -p no:cacheprovider tests

unit:
	@test -n "$(UNIT)" || { echo "usage: make unit UNIT=name"; exit 2; }
	@mkdir -p $(BUILD)/unit/$(UNIT)
	@if [ -f dv/unit/$(UNIT)/gen.py ]; then $(PYTHON) dv/unit/$(UNIT)/gen.py $(BUILD)/unit/$(UNIT); fi
	@$(VERILATOR) $(VFLAGS_SIM) --top-module tb_$(UNIT) -Mdir $(BUILD)/unit/$(UNIT)/obj \
	  -f dv/unit/$(UNIT)/files.f -o sim > $(BUILD)/unit/$(UNIT)/build.log 2>&1 || \
	  { tail -40 $(BUILD)/unit/$(UNIT)/build.log; exit 1; }
	@cd $(BUILD)/unit/$(UNIT) && ./obj/sim $(SIM_ARGS) +vectors=. > run.log 2>&1; \
	  status=$$?; tail -5 run.log; \
	  if [ $$status -eq 0 ] && grep -q "TEST PASSED" run.log; then echo "unit $(UNIT): PASS"; \
	  else echo "unit $(UNIT): FAIL"; exit 1; fi

unit-all:
	@set -e; for u in $(UNIT_TESTS); do $(MAKE) --no-print-directory unit UNIT=$$u; done

top-test:
	$(PYTHON) dv/tests/run_top.py

# Elaboration: Yosys reads the whole design through slang and must find no
# latch, combinational loop, undriven or multiply driven net
elab:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/full.log -p "read_slang --top sn_top $(BLACKBOX) -f $(MODEL_F) -f $(RTL_F); \
	  tee -o $(BUILD)/elab/full.rpt script syn/elab.ys"
	$(YOSYS) -q -l $(BUILD)/elab/cut.log -p "read_slang --top sn_top $(BLACKBOX) -f $(MODEL_F) -f $(RTL_F) \
	  $(addprefix -G ,$(CUT_PARAMS)); tee -o $(BUILD)/elab/cut.rpt script syn/elab.ys"

clean:
	rm -rf $(BUILD)

# Mutants: each row of dv/mutants/mutants.tsv whose test is listed in
# dv/mutants/enabled.txt is applied to a copy of the tree and run
mutants:
	$(PYTHON) dv/mutants/run.py --workers 4
