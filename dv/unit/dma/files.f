+incdir+dv/unit
rtl/pkg/sn_pkg.sv
rtl/if/sn_dma_ctl_if.sv
rtl/if/sn_dma_rd_if.sv
rtl/if/sn_dma_wr_if.sv
rtl/if/sn_perf_if.sv
rtl/common/sn_fifo.sv
rtl/common/sn_fifo_chk.sv
rtl/common/sn_ram_sp.sv
rtl/common/sn_ram_tp.sv
rtl/macro_models/fakeram7_256x32.sv
rtl/macro_models/fakeram7_2048x39.sv
rtl/macro_models/fakeram7_256x256.sv
rtl/macro_models/fakeram7_64x256.sv
rtl/dma/sn_dma_arb.sv
rtl/dma/sn_dma_rd.sv
rtl/dma/sn_dma_rd_chk.sv
rtl/dma/sn_dma_realign.sv
rtl/dma/sn_dma_realign_chk.sv
rtl/dma/sn_dma_wr.sv
rtl/dma/sn_dma_wr_chk.sv
rtl/dma/sn_dma.sv
rtl/dma/sn_dma_chk.sv
dv/unit/dma/tb_dma.sv
