// Event strobes for the performance counters
interface sn_perf_if;
  logic job_active;
  logic bitlinear;
  logic array_busy;
  logic rd_beat;
  logic wr_beat;

  modport cmd(output job_active);
  modport tmx(output bitlinear, output array_busy);
  modport dma(output rd_beat, output wr_beat);
  modport csr(input job_active, input bitlinear, input array_busy, input rd_beat, input wr_beat);
endinterface
