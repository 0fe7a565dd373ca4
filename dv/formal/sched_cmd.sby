[tasks]
bmc
ops
ops_bmc
ops_cover

[options]
# The first layer park comes in step 20 and its swap by step 24, so 36 steps
# hold a park, a whole switch and the first cycles of the other session's turn
bmc: mode bmc
bmc: depth 36
# With the layer sequencer as built even the fastest job parks only in step
# 58, too late for a bounded run with free inputs, so the switch properties
# rest on the induction. The bounded task reaches the first table load of
# each ring. The cover runs that fastest job on both rings and reaches the
# save in step 62, the swap in 67, and after the abort of ring 1 the table
# reload in 81 and the restore in 83.
ops: mode prove
ops: depth 4
ops_bmc: mode bmc
ops_bmc: depth 24
ops_cover: mode cover
ops_cover: depth 100

[engines]
bmc: abc bmc3
ops: smtbmc yices
ops_bmc: abc bmc3
ops_cover: smtbmc yices

[script]
bmc: read_slang --top sched_cmd_formal -G WAIT=0 --blackboxed-module sn_cmd_layer --blackboxed-module sn_cmd_shape sn_pkg.sv sn_ring_if.sv sn_perf_if.sv sn_job_if.sv sn_dma_ctl_if.sv sn_op_if.sv sn_sink_if.sv sn_dma_rd_if.sv sn_dma_wr_if.sv sn_ram_tp.sv sn_cmd.sv sn_cmd_ring.sv sn_cmd_ring_arb.sv sn_cmd_sched.sv sn_cmd_fault.sv sn_cmd_shape.sv sn_cmd_job.sv sn_cmd_rows.sv sn_cmd_layer.sv abort_unit.sv sched_wr_slave.sv sched_cmd_formal.sv
ops: read_slang --top sched_cmd_formal -G WAIT=0 -D LAYER_BUILT --blackboxed-module sn_cmd_shape sn_pkg.sv sn_ring_if.sv sn_perf_if.sv sn_job_if.sv sn_dma_ctl_if.sv sn_op_if.sv sn_sink_if.sv sn_dma_rd_if.sv sn_dma_wr_if.sv sn_ram_tp.sv sn_cmd.sv sn_cmd_ring.sv sn_cmd_ring_arb.sv sn_cmd_sched.sv sn_cmd_fault.sv sn_cmd_shape.sv sn_cmd_job.sv sn_cmd_rows.sv sn_cmd_layer.sv abort_unit.sv sched_wr_slave.sv sched_cmd_formal.sv
ops_bmc: read_slang --top sched_cmd_formal -G WAIT=0 -D LAYER_BUILT -D NO_INVARIANTS --blackboxed-module sn_cmd_shape sn_pkg.sv sn_ring_if.sv sn_perf_if.sv sn_job_if.sv sn_dma_ctl_if.sv sn_op_if.sv sn_sink_if.sv sn_dma_rd_if.sv sn_dma_wr_if.sv sn_ram_tp.sv sn_cmd.sv sn_cmd_ring.sv sn_cmd_ring_arb.sv sn_cmd_sched.sv sn_cmd_fault.sv sn_cmd_shape.sv sn_cmd_job.sv sn_cmd_rows.sv sn_cmd_layer.sv abort_unit.sv sched_wr_slave.sv sched_cmd_formal.sv
ops_cover: read_slang --top sched_cmd_formal -G WAIT=0 -D LAYER_BUILT -D NO_INVARIANTS -D SWITCH_COVER --blackboxed-module sn_cmd_shape sn_pkg.sv sn_ring_if.sv sn_perf_if.sv sn_job_if.sv sn_dma_ctl_if.sv sn_op_if.sv sn_sink_if.sv sn_dma_rd_if.sv sn_dma_wr_if.sv sn_ram_tp.sv sn_cmd.sv sn_cmd_ring.sv sn_cmd_ring_arb.sv sn_cmd_sched.sv sn_cmd_fault.sv sn_cmd_shape.sv sn_cmd_job.sv sn_cmd_rows.sv sn_cmd_layer.sv abort_unit.sv sched_wr_slave.sv sched_cmd_formal.sv
cutpoint -blackbox
prep -top sched_cmd_formal
ops: chformal -remove c:a_turns_alternate c:a_no_switch_alone c:*a_parked_stable c:*a_parked_abort_no_flush
ops_bmc: chformal -remove c:a_turns_alternate c:a_no_switch_alone c:*a_parked_stable c:*a_parked_abort_no_flush
ops_cover: chformal -remove c:a_turns_alternate c:a_no_switch_alone c:*a_parked_stable c:*a_parked_abort_no_flush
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
dv/formal/abort_unit.sv
dv/formal/sched_wr_slave.sv
dv/formal/sched_cmd_formal.sv
