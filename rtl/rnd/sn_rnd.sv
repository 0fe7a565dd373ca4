// Exact rounding unit: the epilogue scale and K/V quantize stages and the
// vector divider, each on its own streams.
module sn_rnd
  import sn_pkg::*;
#(
    // Fewer lanes for the layout build only, lanes 0 to BUILT_LANES - 1 kept
    parameter int BUILT_LANES = LANES
) (
    input logic clk,
    input logic rst_n,
    sn_job_if.unit job,
    sn_tbl_if.owner tbl,
    sn_epi_if.sink epi_in,
    sn_epi_if.source epi_scaled,
    sn_epi_if.sink epi_rotated,
    sn_epi_if.source epi_out,
    sn_kv_wr_if.source kv_wr,
    sn_vdiv_if.divider vdiv_nrm,
    sn_vdiv_if.divider vdiv_att
);

  sn_rnd_scale #(
      .BUILT_LANES(BUILT_LANES)
  ) u_scale (
      .clk(clk),
      .rst_n(rst_n),
      .flush(job.flush),
      .tbl(tbl),
      .epi_in(epi_in),
      .epi_out(epi_scaled)
  );

  sn_rnd_quant #(
      .BUILT_LANES(BUILT_LANES)
  ) u_quant (
      .clk(clk),
      .rst_n(rst_n),
      .flush(job.flush),
      .epi_in(epi_rotated),
      .epi_out(epi_out),
      .kv_wr(kv_wr)
  );

  sn_rnd_vdiv #(
      .BUILT_LANES(BUILT_LANES)
  ) u_vdiv (
      .clk(clk),
      .rst_n(rst_n),
      .flush(job.flush),
      .vdiv_nrm(vdiv_nrm),
      .vdiv_att(vdiv_att)
  );

endmodule
