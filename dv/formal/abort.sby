[tasks]
top bmc
drain bmc
fetch bmc
dma bmc
dma_cover cover

[options]
# An abort before the job starts ends it without a flush, so top and drain
# run deep enough to take aborts in the first cycles of the job as well. The
# first such abort completes in step 30.
top: mode bmc
top: depth 38
drain: mode bmc
drain: depth 36
fetch: mode bmc
fetch: depth 52
dma: mode bmc
dma: depth 21
dma_cover: mode cover
dma_cover: depth 12

[engines]
bmc: abc bmc3
cover: smtbmc --nopresat yices

[script]
top: read_slang --top abort_formal -G READY_WAIT=0 -G RESP_WAIT=0 -G ABORT_LIMIT=20 sn_pkg.sv sn_ring_if.sv sn_perf_if.sv sn_job_if.sv sn_dma_ctl_if.sv sn_op_if.sv sn_sink_if.sv sn_dma_rd_if.sv sn_dma_wr_if.sv sn_fifo.sv sn_ram_tp.sv sn_cmd.sv sn_cmd_ring.sv sn_cmd_ring_arb.sv sn_cmd_sched.sv sn_cmd_fault.sv sn_cmd_shape.sv sn_cmd_job.sv sn_cmd_rows.sv sn_cmd_layer.sv sn_dma.sv sn_dma_arb.sv sn_dma_rd.sv sn_dma_realign.sv sn_dma_wr.sv abort_unit.sv abort_slave.sv abort_formal.sv
drain: read_slang --top abort_formal -G READY_WAIT=0 -G RESP_WAIT=0 -G ABORT_LIMIT=19 sn_pkg.sv sn_ring_if.sv sn_perf_if.sv sn_job_if.sv sn_dma_ctl_if.sv sn_op_if.sv sn_sink_if.sv sn_dma_rd_if.sv sn_dma_wr_if.sv sn_fifo.sv sn_ram_tp.sv sn_cmd.sv sn_cmd_ring.sv sn_cmd_ring_arb.sv sn_cmd_sched.sv sn_cmd_fault.sv sn_cmd_shape.sv sn_cmd_job.sv sn_cmd_rows.sv sn_cmd_layer.sv sn_dma.sv sn_dma_arb.sv sn_dma_rd.sv sn_dma_realign.sv sn_dma_wr.sv abort_unit.sv abort_slave.sv abort_formal.sv
fetch: read_slang --top abort_formal -D ABORT_IN_FETCH -G READY_WAIT=1 -G RESP_WAIT=2 -G ABORT_LIMIT=40 sn_pkg.sv sn_ring_if.sv sn_perf_if.sv sn_job_if.sv sn_dma_ctl_if.sv sn_op_if.sv sn_sink_if.sv sn_dma_rd_if.sv sn_dma_wr_if.sv sn_fifo.sv sn_ram_tp.sv sn_cmd.sv sn_cmd_ring.sv sn_cmd_ring_arb.sv sn_cmd_sched.sv sn_cmd_fault.sv sn_cmd_shape.sv sn_cmd_job.sv sn_cmd_rows.sv sn_cmd_layer.sv sn_dma.sv sn_dma_arb.sv sn_dma_rd.sv sn_dma_realign.sv sn_dma_wr.sv abort_unit.sv abort_slave.sv abort_formal.sv
dma: read_slang --top abort_dma_formal -G READY_WAIT=0 -G RESP_WAIT=0 -G DRAIN_LIMIT=14 sn_pkg.sv sn_perf_if.sv sn_dma_ctl_if.sv sn_dma_rd_if.sv sn_dma_wr_if.sv sn_fifo.sv sn_ram_tp.sv sn_dma.sv sn_dma_arb.sv sn_dma_rd.sv sn_dma_realign.sv sn_dma_wr.sv abort_slave.sv abort_dma_formal.sv
dma_cover: read_slang --top abort_dma_formal -G READY_WAIT=0 -G RESP_WAIT=0 -G DRAIN_LIMIT=14 sn_pkg.sv sn_perf_if.sv sn_dma_ctl_if.sv sn_dma_rd_if.sv sn_dma_wr_if.sv sn_fifo.sv sn_ram_tp.sv sn_dma.sv sn_dma_arb.sv sn_dma_rd.sv sn_dma_realign.sv sn_dma_wr.sv abort_slave.sv abort_dma_formal.sv
top: prep -top abort_formal
drain: prep -top abort_formal
fetch: prep -top abort_formal
dma: prep -top abort_dma_formal
dma_cover: prep -top abort_dma_formal
memory_map
opt -fast
top: chformal -remove c:a_abort_drained c:a_abort_status_last
drain: chformal -remove c:a_abort_in_time
fetch: chformal -remove c:a_abort_drained c:a_abort_status_last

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
rtl/cmd/sn_cmd_ring_arb.sv
rtl/cmd/sn_cmd_sched.sv
rtl/cmd/sn_cmd_fault.sv
rtl/cmd/sn_cmd_shape.sv
rtl/cmd/sn_cmd_job.sv
rtl/cmd/sn_cmd_rows.sv
rtl/cmd/sn_cmd_layer.sv
rtl/dma/sn_dma.sv
rtl/dma/sn_dma_arb.sv
rtl/dma/sn_dma_rd.sv
rtl/dma/sn_dma_realign.sv
rtl/dma/sn_dma_wr.sv
dv/formal/abort_unit.sv
dv/formal/abort_slave.sv
dv/formal/abort_formal.sv
dv/formal/abort_dma_formal.sv
