[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 4
bmc: mode bmc
bmc: depth 36

[engines]
prove: smtbmc yices
bmc: abc bmc3

[script]
prove: read_slang --top sched_layer_formal sn_pkg.sv sn_cmd_rows.sv sn_cmd_layer.sv sn_cmd_spill_track_chk.sv cmd_spill_track.sv sched_layer_formal.sv
bmc: read_slang --top sched_layer_formal -D NO_INVARIANTS sn_pkg.sv sn_cmd_rows.sv sn_cmd_layer.sv sn_cmd_spill_track_chk.sv cmd_spill_track.sv sched_layer_formal.sv
prep -top sched_layer_formal

[files]
rtl/pkg/sn_pkg.sv
rtl/cmd/sn_cmd_rows.sv
rtl/cmd/sn_cmd_layer.sv
rtl/cmd/sn_cmd_spill_track_chk.sv
dv/formal/cmd_spill_track.sv
dv/formal/sched_layer_formal.sv
