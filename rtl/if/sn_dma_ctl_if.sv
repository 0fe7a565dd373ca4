// Bus state, response errors and counted write responses between sn_dma and
// sn_cmd. Errors of the ring clients (descriptor reads and status writes) are
// reported apart from those of job traffic, because they belong to a ring and
// not to the session that holds the units.
interface sn_dma_ctl_if;
  import sn_pkg::*;

  logic flush;
  logic rd_idle;
  logic wr_idle;
  logic err;
  code_e err_code;
  logic [ADDR_W-1:0] err_addr;
  // Source of the request that err and the counted responses belong to
  src_e err_src;
  src_e resp_src;

  // The cmd write client carries a token write while wr_token is high. Every
  // response to a token write or to a burst of a head write (one logits row)
  // is reported once, in response order, with resp_last on the final burst
  // of the request.
  logic wr_token;
  logic resp_token;
  logic resp_row;
  logic resp_last;
  logic resp_ok;

  // Ring clients. ring_err pulses once for each ring burst with an SLVERR or
  // DECERR on a read beat or the write response, with the same delay that err
  // has. ring_wr_resp pulses in the cycle after each write response handshake
  // of the ring write client, with ring_wr_ok low for SLVERR or DECERR.
  logic ring_err;
  code_e ring_err_code;
  logic ring_wr_resp;
  logic ring_wr_ok;

  modport cmd(
      output flush,
      output wr_token,
      input rd_idle,
      input wr_idle,
      input err,
      input err_code,
      input err_addr,
      input err_src,
      input resp_token,
      input resp_row,
      input resp_last,
      input resp_ok,
      input resp_src,
      input ring_err,
      input ring_err_code,
      input ring_wr_resp,
      input ring_wr_ok
  );

  modport dma(
      input flush,
      input wr_token,
      output rd_idle,
      output wr_idle,
      output err,
      output err_code,
      output err_addr,
      output err_src,
      output resp_token,
      output resp_row,
      output resp_last,
      output resp_ok,
      output resp_src,
      output ring_err,
      output ring_err_code,
      output ring_wr_resp,
      output ring_wr_ok
  );
endinterface
