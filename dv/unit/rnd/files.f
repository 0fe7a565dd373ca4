+incdir+dv/unit
rtl/pkg/sn_pkg.sv
rtl/if/sn_epi_if.sv
rtl/if/sn_job_if.sv
rtl/if/sn_kv_wr_if.sv
rtl/if/sn_tbl_if.sv
rtl/if/sn_vdiv_if.sv
rtl/common/sn_fifo.sv
rtl/common/sn_fifo_chk.sv
rtl/common/sn_ram_sp.sv
rtl/common/sn_ram_tp.sv
rtl/macro_models/fakeram7_256x32.sv
rtl/macro_models/fakeram7_2048x39.sv
rtl/macro_models/fakeram7_256x256.sv
rtl/macro_models/fakeram7_64x256.sv
rtl/rnd/sn_rnd_pow2.sv
rtl/rnd/sn_rnd_div127.sv
rtl/rnd/sn_rnd_scale.sv
rtl/rnd/sn_rnd_scale_chk.sv
rtl/rnd/sn_rnd_quant.sv
rtl/rnd/sn_rnd_quant_chk.sv
rtl/rnd/sn_rnd_vdiv_core.sv
rtl/rnd/sn_rnd_vdiv.sv
rtl/rnd/sn_rnd_vdiv_chk.sv
rtl/rnd/sn_rnd.sv
rtl/rnd/sn_rnd_chk.sv
dv/unit/rnd/tb_rnd.sv
