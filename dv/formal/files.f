rtl/rnd/sn_rnd_vdiv_core.sv
dv/formal/div_restoring_ref.sv
dv/formal/div_equiv_bench.sv
dv/formal/div_equiv_chk.sv
dv/formal/tb_div_equiv.sv
