// Read client of sn_dma. A client requests only what it has room for, so
// data has no ready and must be taken in the cycle it is valid.
interface sn_dma_rd_if;
  import sn_pkg::*;

  logic req_valid;
  logic req_ready;
  logic [ADDR_W-1:0] req_addr;
  logic [DMA_WORDS_W-1:0] req_words;
  src_e req_src;

  logic data_valid;
  logic [BEAT_W-1:0] data;
  logic data_last;
  logic data_err;

  modport client(
      output req_valid,
      output req_addr,
      output req_words,
      output req_src,
      input req_ready,
      input data_valid,
      input data,
      input data_last,
      input data_err
  );

  modport dma(
      input req_valid,
      input req_addr,
      input req_words,
      input req_src,
      output req_ready,
      output data_valid,
      output data,
      output data_last,
      output data_err
  );
endinterface
