[tasks]
bmc

[options]
# The first layer park comes in step 20 and its swap by step 24, so 36 steps
# hold a park, a whole switch and the first cycles of the other session's turn
mode bmc
depth 36

[engines]
abc bmc3

[script]
read_slang --top sched_cmd_formal -G WAIT=0 --blackboxed-module sn_cmd_layer --blackboxed-module sn_cmd_shape sn_pkg.sv sn_ring_if.sv sn_perf_if.sv sn_job_if.sv sn_dma_ctl_if.sv sn_op_if.sv sn_sink_if.sv sn_dma_rd_if.sv sn_dma_wr_if.sv sn_ram_tp.sv sn_cmd.sv sn_cmd_ring.sv sn_cmd_ring_arb.sv sn_cmd_sched.sv sn_cmd_fault.sv sn_cmd_shape.sv sn_cmd_job.sv sn_cmd_rows.sv sn_cmd_layer.sv abort_unit.sv sched_wr_slave.sv sched_cmd_formal.sv
cutpoint -blackbox
prep -top sched_cmd_formal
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
