// Write of eight 20-bit values to a scratchpad vector region
interface sn_vec_wr_if;
  import sn_pkg::*;

  logic valid;
  logic ready;
  vreg_e region;
  logic [POS_W-1:0] row;
  logic [VWORD_W-1:0] word;
  logic [LANES-1:0][ACT_W-1:0] data;

  modport client(output valid, output region, output row, output word, output data, input ready);

  modport spm(input valid, input region, input row, input word, input data, output ready);
endinterface
