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
rtl/wld/sn_wld_fetch.sv
rtl/wld/sn_wld_fetch_chk.sv
rtl/wld/sn_wld_unpack.sv
rtl/wld/sn_wld_unpack_chk.sv
rtl/wld/sn_wld_stream.sv
rtl/wld/sn_wld_stream_chk.sv
rtl/wld/sn_wld_tbl.sv
rtl/wld/sn_wld_tbl_chk.sv
rtl/wld/sn_wld.sv
rtl/wld/sn_wld_chk.sv
rtl/tmx/sn_tmx_dot.sv
rtl/tmx/sn_tmx_acc.sv
rtl/tmx/sn_tmx_acc_chk.sv
rtl/tmx/sn_tmx.sv
rtl/tmx/sn_tmx_chk.sv
dv/unit/mm/tb_mm.sv
