# Sarria-NPU build and test entry points

SHELL := /bin/bash
BUILD ?= build
PYTHON ?= python3
VERILATOR ?= verilator
JOBS ?= $(shell nproc)

VFLAGS_SIM := --binary --timing --assert -j $(JOBS) -Wno-lint -Wno-style -Wno-fatal \
  --x-assign unique --x-initial unique -O2 -CFLAGS -O1
SIM_ARGS := +verilator+rand+reset+2 +verilator+seed+1

UNIT_TESTS := $(notdir $(patsubst %/,%,$(dir $(wildcard dv/unit/*/files.f))))

.PHONY: all lint test elab unit unit-all model-test clean

all: lint test elab

# Unit testbench: dv/unit/NAME/files.f lists the sources, tb_NAME is the top,
# and an optional gen.py writes vectors into the build folder first.
unit:
	@test -n "$(UNIT)" || { echo "usage: make unit UNIT=name"; exit 2; }
	@mkdir -p $(BUILD)/unit/$(UNIT)
	@if [ -f dv/unit/$(UNIT)/gen.py ]; then $(PYTHON) dv/unit/$(UNIT)/gen.py $(BUILD)/unit/$(UNIT); fi
	$(VERILATOR) $(VFLAGS_SIM) --top-module tb_$(UNIT) -Mdir $(BUILD)/unit/$(UNIT)/obj \
	  -f dv/unit/$(UNIT)/files.f -o sim > $(BUILD)/unit/$(UNIT)/build.log 2>&1 || \
	  { tail -40 $(BUILD)/unit/$(UNIT)/build.log; exit 1; }
	cd $(BUILD)/unit/$(UNIT) && ./obj/sim $(SIM_ARGS) +vectors=. | tee run.log
	@grep -q "TEST PASSED" $(BUILD)/unit/$(UNIT)/run.log

unit-all:
	@set -e; for u in $(UNIT_TESTS); do $(MAKE) --no-print-directory unit UNIT=$$u; done

clean:
	rm -rf $(BUILD)
