// Read of one 32-code slice of a row's A8 codes with the row's maximum.
// Responses come back in request order and cannot be refused.
interface sn_code_rd_if;
  import sn_pkg::*;

  logic req_valid;
  logic req_ready;
  creg_e req_region;
  logic [SLOT_W-1:0] req_slot;
  logic [SLICE_W-1:0] req_slice;

  logic rsp_valid;
  logic [TILE_COLS-1:0][CODE_W-1:0] rsp_code;
  logic [AMAX_W-1:0] rsp_amax;

  modport client(
      output req_valid,
      output req_region,
      output req_slot,
      output req_slice,
      input req_ready,
      input rsp_valid,
      input rsp_code,
      input rsp_amax
  );

  modport spm(
      input req_valid,
      input req_region,
      input req_slot,
      input req_slice,
      output req_ready,
      output rsp_valid,
      output rsp_code,
      output rsp_amax
  );
endinterface
