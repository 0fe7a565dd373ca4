# Canonicalize hook of the gate-level top test

# slang gives every instance a module of its own, so the copies of a head or
# lane are merged back into one module before their hierarchy is kept. The
# simulator then compiles each kept module once.
set before $::env(RESULTS_DIR)/1_1_gate_split.rtlil
set after $::env(RESULTS_DIR)/1_1_gate_merged.rtlil
write_rtlil $before
puts [exec $::env(PYTHON_EXE) [file join [file dirname [info script]] dedup.py] $before $after \
  --keep {*}$::env(SN_GATE_KEEP)]
design -reset
read_rtlil $after
hierarchy -check -top $::env(DESIGN_NAME)
tee -q -o $::env(REPORTS_DIR)/gate_keep.txt select -list-mod =A:keep_hierarchy
