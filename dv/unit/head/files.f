+incdir+dv/unit
rtl/pkg/sn_pkg.sv
rtl/if/sn_job_if.sv
rtl/if/sn_op_if.sv
rtl/if/sn_tbl_if.sv
rtl/if/sn_dma_rd_if.sv
rtl/if/sn_dma_wr_if.sv
rtl/if/sn_vec_wr_if.sv
rtl/if/sn_code_rd_if.sv
rtl/common/sn_fifo.sv
rtl/common/sn_fifo_chk.sv
rtl/common/sn_ram_sp.sv
rtl/common/sn_ram_tp.sv
rtl/macro_models/fakeram7_64x256.sv
rtl/macro_models/fakeram7_256x256.sv
rtl/macro_models/fakeram7_2048x39.sv
rtl/macro_models/fakeram7_256x32.sv
rtl/rnd/sn_rnd_pow2.sv
rtl/rnd/sn_rnd_div127.sv
rtl/head/sn_head_fetch.sv
rtl/head/sn_head_fetch_chk.sv
rtl/head/sn_head_dot.sv
rtl/head/sn_head_post.sv
rtl/head/sn_head_topk.sv
rtl/head/sn_head_sample.sv
rtl/head/sn_head_sample_chk.sv
rtl/head/sn_head.sv
rtl/head/sn_head_chk.sv
dv/unit/head/head_mem_model.sv
dv/unit/head/head_spm_model.sv
dv/unit/head/tb_head.sv
