[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 3
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
bmc: smtbmc yices
cover: smtbmc yices

[script]
prove: read_slang --top spill_formal --blackboxed-module sn_spm_vec --blackboxed-module sn_spm_code --blackboxed-module sn_spm_kv -G C_CAP=32 -G H_CAP=4 -G F_CAP=336 sn_pkg.sv sn_code_rd_if.sv sn_code_wr_if.sv sn_dma_rd_if.sv sn_dma_wr_if.sv sn_job_if.sv sn_kv_rd_if.sv sn_kv_wr_if.sv sn_op_if.sv sn_sink_if.sv sn_vec_rd_if.sv sn_vec_wr_if.sv sn_fifo.sv fakeram7_2048x39.sv fakeram7_256x256.sv fakeram7_256x32.sv fakeram7_64x256.sv sn_ram_sp.sv sn_ram_tp.sv sn_spm_bank.sv sn_spm_vec.sv sn_spm_code.sv sn_spm_kv.sv sn_spm_spill.sv sn_spm_save.sv sn_spm_arb.sv sn_spm.sv spill_track.sv spill_out_track.sv spill_formal.sv
cover: read_slang --top spill_formal --blackboxed-module sn_spm_vec --blackboxed-module sn_spm_code --blackboxed-module sn_spm_kv -G C_CAP=32 -G H_CAP=4 -G F_CAP=336 sn_pkg.sv sn_code_rd_if.sv sn_code_wr_if.sv sn_dma_rd_if.sv sn_dma_wr_if.sv sn_job_if.sv sn_kv_rd_if.sv sn_kv_wr_if.sv sn_op_if.sv sn_sink_if.sv sn_vec_rd_if.sv sn_vec_wr_if.sv sn_fifo.sv fakeram7_2048x39.sv fakeram7_256x256.sv fakeram7_256x32.sv fakeram7_64x256.sv sn_ram_sp.sv sn_ram_tp.sv sn_spm_bank.sv sn_spm_vec.sv sn_spm_code.sv sn_spm_kv.sv sn_spm_spill.sv sn_spm_save.sv sn_spm_arb.sv sn_spm.sv spill_track.sv spill_out_track.sv spill_formal.sv
bmc: read_slang --top spill_formal -D NO_INVARIANTS --blackboxed-module sn_spm_vec --blackboxed-module sn_spm_code --blackboxed-module sn_spm_kv -G C_CAP=32 -G H_CAP=4 -G F_CAP=336 sn_pkg.sv sn_code_rd_if.sv sn_code_wr_if.sv sn_dma_rd_if.sv sn_dma_wr_if.sv sn_job_if.sv sn_kv_rd_if.sv sn_kv_wr_if.sv sn_op_if.sv sn_sink_if.sv sn_vec_rd_if.sv sn_vec_wr_if.sv sn_fifo.sv fakeram7_2048x39.sv fakeram7_256x256.sv fakeram7_256x32.sv fakeram7_64x256.sv sn_ram_sp.sv sn_ram_tp.sv sn_spm_bank.sv sn_spm_vec.sv sn_spm_code.sv sn_spm_kv.sv sn_spm_spill.sv sn_spm_save.sv sn_spm_arb.sv sn_spm.sv spill_track.sv spill_out_track.sv spill_formal.sv
cutpoint -blackbox
prep -top spill_formal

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
rtl/if/sn_vec_rd_if.sv
rtl/if/sn_vec_wr_if.sv
rtl/common/sn_fifo.sv
rtl/macro_models/fakeram7_2048x39.sv
rtl/macro_models/fakeram7_256x256.sv
rtl/macro_models/fakeram7_256x32.sv
rtl/macro_models/fakeram7_64x256.sv
rtl/common/sn_ram_sp.sv
rtl/common/sn_ram_tp.sv
rtl/spm/sn_spm_bank.sv
rtl/spm/sn_spm_vec.sv
rtl/spm/sn_spm_code.sv
rtl/spm/sn_spm_kv.sv
rtl/spm/sn_spm_spill.sv
rtl/spm/sn_spm_save.sv
rtl/spm/sn_spm_arb.sv
rtl/spm/sn_spm.sv
dv/formal/spill_track.sv
dv/formal/spill_out_track.sv
dv/formal/spill_formal.sv
