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
rtl/macro_models/fakeram7_2048x39.sv
rtl/macro_models/fakeram7_256x256.sv
rtl/macro_models/fakeram7_256x32.sv
rtl/macro_models/fakeram7_64x256.sv
rtl/rnd/sn_rnd_pow2.sv
rtl/rnd/sn_rnd_div127.sv
rtl/spm/sn_spm_bank.sv
rtl/spm/sn_spm_bank_chk.sv
rtl/spm/sn_spm_vec.sv
rtl/spm/sn_spm_code.sv
rtl/spm/sn_spm_kv.sv
rtl/spm/sn_spm_spill.sv
rtl/spm/sn_spm_save.sv
rtl/spm/sn_spm_arb.sv
rtl/spm/sn_spm.sv
rtl/spm/sn_spm_chk.sv
rtl/spm/sn_spm_spill_chk.sv
rtl/spm/sn_spm_save_chk.sv
dv/unit/spm/spm_env.sv
dv/unit/spm/tb_spm.sv
