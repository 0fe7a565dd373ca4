// Attention read of one position's K or V codes for a group of four heads.
// Responses come back in request order and cannot be refused.
interface sn_kv_rd_if;
  import sn_pkg::*;

  localparam int GROUP_W = 2;

  logic req_valid;
  logic req_ready;
  logic req_is_v;
  logic [POS_W-1:0] req_pos;
  logic [GROUP_W-1:0] req_group;

  logic rsp_valid;
  logic [ATT_LANES-1:0][CODE_W-1:0] rsp_code;
  logic [ATT_HEADS-1:0][AMAX_W-1:0] rsp_amax;

  modport client(
      output req_valid,
      output req_is_v,
      output req_pos,
      output req_group,
      input req_ready,
      input rsp_valid,
      input rsp_code,
      input rsp_amax
  );

  modport spm(
      input req_valid,
      input req_is_v,
      input req_pos,
      input req_group,
      output req_ready,
      output rsp_valid,
      output rsp_code,
      output rsp_amax
  );
endinterface
