// Write of eight A8 codes of a row, and of the row's maximum when amax_valid
interface sn_code_wr_if;
  import sn_pkg::*;

  logic valid;
  logic ready;
  creg_e region;
  logic [SLOT_W-1:0] slot;
  logic [VWORD_W-1:0] word;
  logic [LANES-1:0][CODE_W-1:0] code;
  logic amax_valid;
  logic [AMAX_W-1:0] amax;

  modport client(
      output valid,
      output region,
      output slot,
      output word,
      output code,
      output amax_valid,
      output amax,
      input ready
  );

  modport spm(
      input valid,
      input region,
      input slot,
      input word,
      input code,
      input amax_valid,
      input amax,
      output ready
  );
endinterface
