[tasks]
prove_out20 prove
prove_out8 prove
bmc_out20 bmc
bmc_out8 bmc
cover_out20 cover

[options]
prove: mode prove
prove: depth 12
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
prove_out20: read_slang --top div_equiv_formal -G NUM_W=12 -G DEN_W=12 -G LANES=1 -G OUT_W=20 sn_rnd_vdiv_core.sv div_recip_ref.sv div_restoring_ref.sv div_equiv_bench.sv div_equiv_formal.sv
prove_out8: read_slang --top div_equiv_formal -G NUM_W=12 -G DEN_W=12 -G LANES=1 -G OUT_W=8 sn_rnd_vdiv_core.sv div_recip_ref.sv div_restoring_ref.sv div_equiv_bench.sv div_equiv_formal.sv
bmc_out20: read_slang --top div_equiv_formal -D EQUAL_ONLY -G NUM_W=12 -G DEN_W=12 -G LANES=1 -G OUT_W=20 sn_rnd_vdiv_core.sv div_recip_ref.sv div_restoring_ref.sv div_equiv_bench.sv div_equiv_formal.sv
bmc_out8: read_slang --top div_equiv_formal -D EQUAL_ONLY -G NUM_W=12 -G DEN_W=12 -G LANES=1 -G OUT_W=8 sn_rnd_vdiv_core.sv div_recip_ref.sv div_restoring_ref.sv div_equiv_bench.sv div_equiv_formal.sv
cover_out20: read_slang --top div_equiv_formal -D EQUAL_ONLY -G NUM_W=12 -G DEN_W=12 -G LANES=1 -G OUT_W=20 sn_rnd_vdiv_core.sv div_recip_ref.sv div_restoring_ref.sv div_equiv_bench.sv div_equiv_formal.sv
prep -top div_equiv_formal

[files]
rtl/rnd/sn_rnd_vdiv_core.sv
dv/formal/div_recip_ref.sv
dv/formal/div_restoring_ref.sv
dv/formal/div_equiv_bench.sv
dv/formal/div_equiv_formal.sv
