// Stream assertions at the ports of sn_rnd
module sn_rnd_chk
  import sn_pkg::*;
#(
    parameter int EPI_W,
    parameter int KV_W  = 1 + POS_W + HEAD_W + 2 + LANES * CODE_W + AMAX_W + 1,
    parameter int REQ_W = LANES * DIV_NUM_W + DIV_DEN_W + 1 + 16 + 1,
    parameter int RSP_W = LANES * ACT_W + 16 + 1
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic in_valid,
    input logic in_ready,
    input logic [EPI_W-1:0] in_data,
    input logic scaled_valid,
    input logic scaled_ready,
    input logic [EPI_W-1:0] scaled_data,
    input logic rotated_valid,
    input logic rotated_ready,
    input logic [EPI_W-1:0] rotated_data,
    input logic rotated_kv,
    input logic [1:0] rotated_word,
    input logic out_valid,
    input logic out_ready,
    input logic [EPI_W-1:0] out_data,
    input logic kv_valid,
    input logic kv_ready,
    input logic [KV_W-1:0] kv_data,
    input logic [1:0] kv_word,

    input logic nrm_req_valid,
    input logic nrm_req_ready,
    input logic [REQ_W-1:0] nrm_req_data,
    input logic nrm_rsp_valid,
    input logic nrm_rsp_ready,
    input logic [RSP_W-1:0] nrm_rsp_data,
    input logic att_req_valid,
    input logic att_req_ready,
    input logic [REQ_W-1:0] att_req_data,
    input logic att_rsp_valid,
    input logic att_rsp_ready,
    input logic [RSP_W-1:0] att_rsp_data
);

  // Held streams
  a_in_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (in_valid && !in_ready) |=> (in_valid && $stable(
      in_data
  )));

  a_scaled_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (scaled_valid && !scaled_ready) |=> (scaled_valid && $stable(
      scaled_data
  )));

  a_rotated_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (rotated_valid && !rotated_ready) |=> (rotated_valid && $stable(
      rotated_data
  )));

  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (out_valid && !out_ready) |=> (out_valid && $stable(
      out_data
  )));

  a_kv_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (kv_valid && !kv_ready) |=> (kv_valid && $stable(
      kv_data
  )));

  a_nrm_req_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (nrm_req_valid && !nrm_req_ready) |=> (nrm_req_valid && $stable(
      nrm_req_data
  )));

  a_nrm_rsp_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (nrm_rsp_valid && !nrm_rsp_ready) |=> (nrm_rsp_valid && $stable(
      nrm_rsp_data
  )));

  a_att_req_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (att_req_valid && !att_req_ready) |=> (att_req_valid && $stable(
      att_req_data
  )));

  a_att_rsp_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (att_rsp_valid && !att_rsp_ready) |=> (att_rsp_valid && $stable(
      att_rsp_data
  )));

  // K and V heads come as four beats, words 0 to 3, on both sides
  logic [1:0] rotated_expected;
  logic [1:0] kv_expected;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      rotated_expected <= '0;
      kv_expected <= '0;
    end else begin
      if (rotated_valid && rotated_ready && rotated_kv) begin
        rotated_expected <= rotated_expected + 1'b1;
      end
      if (kv_valid && kv_ready) begin
        kv_expected <= kv_expected + 1'b1;
      end
    end
  end

  a_rotated_grouping :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (rotated_valid && rotated_kv) |-> (rotated_word == rotated_expected));

  a_kv_grouping :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      kv_valid |-> (kv_word == kv_expected));

endmodule

bind sn_rnd sn_rnd_chk #(
    .EPI_W($bits(sn_pkg::epi_beat_t))
) u_sn_rnd_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flush(job.flush),
    .in_valid(epi_in.valid),
    .in_ready(epi_in.ready),
    .in_data(epi_in.beat),
    .scaled_valid(epi_scaled.valid),
    .scaled_ready(epi_scaled.ready),
    .scaled_data(epi_scaled.beat),
    .rotated_valid(epi_rotated.valid),
    .rotated_ready(epi_rotated.ready),
    .rotated_data(epi_rotated.beat),
    .rotated_kv(epi_rotated.beat.tags.matrix inside {sn_pkg::MAT_K, sn_pkg::MAT_V}),
    .rotated_word(epi_rotated.beat.tags.col[4:3]),
    .out_valid(epi_out.valid),
    .out_ready(epi_out.ready),
    .out_data(epi_out.beat),
    .kv_valid(kv_wr.valid),
    .kv_ready(kv_wr.ready),
    .kv_data({kv_wr.is_v, kv_wr.pos, kv_wr.head, kv_wr.word, kv_wr.code, kv_wr.amax, kv_wr.last}),
    .kv_word(kv_wr.word),
    .nrm_req_valid(vdiv_nrm.req_valid),
    .nrm_req_ready(vdiv_nrm.req_ready),
    .nrm_req_data({
      vdiv_nrm.req_num, vdiv_nrm.req_den, vdiv_nrm.req_first, vdiv_nrm.req_tag, vdiv_nrm.req_last
    }),
    .nrm_rsp_valid(vdiv_nrm.rsp_valid),
    .nrm_rsp_ready(vdiv_nrm.rsp_ready),
    .nrm_rsp_data({vdiv_nrm.rsp_quo, vdiv_nrm.rsp_tag, vdiv_nrm.rsp_last}),
    .att_req_valid(vdiv_att.req_valid),
    .att_req_ready(vdiv_att.req_ready),
    .att_req_data({
      vdiv_att.req_num, vdiv_att.req_den, vdiv_att.req_first, vdiv_att.req_tag, vdiv_att.req_last
    }),
    .att_rsp_valid(vdiv_att.rsp_valid),
    .att_rsp_ready(vdiv_att.rsp_ready),
    .att_rsp_data({vdiv_att.rsp_quo, vdiv_att.rsp_tag, vdiv_att.rsp_last})
);
