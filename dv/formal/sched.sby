[tasks]
prove
bmc
cover
swap
swap_bmc

[options]
# The bounded task holds the hand-over limit, which needs the switch states to
# be counted and so is left out of the induction
prove: mode prove
prove: depth 8
bmc: mode bmc
bmc: depth 40
cover: mode cover
cover: depth 24
swap: mode prove
swap: depth 8
swap_bmc: mode bmc
swap_bmc: depth 40

[engines]
prove: smtbmc bitwuzla
bmc: smtbmc bitwuzla
cover: smtbmc yices
swap: smtbmc bitwuzla
swap_bmc: smtbmc bitwuzla

[script]
prove: read_slang --top sched_formal sn_pkg.sv sn_cmd_sched.sv sched_formal.sv
bmc: read_slang --top sched_formal -D NO_INVARIANTS sn_pkg.sv sn_cmd_sched.sv sched_formal.sv
cover: read_slang --top sched_formal -D NO_INVARIANTS sn_pkg.sv sn_cmd_sched.sv sched_formal.sv
swap: read_slang --top sched_formal -D WEIGHT_PATH sn_pkg.sv sn_cmd_sched.sv sched_formal.sv
swap_bmc: read_slang --top sched_formal -D WEIGHT_PATH -D NO_INVARIANTS sn_pkg.sv sn_cmd_sched.sv sched_formal.sv
prep -top sched_formal
prove: chformal -remove c:a_turn_in_time
swap: chformal -remove c:a_turn_in_time
swap_bmc: chformal -remove c:a_turn_in_time

[files]
rtl/pkg/sn_pkg.sv
rtl/cmd/sn_cmd_sched.sv
dv/formal/sched_formal.sv
