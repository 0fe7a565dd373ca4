[tasks]
prove_d4
prove_d3
bmc_d3
cover_d4

[options]
prove_d4: mode prove
prove_d4: depth 12
prove_d3: mode prove
prove_d3: depth 12
bmc_d3: mode bmc
bmc_d3: depth 16
cover_d4: mode cover
cover_d4: depth 16

[engines]
smtbmc bitwuzla

[script]
prove_d4: read_slang --top fifo_formal -G WIDTH=3 -G DEPTH=4 sn_fifo.sv fifo_track.sv fifo_formal.sv
prove_d3: read_slang --top fifo_formal -G WIDTH=3 -G DEPTH=3 sn_fifo.sv fifo_track.sv fifo_formal.sv
bmc_d3: read_slang --top fifo_formal -D NO_INVARIANTS -G WIDTH=3 -G DEPTH=3 sn_fifo.sv fifo_track.sv fifo_formal.sv
cover_d4: read_slang --top fifo_formal -G WIDTH=3 -G DEPTH=4 sn_fifo.sv fifo_track.sv fifo_formal.sv
prep -top fifo_formal

[files]
rtl/common/sn_fifo.sv
dv/formal/fifo_track.sv
dv/formal/fifo_formal.sv
