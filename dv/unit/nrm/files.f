+incdir+dv/unit
rtl/pkg/sn_pkg.sv
rtl/if/sn_job_if.sv
rtl/if/sn_op_if.sv
rtl/if/sn_tbl_if.sv
rtl/if/sn_vec_rd_if.sv
rtl/if/sn_vec_wr_if.sv
rtl/if/sn_code_wr_if.sv
rtl/if/sn_vdiv_if.sv
rtl/common/sn_fifo.sv
rtl/common/sn_fifo_chk.sv
rtl/common/sn_ram_sp.sv
rtl/common/sn_ram_tp.sv
rtl/macro_models/fakeram7_256x32.sv
rtl/macro_models/fakeram7_2048x39.sv
rtl/macro_models/fakeram7_64x256.sv
rtl/macro_models/fakeram7_256x256.sv
rtl/rnd/sn_rnd_pow2.sv
rtl/rnd/sn_rnd_div127.sv
rtl/nrm/sn_nrm_scale.sv
rtl/nrm/sn_nrm_sumsq.sv
rtl/nrm/sn_nrm_root.sv
rtl/nrm/sn_nrm_amax.sv
rtl/nrm/sn_nrm_wb.sv
rtl/nrm/sn_nrm.sv
rtl/nrm/sn_nrm_chk.sv
dv/unit/nrm/nrm_spm_model.sv
dv/unit/nrm/nrm_vdiv_model.sv
dv/unit/nrm/tb_nrm.sv
