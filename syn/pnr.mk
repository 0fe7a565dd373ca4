# Unit place and route on ASAP7, outside CI

# Roughly smallest first
PNR_UNITS := csr cmd nrm_scale rnd_vdiv head_post rnd_quant dma wld rope head_sample spm_kv spm head nrm ffn rnd att tmx
PNR_DIR := $(BUILD)/pnr
PNR_CORES ?= 2
SN_SIZE ?= layout

# abc hangs under a dumb terminal or a long inherited TMPDIR, so it gets a
# real TERM and a temporary folder in the build tree.
PNR_TMPDIR = $(abspath $(PNR_DIR))/tmp
PNR_ORFS = mkdir -p $(PNR_TMPDIR) && env TMPDIR=$(PNR_TMPDIR) TERM=xterm $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/pnr/config.mk) WORK_HOME=$(abspath $(PNR_DIR)) UNIT=$(1) \
  NUM_CORES=$(PNR_CORES) SN_SIZE=$(SN_SIZE)
PNR_REPORT = $(abspath $(PNR_DIR))/sn_$(1).rpt
PNR_LOGS = $(abspath $(PNR_DIR))/logs/asap7/sn_$(1)/$(SN_SIZE)

# Stale results
# The flow rebuilds a stage only from file times and never sees a change of
# config.mk or of a flow variable. stamp.py therefore compares the unit's flow
# variables and the content of its config, SDC and RTL with the stamp kept
# beside its results, and removes the unit's folders of this size on a change.
PNR_STAMP_VARS := $(sort $(shell sed -nE 's/^\s*(export\s+)?([A-Za-z_][A-Za-z0-9_]*)\s*[:?+]?=.*/\2/p' syn/pnr/config.mk) \
  DESIGN_CONFIG SDC_FILE VERILOG_FILES VERILOG_INCLUDE_DIRS RESULTS_DIR LOG_DIR REPORTS_DIR OBJECTS_DIR)
PNR_FRESH = set -o pipefail; $(call PNR_ORFS,$(1)) $(addprefix print-,$(PNR_STAMP_VARS)) | \
  $(PYTHON) syn/pnr/stamp.py sn_$(1) $(SN_SIZE) $(PNR_STAMP_VARS)

.PHONY: pnr pnr-unit

pnr:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must point at OpenROAD-flow-scripts"; exit 2; }
	@failed=""; for unit in $(if $(UNIT),$(UNIT),$(PNR_UNITS)); do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) pnr-unit UNIT=$$unit || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr failed:$$failed"; exit 1; fi

pnr-unit:
	@test -n "$(filter $(UNIT),$(PNR_UNITS))" || { echo "UNIT must be one of $(PNR_UNITS)"; exit 2; }
	@mkdir -p $(PNR_DIR)
	@rm -f $(call PNR_REPORT,$(UNIT))
	@$(call PNR_FRESH,$(UNIT))
	$(call PNR_ORFS,$(UNIT)) route
	$(call PNR_ORFS,$(UNIT)) run RUN_SCRIPT=$(abspath syn/pnr/check.tcl) RUN_LOG_NAME_STEM=5_4_check \
	  SN_PNR_REPORT=$(call PNR_REPORT,$(UNIT))
	$(PYTHON) syn/pnr/check_pnr.py $(call PNR_REPORT,$(UNIT)) $(call PNR_LOGS,$(UNIT))/5_2_route.json

# Netlist X check
# Icarus warns "sorry" about specify paths in the ASAP7 sequential cell file.
# They only carry timing, so we keep those lines out of a failed build log.
XCHECK_UNIT ?= csr
XCHECK_DIR = $(PNR_DIR)/xcheck_$(XCHECK_UNIT)
XCHECK_NETLIST = $(abspath $(PNR_DIR))/results/asap7/sn_$(XCHECK_UNIT)/$(SN_SIZE)/1_2_yosys.v
XCHECK_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*.v)
IVERILOG ?= iverilog
VVP ?= vvp

.PHONY: pnr-xcheck

pnr-xcheck:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must point at OpenROAD-flow-scripts"; exit 2; }
	@test -n "$(XCHECK_CELLS)" || { echo "no ASAP7 cell models under FLOW_HOME"; exit 2; }
	@mkdir -p $(XCHECK_DIR)
	@$(call PNR_FRESH,$(XCHECK_UNIT))
	$(call PNR_ORFS,$(XCHECK_UNIT)) synth
	$(PYTHON) syn/pnr/xcheck.py $(XCHECK_NETLIST) sn_$(XCHECK_UNIT) $(XCHECK_DIR)/tb_xcheck.v
	@$(IVERILOG) -g2012 -o $(XCHECK_DIR)/sim $(XCHECK_DIR)/tb_xcheck.v $(XCHECK_NETLIST) \
	  $(shell grep -v '^\s*\(//\|#\|$$\)' $(MODEL_F)) $(XCHECK_CELLS) > $(XCHECK_DIR)/build.log 2>&1 || \
	  { grep -v sorry $(XCHECK_DIR)/build.log; exit 1; }
	@$(VVP) -n $(XCHECK_DIR)/sim > $(XCHECK_DIR)/run.log 2>&1; status=$$?; tail -4 $(XCHECK_DIR)/run.log; \
	  if [ $$status -eq 0 ] && grep -q "XCHECK PASSED" $(XCHECK_DIR)/run.log; then \
	    echo "pnr-xcheck $(XCHECK_UNIT): PASS"; \
	  else echo "pnr-xcheck $(XCHECK_UNIT): FAIL"; exit 1; fi

# Port-to-port paths
# The unit SDC leaves a combinational path from an input port to an output
# port no time, so every such path of the synthesized unit must be in
# port_paths.txt with its budget.
STA ?= sta
PORTS_LOG = $(PNR_DIR)/ports_$(1).log
PORTS_REPORT = $(abspath $(PNR_DIR))/ports_$(1).rpt

.PHONY: pnr-ports pnr-ports-unit

pnr-ports:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must point at OpenROAD-flow-scripts"; exit 2; }
	@failed=""; for unit in $(if $(UNIT),$(UNIT),$(PNR_UNITS)); do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) pnr-ports-unit UNIT=$$unit || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr-ports failed:$$failed"; exit 1; fi

pnr-ports-unit:
	@test -n "$(filter $(UNIT),$(PNR_UNITS))" || { echo "UNIT must be one of $(PNR_UNITS)"; exit 2; }
	@mkdir -p $(PNR_DIR)
	@rm -f $(call PORTS_REPORT,$(UNIT))
	@$(call PNR_FRESH,$(UNIT))
	$(call PNR_ORFS,$(UNIT)) synth
	@libs="$$($(call PNR_ORFS,$(UNIT)) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')"; \
	  test -n "$$libs" || { echo "no WC libraries from the flow"; exit 2; }; \
	  env SN_UNIT=$(UNIT) SN_PORTS_LIBS="$$libs" \
	    SN_PORTS_NETLIST=$(abspath $(PNR_DIR))/results/asap7/sn_$(UNIT)/$(SN_SIZE)/1_2_yosys.v \
	    SN_PORTS_SDC=$(abspath syn/pnr/constraints.sdc) SN_PORTS_ALLOW=$(abspath syn/pnr/port_paths.txt) \
	    SN_PORTS_REPORT=$(call PORTS_REPORT,$(UNIT)) \
	    $(STA) -no_init -no_splash -exit syn/pnr/ports.tcl > $(call PORTS_LOG,$(UNIT)) 2>&1; status=$$?; \
	  if [ -f $(call PORTS_REPORT,$(UNIT)) ]; then cat $(call PORTS_REPORT,$(UNIT)); fi; \
	  grep -E '^(ports |Error)' $(call PORTS_LOG,$(UNIT)); \
	  if [ $$status -eq 0 ] && [ -f $(call PORTS_REPORT,$(UNIT)) ]; then echo "pnr-ports $(UNIT): PASS"; \
	  else echo "pnr-ports $(UNIT): FAIL"; exit 1; fi

# Gate-level top test
# Each unit's cut-size netlist in turn replaces its RTL in the cut build of
# sn_top, which then runs the short reference-shape test of gate_tests.txt.
# The unit's own bound checkers are left out of that build, because the
# modules they bind to are no longer inside it.
GATE_UNITS := csr cmd dma wld nrm ffn head rope rnd spm att tmx
GATE_UNIT ?= csr cmd dma wld
GATE_DIR = $(BUILD)/gate
GATE_TIMEOUT ?= 7200
# The C++ of a netlist model is compiled at -O0. At the default -Os the
# compiler takes most of a build, and the test itself runs for seconds.
GATE_VFLAGS ?= -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 --stats

.PHONY: gate-test gate-unit

# The modules that a unit's netlist keeps (SN_GATE_KEEP in config.mk) are
# built by Verilator as hierarchical blocks, each in its own run. Verilator
# scopes every instance of a module that stays in one build, and a single
# build of the att netlist passed 5 GB. Those builds run make with one job,
# because under make -j Verilator 5.052 verilates a block twice at once, once
# for each target of its rule.
gate-unit: export SN_GATE = 1

# tmx keeps its dot array and accumulators for synthesis only, which then
# peaks at 5.1 GB where a flat synthesis was killed at 5.9 GB. Neither
# module is repeated, so its netlist is built in one Verilator run, which
# peaks at 7.2 GB and spends most of its 29 to 38 minutes choosing what to
# inline. As blocks, the first run kept 3.4 GB from parsing the whole netlist
# while the dot array was verilated, and the dot array's own run was killed
# at 3.8 GB after 1.6 minutes, long before its conversion was done.
GATE_ONE_RUN := tmx
GATE_BLOCKS = $(if $(filter $(GATE_UNIT),$(GATE_ONE_RUN)),,$$($(call PNR_ORFS,$(GATE_UNIT)) print-SN_GATE_KEEP | sed -n 's/^SN_GATE_KEEP: //p'))

gate-test:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must point at OpenROAD-flow-scripts"; exit 2; }
	@failed=""; for unit in $(GATE_UNIT); do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) gate-unit GATE_UNIT=$$unit SN_SIZE=cut || \
	    failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "gate-test failed:$$failed"; exit 1; fi

gate-unit:
	@test -n "$(filter $(GATE_UNIT),$(GATE_UNITS))" || { echo "GATE_UNIT must be among $(GATE_UNITS)"; exit 2; }
	@test "$(SN_SIZE)" = cut || { echo "gate-unit needs SN_SIZE=cut"; exit 2; }
	@test -n "$(XCHECK_CELLS)" || { echo "no ASAP7 cell models under FLOW_HOME"; exit 2; }
	@mkdir -p $(GATE_DIR)/$(GATE_UNIT)
	@$(call PNR_FRESH,$(GATE_UNIT))
	$(call PNR_ORFS,$(GATE_UNIT)) synth
	@params="$$($(call PNR_ORFS,$(GATE_UNIT)) print-VERILOG_TOP_PARAMS | sed -n 's/^VERILOG_TOP_PARAMS: //p')"; \
	  keep="$(GATE_BLOCKS)"; \
	  $(PYTHON) dv/gate/wrap.py $(GATE_UNIT) $(abspath $(PNR_DIR))/results/asap7/sn_$(GATE_UNIT)/cut/1_2_yosys.v \
	    $(GATE_DIR)/$(GATE_UNIT) --params "$$params" --hier $$keep --cells $(XCHECK_CELLS)
	@keep="$(GATE_BLOCKS)"; \
	  start=$$(date +%s); \
	  $(PYTHON) dv/tests/run_top.py --tests dv/gate/gate_tests.txt --build-dir $(GATE_DIR)/$(GATE_UNIT) \
	    --sources $(GATE_DIR)/$(GATE_UNIT)/files.f -j $(JOBS) --timeout $(GATE_TIMEOUT) \
	    --vflags "$(GATE_VFLAGS)$${keep:+ --hierarchical --build-jobs 1}"; \
	  status=$$?; \
	  echo "gate-test $(GATE_UNIT): $$(( $$(date +%s) - start )) s in all"; \
	  grep -h "Verilator: Walltime" $(GATE_DIR)/$(GATE_UNIT)/cut/build.log; \
	  if [ $$status -eq 0 ]; then echo "gate-test $(GATE_UNIT): PASS"; \
	  else echo "gate-test $(GATE_UNIT): FAIL"; exit 1; fi
