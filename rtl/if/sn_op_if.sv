// Operation issue from sn_cmd to one unit
interface sn_op_if;
  import sn_pkg::*;

  logic valid;
  logic ready;
  op_t op;
  logic done;
  logic [31:0] done_data;
  logic fault;
  code_e fault_code;
  logic [31:0] fault_data;

  modport cmd(
      output valid,
      output op,
      input ready,
      input done,
      input done_data,
      input fault,
      input fault_code,
      input fault_data
  );

  modport unit(
      input valid,
      input op,
      output ready,
      output done,
      output done_data,
      output fault,
      output fault_code,
      output fault_data
  );

  modport mon(
      input valid,
      input op,
      input ready,
      input done,
      input done_data,
      input fault,
      input fault_code,
      input fault_data
  );
endinterface
