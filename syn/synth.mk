# Synthesis and post-synthesis timing on ASAP7

# SYN_BUILD=cut selects the layout cut
SYN_BUILD ?= full
SYN_DIR := $(BUILD)/syn
SYN_REPORT := $(SYN_DIR)/$(SYN_BUILD)_synth.rpt

# abc hangs with a dumb terminal and a long TMPDIR, so both are set here.
ORFS := env TMPDIR=/tmp TERM=xterm SN_TIMING_REPORT=$(abspath $(SYN_REPORT)) \
  $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
  WORK_HOME=$(abspath $(SYN_DIR)) SN_BUILD=$(SYN_BUILD) NUM_CORES=3

.PHONY: synth

synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must point at OpenROAD-flow-scripts"; exit 2; }
	@mkdir -p $(SYN_DIR)
	@rm -f $(SYN_REPORT)
	$(ORFS) synth
	$(ORFS) run RUN_SCRIPT=$(abspath syn/timing.tcl) RUN_LOG_NAME_STEM=1_3_timing
	$(PYTHON) syn/check_report.py $(SYN_REPORT)
	@cat $(SYN_REPORT)
