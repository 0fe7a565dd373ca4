[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 16

[engines]
# yices stops with a solver error when it writes an induction trace of this
# gate-level model, which turns a failed proof into an error, so proofs use bitwuzla
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --no-implicit-memories --top dma_wr_formal -G CLIENTS=2 sn_pkg.sv sn_fifo.sv sn_ram_tp.sv sn_dma_arb.sv sn_dma_wr.sv dma_wr_formal.sv
prep -top dma_wr_formal
flatten
opt -full
# On gates the unused bits of wide queue entries and data drop out
techmap
opt -fast
opt_clean -purge

[files]
rtl/pkg/sn_pkg.sv
rtl/common/sn_fifo.sv
rtl/common/sn_ram_tp.sv
rtl/dma/sn_dma_arb.sv
rtl/dma/sn_dma_wr.sv
dv/formal/dma_wr_formal.sv
