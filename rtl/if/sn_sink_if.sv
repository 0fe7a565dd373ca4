// Last result of a matmul committed by an epilogue sink
interface sn_sink_if;
  logic last_done;

  modport sink(output last_done);
  modport cmd(input last_done);
endinterface
