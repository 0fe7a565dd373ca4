// Job shape, section addresses and flush, driven by sn_cmd, and the weight
// path's empty flags that sn_cmd checks at a session switch
interface sn_job_if;
  import sn_pkg::*;

  job_t job;
  logic flush;

  // No panel held or being fetched in sn_wld, no tile or matmul open in sn_tmx
  logic panels_empty;
  logic tile_empty;

  modport cmd(output job, output flush, input panels_empty, input tile_empty);
  modport unit(input job, input flush);
  modport wld(input job, input flush, output panels_empty);
  modport tmx(input job, input flush, output tile_empty);
endinterface
