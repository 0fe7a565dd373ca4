// Vector divider channel: eight numerators over one divisor per beat,
// returning S(R(num, den)). The divisor is taken when first is set and
// holds until the next beat with first set.
interface sn_vdiv_if;
  import sn_pkg::*;

  localparam int TAG_W = 16;

  logic req_valid;
  logic req_ready;
  logic [LANES-1:0][DIV_NUM_W-1:0] req_num;
  logic [DIV_DEN_W-1:0] req_den;
  logic req_first;
  logic [TAG_W-1:0] req_tag;
  logic req_last;

  logic rsp_valid;
  logic rsp_ready;
  logic [LANES-1:0][ACT_W-1:0] rsp_quo;
  logic [TAG_W-1:0] rsp_tag;
  logic rsp_last;

  modport client(
      output req_valid,
      output req_num,
      output req_den,
      output req_first,
      output req_tag,
      output req_last,
      input req_ready,
      input rsp_valid,
      input rsp_quo,
      input rsp_tag,
      input rsp_last,
      output rsp_ready
  );

  modport divider(
      input req_valid,
      input req_num,
      input req_den,
      input req_first,
      input req_tag,
      input req_last,
      output req_ready,
      output rsp_valid,
      output rsp_quo,
      output rsp_tag,
      output rsp_last,
      input rsp_ready
  );
endinterface
