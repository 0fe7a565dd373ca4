// Exact rounding unit: the epilogue scale and K/V quantize stages and the
// vector divider, each on its own streams.
module sn_rnd
  import sn_pkg::*;
#(
    // Layout build only: fewer lanes and alpha entries, and the divider or
    // the quantize stage left out
    parameter int BUILT_LANES = LANES,
    parameter int ALPHA_DEPTH = L_MAX * 7,
    parameter bit DIVIDER     = 1'b1,
    parameter bit QUANT       = 1'b1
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
      .BUILT_LANES(BUILT_LANES),
      .ALPHA_DEPTH(ALPHA_DEPTH)
  ) u_scale (
      .clk(clk),
      .rst_n(rst_n),
      .flush(job.flush),
      .tbl(tbl),
      .epi_in(epi_in),
      .epi_out(epi_scaled)
  );

  // The layout build can lay the quantize stage out alone as well
  if (QUANT) begin : g_quant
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
  end else begin : g_no_quant
    assign epi_rotated.ready = 1'b0;
    assign epi_out.valid = 1'b0;
    assign epi_out.beat = '0;
    assign kv_wr.valid = 1'b0;
    assign kv_wr.is_v = 1'b0;
    assign kv_wr.pos = '0;
    assign kv_wr.head = '0;
    assign kv_wr.word = '0;
    assign kv_wr.code = '0;
    assign kv_wr.amax = '0;
    assign kv_wr.last = 1'b0;
  end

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
