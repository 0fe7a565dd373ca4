# The unit bus clients that the abort proofs replace keep quiet after a flush

[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 2
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
bmc: smtbmc yices
cover: smtbmc yices

[script]
prove: read_slang --top abort_quiet_formal --blackboxed-module sn_ram_sp --blackboxed-module sn_ram_tp sn_pkg.sv sn_code_rd_if.sv sn_code_wr_if.sv sn_dma_rd_if.sv sn_dma_wr_if.sv sn_job_if.sv sn_kv_rd_if.sv sn_kv_wr_if.sv sn_op_if.sv sn_sink_if.sv sn_tbl_if.sv sn_tile_if.sv sn_vec_rd_if.sv sn_vec_wr_if.sv sn_fifo.sv fakeram7_2048x39.sv fakeram7_256x256.sv fakeram7_256x32.sv fakeram7_64x256.sv sn_ram_sp.sv sn_ram_tp.sv sn_wld.sv sn_wld_fetch.sv sn_wld_stream.sv sn_wld_tbl.sv sn_wld_unpack.sv sn_rnd_div127.sv sn_rnd_pow2.sv sn_head.sv sn_head_dot.sv sn_head_post.sv sn_head_fetch.sv sn_head_sample.sv sn_head_topk.sv sn_spm_bank.sv sn_spm_vec.sv sn_spm_code.sv sn_spm_kv.sv sn_spm_spill.sv sn_spm_save.sv sn_spm_arb.sv sn_spm.sv abort_quiet_formal.sv
bmc: read_slang --top abort_quiet_formal -D NO_INVARIANTS --blackboxed-module sn_ram_sp --blackboxed-module sn_ram_tp sn_pkg.sv sn_code_rd_if.sv sn_code_wr_if.sv sn_dma_rd_if.sv sn_dma_wr_if.sv sn_job_if.sv sn_kv_rd_if.sv sn_kv_wr_if.sv sn_op_if.sv sn_sink_if.sv sn_tbl_if.sv sn_tile_if.sv sn_vec_rd_if.sv sn_vec_wr_if.sv sn_fifo.sv fakeram7_2048x39.sv fakeram7_256x256.sv fakeram7_256x32.sv fakeram7_64x256.sv sn_ram_sp.sv sn_ram_tp.sv sn_wld.sv sn_wld_fetch.sv sn_wld_stream.sv sn_wld_tbl.sv sn_wld_unpack.sv sn_rnd_div127.sv sn_rnd_pow2.sv sn_head.sv sn_head_dot.sv sn_head_post.sv sn_head_fetch.sv sn_head_sample.sv sn_head_topk.sv sn_spm_bank.sv sn_spm_vec.sv sn_spm_code.sv sn_spm_kv.sv sn_spm_spill.sv sn_spm_save.sv sn_spm_arb.sv sn_spm.sv abort_quiet_formal.sv
cover: read_slang --top abort_quiet_formal -D NO_INVARIANTS --blackboxed-module sn_ram_sp --blackboxed-module sn_ram_tp sn_pkg.sv sn_code_rd_if.sv sn_code_wr_if.sv sn_dma_rd_if.sv sn_dma_wr_if.sv sn_job_if.sv sn_kv_rd_if.sv sn_kv_wr_if.sv sn_op_if.sv sn_sink_if.sv sn_tbl_if.sv sn_tile_if.sv sn_vec_rd_if.sv sn_vec_wr_if.sv sn_fifo.sv fakeram7_2048x39.sv fakeram7_256x256.sv fakeram7_256x32.sv fakeram7_64x256.sv sn_ram_sp.sv sn_ram_tp.sv sn_wld.sv sn_wld_fetch.sv sn_wld_stream.sv sn_wld_tbl.sv sn_wld_unpack.sv sn_rnd_div127.sv sn_rnd_pow2.sv sn_head.sv sn_head_dot.sv sn_head_post.sv sn_head_fetch.sv sn_head_sample.sv sn_head_topk.sv sn_spm_bank.sv sn_spm_vec.sv sn_spm_code.sv sn_spm_kv.sv sn_spm_spill.sv sn_spm_save.sv sn_spm_arb.sv sn_spm.sv abort_quiet_formal.sv
cutpoint -blackbox
prep -top abort_quiet_formal

[files]
rtl/pkg/sn_pkg.sv
rtl/if/sn_code_rd_if.sv
rtl/if/sn_code_wr_if.sv
rtl/if/sn_dma_rd_if.sv
rtl/if/sn_dma_wr_if.sv
rtl/if/sn_job_if.sv
rtl/if/sn_kv_rd_if.sv
rtl/if/sn_kv_wr_if.sv
rtl/if/sn_op_if.sv
rtl/if/sn_sink_if.sv
rtl/if/sn_tbl_if.sv
rtl/if/sn_tile_if.sv
rtl/if/sn_vec_rd_if.sv
rtl/if/sn_vec_wr_if.sv
rtl/common/sn_fifo.sv
rtl/macro_models/fakeram7_2048x39.sv
rtl/macro_models/fakeram7_256x256.sv
rtl/macro_models/fakeram7_256x32.sv
rtl/macro_models/fakeram7_64x256.sv
rtl/common/sn_ram_sp.sv
rtl/common/sn_ram_tp.sv
rtl/wld/sn_wld.sv
rtl/wld/sn_wld_fetch.sv
rtl/wld/sn_wld_stream.sv
rtl/wld/sn_wld_tbl.sv
rtl/wld/sn_wld_unpack.sv
rtl/rnd/sn_rnd_div127.sv
rtl/rnd/sn_rnd_pow2.sv
rtl/head/sn_head.sv
rtl/head/sn_head_dot.sv
rtl/head/sn_head_post.sv
rtl/head/sn_head_fetch.sv
rtl/head/sn_head_sample.sv
rtl/head/sn_head_topk.sv
rtl/spm/sn_spm_bank.sv
rtl/spm/sn_spm_vec.sv
rtl/spm/sn_spm_code.sv
rtl/spm/sn_spm_kv.sv
rtl/spm/sn_spm_spill.sv
rtl/spm/sn_spm_save.sv
rtl/spm/sn_spm_arb.sv
rtl/spm/sn_spm.sv
dv/formal/abort_quiet_formal.sv
