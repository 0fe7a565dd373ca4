[tasks]
bmc
cover

[options]
# The first parked abort can come in step 10 and completes within 27 cycles
bmc: mode bmc
bmc: depth 50
cover: mode cover
cover: depth 24

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --top sched_ring_formal sn_pkg.sv sn_dma_rd_if.sv sn_dma_wr_if.sv sn_cmd_ring.sv sn_cmd_ring_arb.sv sn_cmd_fault.sv sched_wr_slave.sv sched_ring_formal.sv
prep -top sched_ring_formal

[files]
rtl/pkg/sn_pkg.sv
rtl/if/sn_dma_rd_if.sv
rtl/if/sn_dma_wr_if.sv
rtl/cmd/sn_cmd_ring.sv
rtl/cmd/sn_cmd_ring_arb.sv
rtl/cmd/sn_cmd_fault.sv
dv/formal/sched_wr_slave.sv
dv/formal/sched_ring_formal.sv
