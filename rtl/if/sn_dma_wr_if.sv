// Write client of sn_dma. The request gives a 16-byte aligned address and a
// beat count; the data beats follow and sn_dma splits them into bursts.
interface sn_dma_wr_if;
  import sn_pkg::*;

  logic req_valid;
  logic req_ready;
  logic [ADDR_W-1:0] req_addr;
  logic [DMA_BEATS_W-1:0] req_beats;
  src_e req_src;

  logic data_valid;
  logic data_ready;
  logic [BEAT_W-1:0] data;
  logic [BEAT_BYTES-1:0] strb;
  logic data_last;

  modport client(
      output req_valid,
      output req_addr,
      output req_beats,
      output req_src,
      input req_ready,
      output data_valid,
      output data,
      output strb,
      output data_last,
      input data_ready
  );

  modport dma(
      input req_valid,
      input req_addr,
      input req_beats,
      input req_src,
      output req_ready,
      input data_valid,
      input data,
      input strb,
      input data_last,
      output data_ready
  );
endinterface
