// K or V codes of one head, eight per beat, with the head's A8 maximum
interface sn_kv_wr_if;
  import sn_pkg::*;

  logic valid;
  logic ready;
  logic is_v;
  logic [POS_W-1:0] pos;
  logic [HEAD_W-1:0] head;
  logic [1:0] word;
  logic [LANES-1:0][CODE_W-1:0] code;
  logic [AMAX_W-1:0] amax;
  logic last;

  modport source(
      output valid,
      output is_v,
      output pos,
      output head,
      output word,
      output code,
      output amax,
      output last,
      input ready
  );

  modport spm(
      input valid,
      input is_v,
      input pos,
      input head,
      input word,
      input code,
      input amax,
      input last,
      output ready
  );
endinterface
