// Bus state, response errors and counted write responses between sn_dma and
// sn_cmd
interface sn_dma_ctl_if;
  import sn_pkg::*;

  logic flush;
  logic rd_idle;
  logic wr_idle;
  logic err;
  code_e err_code;
  logic [ADDR_W-1:0] err_addr;

  // The cmd write client carries a token write while wr_token is high. Every
  // response to a token write or to a burst of a head write (one logits row)
  // is reported once, in response order, with resp_last on the final burst
  // of the request.
  logic wr_token;
  logic resp_token;
  logic resp_row;
  logic resp_last;
  logic resp_ok;

  modport cmd(
      output flush,
      output wr_token,
      input rd_idle,
      input wr_idle,
      input err,
      input err_code,
      input err_addr,
      input resp_token,
      input resp_row,
      input resp_last,
      input resp_ok
  );

  modport dma(
      input flush,
      input wr_token,
      output rd_idle,
      output wr_idle,
      output err,
      output err_code,
      output err_addr,
      output resp_token,
      output resp_row,
      output resp_last,
      output resp_ok
  );
endinterface
