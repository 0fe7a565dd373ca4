+incdir+dv/unit
rtl/pkg/sn_pkg.sv
rtl/if/sn_code_rd_if.sv
rtl/if/sn_code_wr_if.sv
rtl/if/sn_dma_ctl_if.sv
rtl/if/sn_dma_rd_if.sv
rtl/if/sn_dma_wr_if.sv
rtl/if/sn_epi_if.sv
rtl/if/sn_job_if.sv
rtl/if/sn_kv_rd_if.sv
rtl/if/sn_kv_wr_if.sv
rtl/if/sn_op_if.sv
rtl/if/sn_perf_if.sv
rtl/if/sn_ring_if.sv
rtl/if/sn_sink_if.sv
rtl/if/sn_tbl_if.sv
rtl/if/sn_tile_if.sv
rtl/if/sn_vdiv_if.sv
rtl/if/sn_vec_rd_if.sv
rtl/if/sn_vec_wr_if.sv
rtl/common/sn_fifo.sv
rtl/common/sn_fifo_chk.sv
rtl/common/sn_ram_sp.sv
rtl/common/sn_ram_tp.sv
rtl/macro_models/fakeram7_256x32.sv
rtl/macro_models/fakeram7_2048x39.sv
rtl/macro_models/fakeram7_256x256.sv
rtl/macro_models/fakeram7_64x256.sv
rtl/cmd/sn_cmd_fault.sv
rtl/cmd/sn_cmd_fault_chk.sv
rtl/cmd/sn_cmd_shape.sv
rtl/cmd/sn_cmd_rows.sv
rtl/cmd/sn_cmd_layer.sv
rtl/cmd/sn_cmd_spill_track_chk.sv
rtl/cmd/sn_cmd_layer_chk.sv
rtl/cmd/sn_cmd_job.sv
rtl/cmd/sn_cmd_job_chk.sv
rtl/cmd/sn_cmd_ring.sv
rtl/cmd/sn_cmd_ring_chk.sv
rtl/cmd/sn_cmd_ring_arb.sv
rtl/cmd/sn_cmd_sched.sv
rtl/cmd/sn_cmd.sv
rtl/cmd/sn_cmd_chk.sv
rtl/cmd/sn_cmd_seq_chk.sv
dv/unit/cmd/tb_cmd_unit.sv
dv/unit/cmd/tb_cmd.sv
