// Epilogue value stream, eight values of one row per beat
interface sn_epi_if;
  import sn_pkg::*;

  logic valid;
  logic ready;
  epi_beat_t beat;

  modport source(output valid, output beat, input ready);

  modport sink(input valid, input beat, output ready);
endinterface
