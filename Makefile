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
BLACKBOX := $(addprefix --blackboxed-module ,fakeram7_64x256 fakeram7_256x256 fakeram7_2048x39 fakeram7_256x32)
CHK_F := rtl/sn_chk.f
MODEL_F := rtl/sn_models.f

VFLAGS_SIM := --binary --timing --assert -j $(JOBS) -Wno-lint -Wno-style -Wno-fatal \
  --x-assign unique --x-initial unique -O2 -CFLAGS -O1
SIM_ARGS := +verilator+rand+reset+2 +verilator+seed+1

UNIT_TESTS := $(sort $(notdir $(patsubst %/,%,$(dir $(wildcard dv/unit/*/files.f)))))

# These testbenches compile at -O0, because at -O1 the compile takes more CPU
# than the runs save
UNIT_O0 := cmd csr ffn spm
UNIT_OPT = $(if $(filter $(UNIT),$(UNIT_O0)),-CFLAGS -O0)

# COVERAGE=1 builds every test of make test with line and user coverage under
# $(BUILD)/cov and keeps the data there for make coverage-report
COVERAGE ?=
COV_VFLAGS := --coverage-line --coverage-user $(CURDIR)/dv/coverage/coverage.vlt
ifeq ($(COVERAGE),1)
UNIT_DIR = $(BUILD)/cov/unit/$(UNIT)
UNIT_VFLAGS := $(COV_VFLAGS)
SEED_COV_FILE = +verilator+coverage+file+coverage_seed$$seed.dat
TOP_ARGS := --build-dir $(BUILD)/cov/top --vflags "$(COV_VFLAGS)"
else
UNIT_DIR = $(BUILD)/unit/$(UNIT)
UNIT_VFLAGS :=
SEED_COV_FILE :=
TOP_ARGS :=
endif
FORMAT_FILES := $(shell find rtl dv -name '*.sv' | sort)

.PHONY: all lint lint-verilator lint-slang lint-format test model-test unit unit-all top-test perf accept soak mutants \
  elab clean $(addprefix unit-,$(UNIT_TESTS))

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
	@mkdir -p $(UNIT_DIR)
	@rm -f $(UNIT_DIR)/coverage*.dat
	@if [ -f dv/unit/$(UNIT)/gen.py ]; then $(PYTHON) dv/unit/$(UNIT)/gen.py $(UNIT_DIR); fi
	@echo "bind tb_$(UNIT) sn_tb_watchdog u_watchdog (.clk(clk));" > $(UNIT_DIR)/watchdog_bind.sv
	@$(VERILATOR) $(VFLAGS_SIM) $(UNIT_OPT) $(UNIT_VFLAGS) --top-module tb_$(UNIT) -Mdir $(UNIT_DIR)/obj \
	  -f dv/unit/$(UNIT)/files.f dv/unit/sn_tb_watchdog.sv $(UNIT_DIR)/watchdog_bind.sv \
	  -o sim > $(UNIT_DIR)/build.log 2>&1 || \
	  { tail -40 $(UNIT_DIR)/build.log; exit 1; }
	@# The default seed, then the extra seeds of the unit's seeds.txt, up to
	@# the first failure. With COVERAGE=1 the extra seeds write their data
	@# under their own names, so coverage.dat holds the default seed alone.
	@cd $(UNIT_DIR) && failed=0; \
	  extra="$$(grep -v '^#' $(CURDIR)/dv/unit/$(UNIT)/plusargs.txt 2>/dev/null)"; \
	  for seed in default $$(grep -v '^#' $(CURDIR)/dv/unit/$(UNIT)/seeds.txt 2>/dev/null); do \
	    if [ $$seed = default ]; then log=run.log; args="$(SIM_ARGS)"; \
	    else log=run_seed$$seed.log; \
	      args="$(filter-out +verilator+seed+%,$(SIM_ARGS)) +verilator+seed+$$seed +seed=$$seed"; \
	      args="$$args $(SEED_COV_FILE)"; fi; \
	    ./obj/sim $$args $$extra +vectors=. > $$log 2>&1; status=$$?; \
	    if [ $$status -eq 0 ] && grep -q "TEST PASSED" $$log; then echo "seed $$seed: passed"; \
	    else tail -5 $$log; echo "seed $$seed: failed"; failed=1; break; fi; \
	  done; \
	  if [ $$failed -eq 0 ]; then echo "unit $(UNIT): PASS"; else echo "unit $(UNIT): FAIL"; exit 1; fi

# UNIT_JOBS units at a time, each unit's output kept together. The longest
# builds start first so that they do not run alone at the end.
UNIT_JOBS ?= 1
UNIT_FIRST := $(foreach unit,spm cmd,$(filter $(unit),$(UNIT_TESTS)))

unit-all:
	@$(MAKE) --no-print-directory -j $(UNIT_JOBS) --output-sync=target \
	  $(addprefix unit-,$(UNIT_FIRST) $(filter-out $(UNIT_FIRST),$(UNIT_TESTS)))

$(addprefix unit-,$(UNIT_TESTS)): unit-%:
	@$(MAKE) --no-print-directory unit UNIT=$*

top-test:
	$(PYTHON) dv/tests/run_top.py $(TOP_ARGS)

# Performance measurements at the maximum shape, outside CI (long runs)
perf:
	$(PYTHON) dv/tests/run_top.py --tests dv/tests/perf_tests.txt --build-dir $(BUILD)/perf --timeout 7200; \
	  status=$$?; $(PYTHON) dv/tests/perf_report.py --build-dir $(BUILD)/perf && exit $$status

# Acceptance at the reference shape and three synthetic shapes up to the
# maximum, outside CI (close to three hours with JOBS=2)
accept:
	$(PYTHON) dv/tests/run_top.py --tests dv/tests/accept_tests.txt --build-dir $(BUILD)/accept \
	  --timeout 14400 -j $(JOBS)

# Random jobs drawn from SOAK_SEED against the model, outside CI
SOAK_SEED ?= 1
SOAK_COUNT ?= 20
SOAK_RINGS ?= 0.25

soak:
	@mkdir -p $(BUILD)/soak
	$(PYTHON) dv/tests/soak.py --seed $(SOAK_SEED) --count $(SOAK_COUNT) \
	  --rings-share $(SOAK_RINGS) --out $(BUILD)/soak/soak_tests.txt
	$(PYTHON) dv/tests/run_top.py --tests $(BUILD)/soak/soak_tests.txt --build-dir $(BUILD)/soak \
	  --seed $(SOAK_SEED) --timeout 3600 -j $(JOBS)

# Elaboration: Yosys reads the whole design through slang and must find no
# latch, combinational loop, undriven or multiply driven net. Each build is
# read twice, flattened and then with the flags of the synthesis flow. The
# second read keeps the hierarchy, and slang has failed there on code that
# the flattened read took. It also runs the part of syn/elab.ys from the hier
# label on, which finds loops that cross module boundaries. A read peaks near
# 7 GB, so two run at a time.
SYN_READ := -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions
ELAB_JOBS ?= 2
ELAB_READS := full cut full_keep cut_keep
ELAB_FLAGS_full :=
ELAB_FLAGS_cut := $(addprefix -G ,$(CUT_PARAMS))
ELAB_FLAGS_full_keep := $(SYN_READ)
ELAB_FLAGS_cut_keep := $(SYN_READ) $(addprefix -G ,$(CUT_PARAMS))
ELAB_PART_full := :hier
ELAB_PART_cut := :hier
ELAB_PART_full_keep :=
ELAB_PART_cut_keep :=

.PHONY: $(addprefix elab-,$(ELAB_READS))

elab:
	@mkdir -p $(BUILD)/elab
	@$(MAKE) --no-print-directory -j $(ELAB_JOBS) $(addprefix elab-,$(ELAB_READS))

$(addprefix elab-,$(ELAB_READS)): elab-%:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/$*.log -p "read_slang --no-proc $(ELAB_FLAGS_$*) --top sn_top $(BLACKBOX) \
	  -f $(MODEL_F) -f $(RTL_F); tee -o $(BUILD)/elab/$*.rpt script syn/elab.ys $(ELAB_PART_$*)"

clean:
	rm -rf $(BUILD)

# Mutants: each row of dv/mutants/mutants.tsv whose test is listed in
# dv/mutants/enabled.txt is applied to a copy of the tree and run
MUTANT_WORKERS ?= 4
MUTANT_BUILD_JOBS ?= 2

mutants:
	$(PYTHON) dv/mutants/run.py --workers $(MUTANT_WORKERS) --build-jobs $(MUTANT_BUILD_JOBS)

SBY ?= sby
FORMAL_OUT_W := 20 8
FORMAL_JOBS ?= 4
FORMAL_TIME_LIMIT ?= 900
FORMAL_RUN := SBY=$(SBY) $(PYTHON) dv/formal/run.py --out $(BUILD)/formal --jobs $(FORMAL_JOBS) \
  --time-limit $(FORMAL_TIME_LIMIT)

FORMAL_SIM_JOBS ?= 2

.PHONY: formal formal-all formal-prove formal-planted formal-sim formal-start

# Formal: every task of every dv/formal/*.sby must pass, every planted bug in
# dv/formal/planted.tsv must make its task fail, the divider comparison also
# runs in simulation over every 12-bit operand pair, and the start state of the
# fill abort proof must not depend on the first token. The tasks and the
# planted bugs share one pool, and the simulation builds beside it with
# FORMAL_SIM_JOBS compile jobs.
formal:
	@$(MAKE) --no-print-directory -j3 formal-all formal-sim formal-start JOBS=$(FORMAL_SIM_JOBS)

formal-all:
	$(FORMAL_RUN) all

formal-prove:
	$(FORMAL_RUN) prove

formal-planted:
	$(FORMAL_RUN) planted

formal-start:
	YOSYS=$(YOSYS) $(PYTHON) dv/formal/abort_start_tokens.py --out $(BUILD)/formal/abort_start_tokens

formal-sim:
	@set -e; for width in $(FORMAL_OUT_W); do \
	  dir=$(BUILD)/formal/tb_out$$width; mkdir -p $$dir; \
	  $(VERILATOR) $(VFLAGS_SIM) --top-module tb_div_equiv -GOUT_W=$$width -Mdir $$dir/obj \
	    -f dv/formal/files.f -o sim > $$dir/build.log 2>&1 || { tail -40 $$dir/build.log; exit 1; }; \
	  status=0; $$dir/obj/sim $(SIM_ARGS) > $$dir/run.log 2>&1 || status=$$?; tail -5 $$dir/run.log; \
	  if [ $$status -eq 0 ] && grep -q "TEST PASSED" $$dir/run.log; then echo "formal-sim OUT_W=$$width: PASS"; \
	  else echo "formal-sim OUT_W=$$width: FAIL"; exit 1; fi; \
	done

# Coverage: the top-level list and every unit test with line and user
# coverage, merged and checked against dv/coverage/cover_points.txt
COV_JOBS ?= $(JOBS)

.PHONY: coverage coverage-report

coverage:
	$(PYTHON) dv/coverage/report.py --build-dir $(BUILD)/cov -j $(COV_JOBS) --unit-vflags "$(VFLAGS_SIM)"

# The same merge and checks on the data of make test COVERAGE=1, with no run
coverage-report:
	$(PYTHON) dv/coverage/report.py --build-dir $(BUILD)/cov --report-only

# Synthesis and post-synthesis timing, outside CI
include syn/synth.mk
include syn/pnr.mk
