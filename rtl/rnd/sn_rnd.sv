// Exact rounding unit: the epilogue scale and K/V quantize stages and the
// vector divider, each on its own streams.
module sn_rnd
  import sn_pkg::*;
#(
    // Fewer lanes, and the divider left out, for the layout build only
    parameter int BUILT_LANES = LANES,
    parameter bit DIVIDER     = 1'b1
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

  // The layout build lays the divider out alone as its own unit
  if (DIVIDER) begin : g_divider
    sn_rnd_vdiv #(
        .BUILT_LANES(BUILT_LANES)
    ) u_vdiv (
        .clk(clk),
        .rst_n(rst_n),
        .flush(job.flush),
        .vdiv_nrm(vdiv_nrm),
        .vdiv_att(vdiv_att)
    );
  end else begin : g_no_divider
    assign vdiv_nrm.req_ready = 1'b0;
    assign vdiv_nrm.rsp_valid = 1'b0;
    assign vdiv_nrm.rsp_quo   = '0;
    assign vdiv_nrm.rsp_tag   = '0;
    assign vdiv_nrm.rsp_last  = 1'b0;
    assign vdiv_att.req_ready = 1'b0;
    assign vdiv_att.rsp_valid = 1'b0;
    assign vdiv_att.rsp_quo   = '0;
    assign vdiv_att.rsp_tag   = '0;
    assign vdiv_att.rsp_last  = 1'b0;
  end

endmodule
