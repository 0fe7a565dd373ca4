// Job shape, section addresses and flush, driven by sn_cmd
interface sn_job_if;
  import sn_pkg::*;

  job_t job;
  logic flush;

  modport cmd(output job, output flush);
  modport unit(input job, input flush);
endinterface
