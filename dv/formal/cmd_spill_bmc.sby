[tasks]
bmc

[options]
mode bmc
depth 35

[engines]
abc bmc3

[script]
read_slang --top cmd_spill_formal -D NO_INVARIANTS sn_pkg.sv sn_cmd_rows.sv sn_cmd_layer.sv sn_cmd_spill_track_chk.sv cmd_spill_track.sv cmd_spill_formal.sv
prep -top cmd_spill_formal

[files]
rtl/pkg/sn_pkg.sv
rtl/cmd/sn_cmd_rows.sv
rtl/cmd/sn_cmd_layer.sv
rtl/cmd/sn_cmd_spill_track_chk.sv
dv/formal/cmd_spill_track.sv
dv/formal/cmd_spill_formal.sv
