rtl/att/sn_att_chk.sv
rtl/cmd/sn_cmd_abort_chk.sv
rtl/cmd/sn_cmd_fault_chk.sv
rtl/cmd/sn_cmd_job_chk.sv
rtl/cmd/sn_cmd_spill_track_chk.sv
rtl/cmd/sn_cmd_layer_chk.sv
rtl/cmd/sn_cmd_ring_chk.sv
rtl/cmd/sn_cmd_chk.sv
rtl/cmd/sn_cmd_seq_chk.sv
rtl/cmd/sn_cmd_switch_chk.sv
rtl/common/sn_fifo_chk.sv
rtl/csr/sn_csr_chk.sv
rtl/dma/sn_dma_chk.sv
rtl/dma/sn_dma_rd_chk.sv
rtl/dma/sn_dma_realign_chk.sv
rtl/dma/sn_dma_wr_chk.sv
rtl/ffn/sn_ffn_chk.sv
rtl/head/sn_head_chk.sv
rtl/head/sn_head_fetch_chk.sv
rtl/head/sn_head_sample_chk.sv
rtl/nrm/sn_nrm_chk.sv
rtl/rnd/sn_rnd_chk.sv
rtl/rnd/sn_rnd_quant_chk.sv
rtl/rnd/sn_rnd_scale_chk.sv
rtl/rnd/sn_rnd_vdiv_chk.sv
rtl/rope/sn_rope_chk.sv
rtl/spm/sn_spm_bank_chk.sv
rtl/spm/sn_spm_chk.sv
rtl/spm/sn_spm_spill_chk.sv
rtl/spm/sn_spm_save_chk.sv
rtl/tmx/sn_tmx_acc_chk.sv
rtl/tmx/sn_tmx_chk.sv
rtl/wld/sn_wld_chk.sv
rtl/wld/sn_wld_fetch_chk.sv
rtl/wld/sn_wld_stream_chk.sv
rtl/wld/sn_wld_tbl_chk.sv
rtl/wld/sn_wld_unpack_chk.sv
