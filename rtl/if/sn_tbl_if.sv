// Table writes broadcast by the table loader
interface sn_tbl_if;
  import sn_pkg::*;

  logic valid;
  tbl_e id;
  logic [TBL_INDEX_W-1:0] index;
  logic [31:0] data;

  modport loader(output valid, output id, output index, output data);
  modport owner(input valid, input id, input index, input data);
endinterface
