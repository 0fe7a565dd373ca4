// Read of eight 20-bit values from a scratchpad vector region.
// Responses come back in request order and cannot be refused.
interface sn_vec_rd_if;
  import sn_pkg::*;

  logic req_valid;
  logic req_ready;
  vreg_e req_region;
  logic [POS_W-1:0] req_row;
  logic [VWORD_W-1:0] req_word;

  logic rsp_valid;
  logic [LANES-1:0][ACT_W-1:0] rsp_data;

  modport client(
      output req_valid,
      output req_region,
      output req_row,
      output req_word,
      input req_ready,
      input rsp_valid,
      input rsp_data
  );

  modport spm(
      input req_valid,
      input req_region,
      input req_row,
      input req_word,
      output req_ready,
      output rsp_valid,
      output rsp_data
  );
endinterface
