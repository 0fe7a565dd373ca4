# Aborts inside the job loop, one bounded proof and two cover tasks per phase

[tasks]
matmul proof start start62
attend proof start start71
spill proof start start65
fill proof start start120
logits proof start start91
matmul_start_cover cover start start62
attend_start_cover cover start start71
spill_start_cover cover start start65
fill_start_cover cover start start120
logits_start_cover cover start start91
matmul_cover cover reset
attend_cover cover reset
spill_cover cover reset
fill_cover cover reset
logits_cover cover reset

[options]
proof: mode bmc
cover: mode cover
start: depth 30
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
matmul_cover: read_slang --top abort_formal -G LOOP_PHASE=1 -G DONE_WAIT=4 -G READY_WAIT=0 -G RESP_WAIT=0 -G ABORT_LIMIT=24 sn_pkg.sv sn_ring_if.sv sn_perf_if.sv sn_job_if.sv sn_dma_ctl_if.sv sn_op_if.sv sn_sink_if.sv sn_dma_rd_if.sv sn_dma_wr_if.sv sn_fifo.sv sn_ram_tp.sv sn_cmd.sv sn_cmd_ring.sv sn_cmd_ring_arb.sv sn_cmd_sched.sv sn_cmd_fault.sv sn_cmd_shape.sv sn_cmd_job.sv sn_cmd_rows.sv sn_cmd_layer.sv sn_dma.sv sn_dma_arb.sv sn_dma_rd.sv sn_dma_realign.sv sn_dma_wr.sv abort_unit.sv abort_slave.sv abort_formal.sv
attend_cover: read_slang --top abort_formal -G LOOP_PHASE=2 -G DONE_WAIT=4 -G READY_WAIT=0 -G RESP_WAIT=0 -G ABORT_LIMIT=24 sn_pkg.sv sn_ring_if.sv sn_perf_if.sv sn_job_if.sv sn_dma_ctl_if.sv sn_op_if.sv sn_sink_if.sv sn_dma_rd_if.sv sn_dma_wr_if.sv sn_fifo.sv sn_ram_tp.sv sn_cmd.sv sn_cmd_ring.sv sn_cmd_ring_arb.sv sn_cmd_sched.sv sn_cmd_fault.sv sn_cmd_shape.sv sn_cmd_job.sv sn_cmd_rows.sv sn_cmd_layer.sv sn_dma.sv sn_dma_arb.sv sn_dma_rd.sv sn_dma_realign.sv sn_dma_wr.sv abort_unit.sv abort_slave.sv abort_formal.sv
spill_cover: read_slang --top abort_formal -G LOOP_PHASE=3 -G DONE_WAIT=4 -G READY_WAIT=0 -G RESP_WAIT=0 -G ABORT_LIMIT=24 sn_pkg.sv sn_ring_if.sv sn_perf_if.sv sn_job_if.sv sn_dma_ctl_if.sv sn_op_if.sv sn_sink_if.sv sn_dma_rd_if.sv sn_dma_wr_if.sv sn_fifo.sv sn_ram_tp.sv sn_cmd.sv sn_cmd_ring.sv sn_cmd_ring_arb.sv sn_cmd_sched.sv sn_cmd_fault.sv sn_cmd_shape.sv sn_cmd_job.sv sn_cmd_rows.sv sn_cmd_layer.sv sn_dma.sv sn_dma_arb.sv sn_dma_rd.sv sn_dma_realign.sv sn_dma_wr.sv abort_unit.sv abort_slave.sv abort_formal.sv
fill_cover: read_slang --top abort_formal -G LOOP_PHASE=4 -G DONE_WAIT=4 -G READY_WAIT=0 -G RESP_WAIT=0 -G ABORT_LIMIT=24 sn_pkg.sv sn_ring_if.sv sn_perf_if.sv sn_job_if.sv sn_dma_ctl_if.sv sn_op_if.sv sn_sink_if.sv sn_dma_rd_if.sv sn_dma_wr_if.sv sn_fifo.sv sn_ram_tp.sv sn_cmd.sv sn_cmd_ring.sv sn_cmd_ring_arb.sv sn_cmd_sched.sv sn_cmd_fault.sv sn_cmd_shape.sv sn_cmd_job.sv sn_cmd_rows.sv sn_cmd_layer.sv sn_dma.sv sn_dma_arb.sv sn_dma_rd.sv sn_dma_realign.sv sn_dma_wr.sv abort_unit.sv abort_slave.sv abort_formal.sv
logits_cover: read_slang --top abort_formal -G LOOP_PHASE=5 -G DONE_WAIT=4 -G READY_WAIT=0 -G RESP_WAIT=0 -G ABORT_LIMIT=24 sn_pkg.sv sn_ring_if.sv sn_perf_if.sv sn_job_if.sv sn_dma_ctl_if.sv sn_op_if.sv sn_sink_if.sv sn_dma_rd_if.sv sn_dma_wr_if.sv sn_fifo.sv sn_ram_tp.sv sn_cmd.sv sn_cmd_ring.sv sn_cmd_ring_arb.sv sn_cmd_sched.sv sn_cmd_fault.sv sn_cmd_shape.sv sn_cmd_job.sv sn_cmd_rows.sv sn_cmd_layer.sv sn_dma.sv sn_dma_arb.sv sn_dma_rd.sv sn_dma_realign.sv sn_dma_wr.sv abort_unit.sv abort_slave.sv abort_formal.sv
start62: read_slang --top abort_start -G START=62 -G LOOP_PHASE=1 -G DONE_WAIT=4 -G READY_WAIT=0 -G RESP_WAIT=0 -G ABORT_LIMIT=24 sn_pkg.sv sn_ring_if.sv sn_perf_if.sv sn_job_if.sv sn_dma_ctl_if.sv sn_op_if.sv sn_sink_if.sv sn_dma_rd_if.sv sn_dma_wr_if.sv sn_fifo.sv sn_ram_tp.sv sn_cmd.sv sn_cmd_ring.sv sn_cmd_ring_arb.sv sn_cmd_sched.sv sn_cmd_fault.sv sn_cmd_shape.sv sn_cmd_job.sv sn_cmd_rows.sv sn_cmd_layer.sv sn_dma.sv sn_dma_arb.sv sn_dma_rd.sv sn_dma_realign.sv sn_dma_wr.sv abort_unit.sv abort_slave.sv abort_formal.sv abort_start.sv
start71: read_slang --top abort_start -G START=71 -G LOOP_PHASE=2 -G DONE_WAIT=4 -G READY_WAIT=0 -G RESP_WAIT=0 -G ABORT_LIMIT=24 sn_pkg.sv sn_ring_if.sv sn_perf_if.sv sn_job_if.sv sn_dma_ctl_if.sv sn_op_if.sv sn_sink_if.sv sn_dma_rd_if.sv sn_dma_wr_if.sv sn_fifo.sv sn_ram_tp.sv sn_cmd.sv sn_cmd_ring.sv sn_cmd_ring_arb.sv sn_cmd_sched.sv sn_cmd_fault.sv sn_cmd_shape.sv sn_cmd_job.sv sn_cmd_rows.sv sn_cmd_layer.sv sn_dma.sv sn_dma_arb.sv sn_dma_rd.sv sn_dma_realign.sv sn_dma_wr.sv abort_unit.sv abort_slave.sv abort_formal.sv abort_start.sv
start65: read_slang --top abort_start -G START=65 -G LOOP_PHASE=3 -G DONE_WAIT=4 -G READY_WAIT=0 -G RESP_WAIT=0 -G ABORT_LIMIT=24 sn_pkg.sv sn_ring_if.sv sn_perf_if.sv sn_job_if.sv sn_dma_ctl_if.sv sn_op_if.sv sn_sink_if.sv sn_dma_rd_if.sv sn_dma_wr_if.sv sn_fifo.sv sn_ram_tp.sv sn_cmd.sv sn_cmd_ring.sv sn_cmd_ring_arb.sv sn_cmd_sched.sv sn_cmd_fault.sv sn_cmd_shape.sv sn_cmd_job.sv sn_cmd_rows.sv sn_cmd_layer.sv sn_dma.sv sn_dma_arb.sv sn_dma_rd.sv sn_dma_realign.sv sn_dma_wr.sv abort_unit.sv abort_slave.sv abort_formal.sv abort_start.sv
start120: read_slang --top abort_start -G START=120 -G LOOP_PHASE=4 -G DONE_WAIT=4 -G READY_WAIT=0 -G RESP_WAIT=0 -G ABORT_LIMIT=24 sn_pkg.sv sn_ring_if.sv sn_perf_if.sv sn_job_if.sv sn_dma_ctl_if.sv sn_op_if.sv sn_sink_if.sv sn_dma_rd_if.sv sn_dma_wr_if.sv sn_fifo.sv sn_ram_tp.sv sn_cmd.sv sn_cmd_ring.sv sn_cmd_ring_arb.sv sn_cmd_sched.sv sn_cmd_fault.sv sn_cmd_shape.sv sn_cmd_job.sv sn_cmd_rows.sv sn_cmd_layer.sv sn_dma.sv sn_dma_arb.sv sn_dma_rd.sv sn_dma_realign.sv sn_dma_wr.sv abort_unit.sv abort_slave.sv abort_formal.sv abort_start.sv
start91: read_slang --top abort_start -G START=91 -G LOOP_PHASE=5 -G DONE_WAIT=4 -G READY_WAIT=0 -G RESP_WAIT=0 -G ABORT_LIMIT=24 sn_pkg.sv sn_ring_if.sv sn_perf_if.sv sn_job_if.sv sn_dma_ctl_if.sv sn_op_if.sv sn_sink_if.sv sn_dma_rd_if.sv sn_dma_wr_if.sv sn_fifo.sv sn_ram_tp.sv sn_cmd.sv sn_cmd_ring.sv sn_cmd_ring_arb.sv sn_cmd_sched.sv sn_cmd_fault.sv sn_cmd_shape.sv sn_cmd_job.sv sn_cmd_rows.sv sn_cmd_layer.sv sn_dma.sv sn_dma_arb.sv sn_dma_rd.sv sn_dma_realign.sv sn_dma_wr.sv abort_unit.sv abort_slave.sv abort_formal.sv abort_start.sv
reset: prep -top abort_formal
start: prep -top abort_start
memory_map
opt -fast

# The start tasks begin from the state simulated for their first steps, see abort_start.sv
start: async2sync
start: chformal -lower
start: dffunmap
start62: sim -clock clk -n 62 -w
start62: select -assert-count 1 w:cycle a:init=8'd62 %i
start71: sim -clock clk -n 71 -w
start71: select -assert-count 1 w:cycle a:init=8'd71 %i
start65: sim -clock clk -n 65 -w
start65: select -assert-count 1 w:cycle a:init=8'd65 %i
start120: sim -clock clk -n 120 -w
start120: select -assert-count 1 w:cycle a:init=8'd120 %i
start91: sim -clock clk -n 91 -w
start91: select -assert-count 1 w:cycle a:init=8'd91 %i
start: select -assert-count 1 w:u_h.phase_seen a:init=1'0 %i
start: select -assert-count 1 w:u_h.abort_open a:init=1'0 %i
start: select -set token w:u_h.u_cmd.g_ses?0?.u_job.token w:u_h.u_cmd.g_ses?0?.u_job.u_window.mem?1? w:u_h.u_cmd.g_ses?0?.u_job.u_window.rdata w:u_h.u_cmd.u_layer.token w:u_h.u_cmd.u_layer.head_token w:u_h.u_cmd.u_layer.head_token1 w:u_h.u_dma.u_wr.u_data_ram.mem?0? w:u_h.u_dma.u_wr.u_data_ram.rdata w:u_h.u_dma.u_wr.u_wout.mem?0?
start: select -assert-count 9 @token
start: setattr -unset init @token

# sby runs only opt -fast on the smt2 model, so the covers get a full opt and
# wreduce here, which removes about a fifth of the registers of those from
# reset. With -keepdc every x bit stays a free value, as it was before.
cover: opt -keepdc
cover: wreduce -keepdc
cover: opt_clean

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
rtl/dma/sn_dma_rd.sv
rtl/dma/sn_dma_realign.sv
rtl/dma/sn_dma_arb.sv
rtl/dma/sn_dma_wr.sv
dv/formal/abort_unit.sv
dv/formal/abort_slave.sv
dv/formal/abort_formal.sv
dv/formal/abort_start.sv
