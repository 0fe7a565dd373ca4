# Aborts inside the job loop, one bounded proof and one cover task per phase (the fill proof is in long/)

[tasks]
matmul proof
attend proof
spill proof
logits proof
matmul_cover cover
attend_cover cover
spill_cover cover
fill_cover cover
logits_cover cover

[options]
proof: mode bmc
cover: mode cover
matmul: depth 92
attend: depth 101
spill: depth 95
logits: depth 121
matmul_cover: depth 90
matmul_cover: skip 63
attend_cover: depth 99
attend_cover: skip 72
spill_cover: depth 93
spill_cover: skip 66
fill_cover: depth 148
fill_cover: skip 121
logits_cover: depth 119
logits_cover: skip 92

[engines]
proof: abc bmc3
cover: smtbmc --nopresat yices

[script]
matmul: read_slang --top abort_formal -G LOOP_PHASE=1 -G DONE_WAIT=4 -G READY_WAIT=0 -G RESP_WAIT=0 -G ABORT_LIMIT=24 sn_pkg.sv sn_ring_if.sv sn_perf_if.sv sn_job_if.sv sn_dma_ctl_if.sv sn_op_if.sv sn_sink_if.sv sn_dma_rd_if.sv sn_dma_wr_if.sv sn_fifo.sv sn_ram_tp.sv sn_cmd.sv sn_cmd_ring.sv sn_cmd_fault.sv sn_cmd_shape.sv sn_cmd_job.sv sn_cmd_layer.sv sn_dma.sv sn_dma_arb.sv sn_dma_rd.sv sn_dma_realign.sv sn_dma_wr.sv abort_unit.sv abort_slave.sv abort_formal.sv
matmul_cover: read_slang --top abort_formal -G LOOP_PHASE=1 -G DONE_WAIT=4 -G READY_WAIT=0 -G RESP_WAIT=0 -G ABORT_LIMIT=24 sn_pkg.sv sn_ring_if.sv sn_perf_if.sv sn_job_if.sv sn_dma_ctl_if.sv sn_op_if.sv sn_sink_if.sv sn_dma_rd_if.sv sn_dma_wr_if.sv sn_fifo.sv sn_ram_tp.sv sn_cmd.sv sn_cmd_ring.sv sn_cmd_fault.sv sn_cmd_shape.sv sn_cmd_job.sv sn_cmd_layer.sv sn_dma.sv sn_dma_arb.sv sn_dma_rd.sv sn_dma_realign.sv sn_dma_wr.sv abort_unit.sv abort_slave.sv abort_formal.sv
attend: read_slang --top abort_formal -G LOOP_PHASE=2 -G DONE_WAIT=4 -G READY_WAIT=0 -G RESP_WAIT=0 -G ABORT_LIMIT=24 sn_pkg.sv sn_ring_if.sv sn_perf_if.sv sn_job_if.sv sn_dma_ctl_if.sv sn_op_if.sv sn_sink_if.sv sn_dma_rd_if.sv sn_dma_wr_if.sv sn_fifo.sv sn_ram_tp.sv sn_cmd.sv sn_cmd_ring.sv sn_cmd_fault.sv sn_cmd_shape.sv sn_cmd_job.sv sn_cmd_layer.sv sn_dma.sv sn_dma_arb.sv sn_dma_rd.sv sn_dma_realign.sv sn_dma_wr.sv abort_unit.sv abort_slave.sv abort_formal.sv
attend_cover: read_slang --top abort_formal -G LOOP_PHASE=2 -G DONE_WAIT=4 -G READY_WAIT=0 -G RESP_WAIT=0 -G ABORT_LIMIT=24 sn_pkg.sv sn_ring_if.sv sn_perf_if.sv sn_job_if.sv sn_dma_ctl_if.sv sn_op_if.sv sn_sink_if.sv sn_dma_rd_if.sv sn_dma_wr_if.sv sn_fifo.sv sn_ram_tp.sv sn_cmd.sv sn_cmd_ring.sv sn_cmd_fault.sv sn_cmd_shape.sv sn_cmd_job.sv sn_cmd_layer.sv sn_dma.sv sn_dma_arb.sv sn_dma_rd.sv sn_dma_realign.sv sn_dma_wr.sv abort_unit.sv abort_slave.sv abort_formal.sv
spill: read_slang --top abort_formal -G LOOP_PHASE=3 -G DONE_WAIT=4 -G READY_WAIT=0 -G RESP_WAIT=0 -G ABORT_LIMIT=24 sn_pkg.sv sn_ring_if.sv sn_perf_if.sv sn_job_if.sv sn_dma_ctl_if.sv sn_op_if.sv sn_sink_if.sv sn_dma_rd_if.sv sn_dma_wr_if.sv sn_fifo.sv sn_ram_tp.sv sn_cmd.sv sn_cmd_ring.sv sn_cmd_fault.sv sn_cmd_shape.sv sn_cmd_job.sv sn_cmd_layer.sv sn_dma.sv sn_dma_arb.sv sn_dma_rd.sv sn_dma_realign.sv sn_dma_wr.sv abort_unit.sv abort_slave.sv abort_formal.sv
spill_cover: read_slang --top abort_formal -G LOOP_PHASE=3 -G DONE_WAIT=4 -G READY_WAIT=0 -G RESP_WAIT=0 -G ABORT_LIMIT=24 sn_pkg.sv sn_ring_if.sv sn_perf_if.sv sn_job_if.sv sn_dma_ctl_if.sv sn_op_if.sv sn_sink_if.sv sn_dma_rd_if.sv sn_dma_wr_if.sv sn_fifo.sv sn_ram_tp.sv sn_cmd.sv sn_cmd_ring.sv sn_cmd_fault.sv sn_cmd_shape.sv sn_cmd_job.sv sn_cmd_layer.sv sn_dma.sv sn_dma_arb.sv sn_dma_rd.sv sn_dma_realign.sv sn_dma_wr.sv abort_unit.sv abort_slave.sv abort_formal.sv
fill_cover: read_slang --top abort_formal -G LOOP_PHASE=4 -G DONE_WAIT=4 -G READY_WAIT=0 -G RESP_WAIT=0 -G ABORT_LIMIT=24 sn_pkg.sv sn_ring_if.sv sn_perf_if.sv sn_job_if.sv sn_dma_ctl_if.sv sn_op_if.sv sn_sink_if.sv sn_dma_rd_if.sv sn_dma_wr_if.sv sn_fifo.sv sn_ram_tp.sv sn_cmd.sv sn_cmd_ring.sv sn_cmd_fault.sv sn_cmd_shape.sv sn_cmd_job.sv sn_cmd_layer.sv sn_dma.sv sn_dma_arb.sv sn_dma_rd.sv sn_dma_realign.sv sn_dma_wr.sv abort_unit.sv abort_slave.sv abort_formal.sv
logits: read_slang --top abort_formal -G LOOP_PHASE=5 -G DONE_WAIT=4 -G READY_WAIT=0 -G RESP_WAIT=0 -G ABORT_LIMIT=24 sn_pkg.sv sn_ring_if.sv sn_perf_if.sv sn_job_if.sv sn_dma_ctl_if.sv sn_op_if.sv sn_sink_if.sv sn_dma_rd_if.sv sn_dma_wr_if.sv sn_fifo.sv sn_ram_tp.sv sn_cmd.sv sn_cmd_ring.sv sn_cmd_fault.sv sn_cmd_shape.sv sn_cmd_job.sv sn_cmd_layer.sv sn_dma.sv sn_dma_arb.sv sn_dma_rd.sv sn_dma_realign.sv sn_dma_wr.sv abort_unit.sv abort_slave.sv abort_formal.sv
logits_cover: read_slang --top abort_formal -G LOOP_PHASE=5 -G DONE_WAIT=4 -G READY_WAIT=0 -G RESP_WAIT=0 -G ABORT_LIMIT=24 sn_pkg.sv sn_ring_if.sv sn_perf_if.sv sn_job_if.sv sn_dma_ctl_if.sv sn_op_if.sv sn_sink_if.sv sn_dma_rd_if.sv sn_dma_wr_if.sv sn_fifo.sv sn_ram_tp.sv sn_cmd.sv sn_cmd_ring.sv sn_cmd_fault.sv sn_cmd_shape.sv sn_cmd_job.sv sn_cmd_layer.sv sn_dma.sv sn_dma_arb.sv sn_dma_rd.sv sn_dma_realign.sv sn_dma_wr.sv abort_unit.sv abort_slave.sv abort_formal.sv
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
