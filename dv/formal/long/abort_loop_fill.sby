# The abort proof of a fill in the job loop. It did not finish within the
# time limit of make formal, so make formal-long runs it on its own.

[tasks]
fill proof

[options]
proof: mode bmc
fill: depth 150

[engines]
proof: abc bmc3

[script]
fill: read_slang --top abort_formal -G LOOP_PHASE=4 -G DONE_WAIT=4 -G READY_WAIT=0 -G RESP_WAIT=0 -G ABORT_LIMIT=24 sn_pkg.sv sn_ring_if.sv sn_perf_if.sv sn_job_if.sv sn_dma_ctl_if.sv sn_op_if.sv sn_sink_if.sv sn_dma_rd_if.sv sn_dma_wr_if.sv sn_fifo.sv sn_ram_tp.sv sn_cmd.sv sn_cmd_ring.sv sn_cmd_fault.sv sn_cmd_shape.sv sn_cmd_job.sv sn_cmd_layer.sv sn_dma.sv sn_dma_arb.sv sn_dma_rd.sv sn_dma_realign.sv sn_dma_wr.sv abort_unit.sv abort_slave.sv abort_formal.sv
prep -top abort_formal
memory_map
opt -fast

[files]
rtl/pkg/sn_pkg.sv
rtl/if/sn_ring_if.sv
rtl/if/sn_perf_if.sv
rtl/if/sn_job_if.sv
rtl/if/sn_dma_ctl_if.sv
rtl/if/sn_op_if.sv
rtl/if/sn_sink_if.sv
rtl/if/sn_dma_rd_if.sv
rtl/if/sn_dma_wr_if.sv
rtl/common/sn_fifo.sv
rtl/common/sn_ram_tp.sv
rtl/cmd/sn_cmd.sv
rtl/cmd/sn_cmd_ring.sv
rtl/cmd/sn_cmd_fault.sv
rtl/cmd/sn_cmd_shape.sv
rtl/cmd/sn_cmd_job.sv
rtl/cmd/sn_cmd_layer.sv
rtl/dma/sn_dma.sv
rtl/dma/sn_dma_rd.sv
rtl/dma/sn_dma_realign.sv
rtl/dma/sn_dma_arb.sv
rtl/dma/sn_dma_wr.sv
dv/formal/abort_unit.sv
dv/formal/abort_slave.sv
dv/formal/abort_formal.sv
