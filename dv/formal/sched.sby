[tasks]
prove
bmc
cover

[options]
# The bounded task holds the hand-over limit, which needs the switch states to
# be counted and so is left out of the induction
prove: mode prove
prove: depth 8
bmc: mode bmc
bmc: depth 40
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang --top sched_formal sn_pkg.sv sn_cmd_sched.sv sched_formal.sv
bmc: read_slang --top sched_formal -D NO_INVARIANTS sn_pkg.sv sn_cmd_sched.sv sched_formal.sv
cover: read_slang --top sched_formal -D NO_INVARIANTS sn_pkg.sv sn_cmd_sched.sv sched_formal.sv
prep -top sched_formal
prove: chformal -remove c:a_turn_in_time

[files]
rtl/pkg/sn_pkg.sv
rtl/cmd/sn_cmd_sched.sv
dv/formal/sched_formal.sv
