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
rtl/common/sn_ram_sp.sv
rtl/common/sn_ram_tp.sv
rtl/rnd/sn_rnd.sv
rtl/rnd/sn_rnd_div127.sv
rtl/rnd/sn_rnd_pow2.sv
rtl/rnd/sn_rnd_quant.sv
rtl/rnd/sn_rnd_scale.sv
rtl/rnd/sn_rnd_vdiv.sv
rtl/rnd/sn_rnd_vdiv_core.sv
rtl/csr/sn_csr.sv
rtl/dma/sn_dma.sv
rtl/dma/sn_dma_arb.sv
rtl/dma/sn_dma_rd.sv
rtl/dma/sn_dma_realign.sv
rtl/dma/sn_dma_wr.sv
rtl/cmd/sn_cmd_sched.sv
rtl/cmd/sn_cmd_ring_arb.sv
rtl/cmd/sn_cmd.sv
rtl/cmd/sn_cmd_fault.sv
rtl/cmd/sn_cmd_job.sv
rtl/cmd/sn_cmd_rows.sv
rtl/cmd/sn_cmd_layer.sv
rtl/cmd/sn_cmd_ring.sv
rtl/cmd/sn_cmd_shape.sv
rtl/wld/sn_wld.sv
rtl/wld/sn_wld_fetch.sv
rtl/wld/sn_wld_stream.sv
rtl/wld/sn_wld_tbl.sv
rtl/wld/sn_wld_unpack.sv
rtl/tmx/sn_tmx.sv
rtl/tmx/sn_tmx_acc.sv
rtl/tmx/sn_tmx_dot.sv
rtl/rope/sn_rope.sv
rtl/ffn/sn_ffn.sv
rtl/nrm/sn_nrm.sv
rtl/nrm/sn_nrm_amax.sv
rtl/nrm/sn_nrm_root.sv
rtl/nrm/sn_nrm_scale.sv
rtl/nrm/sn_nrm_sumsq.sv
rtl/nrm/sn_nrm_wb.sv
rtl/att/sn_att.sv
rtl/att/sn_att_head.sv
rtl/att/sn_att_weight.sv
rtl/head/sn_head.sv
rtl/head/sn_head_dot.sv
rtl/head/sn_head_post.sv
rtl/head/sn_head_fetch.sv
rtl/head/sn_head_sample.sv
rtl/head/sn_head_topk.sv
rtl/spm/sn_spm.sv
rtl/spm/sn_spm_arb.sv
rtl/spm/sn_spm_bank.sv
rtl/spm/sn_spm_code.sv
rtl/spm/sn_spm_kv.sv
rtl/spm/sn_spm_spill.sv
rtl/spm/sn_spm_save.sv
rtl/spm/sn_spm_vec.sv
rtl/top/sn_top.sv
