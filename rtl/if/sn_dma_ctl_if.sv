// Bus state and response errors from sn_dma to sn_cmd
interface sn_dma_ctl_if;
  import sn_pkg::*;

  logic flush;
  logic rd_idle;
  logic wr_idle;
  logic err;
  code_e err_code;
  logic [ADDR_W-1:0] err_addr;

  modport cmd(
      output flush,
      input rd_idle,
      input wr_idle,
      input err,
      input err_code,
      input err_addr
  );

  modport dma(
      input flush,
      output rd_idle,
      output wr_idle,
      output err,
      output err_code,
      output err_addr
  );
endinterface
