// Formal top: sn_spm with every client free, for the spill guard
module spill_formal
  import sn_pkg::*;
#(
    parameter int C_CAP = 32,
    parameter int H_CAP = 4,
    parameter int F_CAP = 336
) (
    input logic clk,
    input logic rst_n,

    input job_t job_shape,
    input logic flush,
    input logic op_valid,
    input op_t  op_request,

    input logic [2:0] vec_rd_valid,
    input vreg_e [2:0] vec_rd_region,
    input logic [2:0][POS_W-1:0] vec_rd_row,
    input logic [2:0][VWORD_W-1:0] vec_rd_word,

    input logic [3:0] vec_wr_valid,
    input vreg_e [3:0] vec_wr_region,
    input logic [3:0][POS_W-1:0] vec_wr_row,
    input logic [3:0][VWORD_W-1:0] vec_wr_word,
    input logic [3:0][LANES-1:0][ACT_W-1:0] vec_wr_data,

    input logic [1:0] code_rd_valid,
    input creg_e [1:0] code_rd_region,
    input logic [1:0][SLOT_W-1:0] code_rd_slot,
    input logic [1:0][SLICE_W-1:0] code_rd_slice,

    input logic code_wr_valid,
    input creg_e code_wr_region,
    input logic [SLOT_W-1:0] code_wr_slot,
    input logic [VWORD_W-1:0] code_wr_word,
    input logic [LANES-1:0][CODE_W-1:0] code_wr_code,
    input logic code_wr_amax_valid,
    input logic [AMAX_W-1:0] code_wr_amax,

    input logic kv_wr_valid,
    input logic kv_wr_is_v,
    input logic [POS_W-1:0] kv_wr_pos,
    input logic [HEAD_W-1:0] kv_wr_head,
    input logic [1:0] kv_wr_word,
    input logic [LANES-1:0][CODE_W-1:0] kv_wr_code,
    input logic [AMAX_W-1:0] kv_wr_amax,
    input logic kv_wr_last,

    input logic kv_rd_valid,
    input logic kv_rd_is_v,
    input logic [POS_W-1:0] kv_rd_pos,
    input logic [1:0] kv_rd_group,

    input logic dma_rd_req_ready,
    input logic dma_rd_data_valid,
    input logic [BEAT_W-1:0] dma_rd_data,
    input logic dma_rd_data_last,
    input logic dma_rd_data_err,
    input logic dma_wr_req_ready,
    input logic dma_wr_data_ready
);

  // Every client is a free input, limited only by the rules in spill_track
  sn_job_if job ();
  sn_op_if op ();
  sn_vec_rd_if vec_rd_nrm ();
  sn_vec_rd_if vec_rd_att ();
  sn_vec_rd_if vec_rd_ffn ();
  sn_vec_wr_if vec_wr_nrm ();
  sn_vec_wr_if vec_wr_att ();
  sn_vec_wr_if vec_wr_ffn ();
  sn_vec_wr_if vec_wr_head ();
  sn_code_rd_if code_rd_tmx ();
  sn_code_rd_if code_rd_head ();
  sn_code_wr_if code_wr_nrm ();
  sn_kv_wr_if kv_wr ();
  sn_kv_rd_if kv_rd ();
  sn_dma_rd_if dma_rd ();
  sn_dma_wr_if dma_wr ();
  sn_sink_if sink ();

  assign job.job = job_shape;
  assign job.flush = flush;
  assign op.valid = op_valid;
  assign op.op = op_request;

  assign vec_rd_nrm.req_valid = vec_rd_valid[0];
  assign vec_rd_nrm.req_region = vec_rd_region[0];
  assign vec_rd_nrm.req_row = vec_rd_row[0];
  assign vec_rd_nrm.req_word = vec_rd_word[0];
  assign vec_rd_att.req_valid = vec_rd_valid[1];
  assign vec_rd_att.req_region = vec_rd_region[1];
  assign vec_rd_att.req_row = vec_rd_row[1];
  assign vec_rd_att.req_word = vec_rd_word[1];
  assign vec_rd_ffn.req_valid = vec_rd_valid[2];
  assign vec_rd_ffn.req_region = vec_rd_region[2];
  assign vec_rd_ffn.req_row = vec_rd_row[2];
  assign vec_rd_ffn.req_word = vec_rd_word[2];

  assign vec_wr_nrm.valid = vec_wr_valid[0];
  assign vec_wr_nrm.region = vec_wr_region[0];
  assign vec_wr_nrm.row = vec_wr_row[0];
  assign vec_wr_nrm.word = vec_wr_word[0];
  assign vec_wr_nrm.data = vec_wr_data[0];
  assign vec_wr_att.valid = vec_wr_valid[1];
  assign vec_wr_att.region = vec_wr_region[1];
  assign vec_wr_att.row = vec_wr_row[1];
  assign vec_wr_att.word = vec_wr_word[1];
  assign vec_wr_att.data = vec_wr_data[1];
  assign vec_wr_ffn.valid = vec_wr_valid[2];
  assign vec_wr_ffn.region = vec_wr_region[2];
  assign vec_wr_ffn.row = vec_wr_row[2];
  assign vec_wr_ffn.word = vec_wr_word[2];
  assign vec_wr_ffn.data = vec_wr_data[2];
  assign vec_wr_head.valid = vec_wr_valid[3];
  assign vec_wr_head.region = vec_wr_region[3];
  assign vec_wr_head.row = vec_wr_row[3];
  assign vec_wr_head.word = vec_wr_word[3];
  assign vec_wr_head.data = vec_wr_data[3];

  assign code_rd_tmx.req_valid = code_rd_valid[0];
  assign code_rd_tmx.req_region = code_rd_region[0];
  assign code_rd_tmx.req_slot = code_rd_slot[0];
  assign code_rd_tmx.req_slice = code_rd_slice[0];
  assign code_rd_head.req_valid = code_rd_valid[1];
  assign code_rd_head.req_region = code_rd_region[1];
  assign code_rd_head.req_slot = code_rd_slot[1];
  assign code_rd_head.req_slice = code_rd_slice[1];

  assign code_wr_nrm.valid = code_wr_valid;
  assign code_wr_nrm.region = code_wr_region;
  assign code_wr_nrm.slot = code_wr_slot;
  assign code_wr_nrm.word = code_wr_word;
  assign code_wr_nrm.code = code_wr_code;
  assign code_wr_nrm.amax_valid = code_wr_amax_valid;
  assign code_wr_nrm.amax = code_wr_amax;

  assign kv_wr.valid = kv_wr_valid;
  assign kv_wr.is_v = kv_wr_is_v;
  assign kv_wr.pos = kv_wr_pos;
  assign kv_wr.head = kv_wr_head;
  assign kv_wr.word = kv_wr_word;
  assign kv_wr.code = kv_wr_code;
  assign kv_wr.amax = kv_wr_amax;
  assign kv_wr.last = kv_wr_last;

  assign kv_rd.req_valid = kv_rd_valid;
  assign kv_rd.req_is_v = kv_rd_is_v;
  assign kv_rd.req_pos = kv_rd_pos;
  assign kv_rd.req_group = kv_rd_group;

  assign dma_rd.req_ready = dma_rd_req_ready;
  assign dma_rd.data_valid = dma_rd_data_valid;
  assign dma_rd.data = dma_rd_data;
  assign dma_rd.data_last = dma_rd_data_last;
  assign dma_rd.data_err = dma_rd_data_err;
  assign dma_wr.req_ready = dma_wr_req_ready;
  assign dma_wr.data_ready = dma_wr_data_ready;

  sn_spm #(
      .C_CAP(C_CAP),
      .H_CAP(H_CAP),
      .F_CAP(F_CAP)
  ) u_spm (
      .clk(clk),
      .rst_n(rst_n),
      .job(job),
      .op(op),
      .vec_rd_nrm(vec_rd_nrm),
      .vec_rd_att(vec_rd_att),
      .vec_rd_ffn(vec_rd_ffn),
      .vec_wr_nrm(vec_wr_nrm),
      .vec_wr_att(vec_wr_att),
      .vec_wr_ffn(vec_wr_ffn),
      .vec_wr_head(vec_wr_head),
      .code_rd_tmx(code_rd_tmx),
      .code_rd_head(code_rd_head),
      .code_wr_nrm(code_wr_nrm),
      .kv_wr(kv_wr),
      .kv_rd(kv_rd),
      .dma_rd(dma_rd),
      .dma_wr(dma_wr),
      .sink(sink)
  );

  // Reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assume property (@(posedge clk) started || !rst_n);

endmodule

// The tracker sits inside sn_spm to see its grants
bind sn_spm spill_track #(
    .C_CAP(C_CAP),
    .H_CAP(H_CAP)
) u_spill_track (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .heads(job.job.heads),
    .op_valid(op.valid),
    .op_ready(op.ready),
    .op(op.op),
    .op_done(op.done),
    .rd_fire(rd_fire),
    .rd_row(u_arb.rd_row),
    .rsp_stage1(rsp_stage1),
    .rsp_stage2(rsp_stage2),
    .rsp_valid(rsp_valid),
    .wr_fire(u_arb.wr_fire),
    .wr_target(u_arb.wr_target),
    .wr_row(u_arb.wr_row),
    .client_valid({
      kv_wr.valid,
      code_wr_nrm.valid,
      vec_wr_head.valid,
      vec_wr_ffn.valid,
      vec_wr_att.valid,
      vec_wr_nrm.valid
    }),
    .client_ready({
      kv_wr.ready,
      code_wr_nrm.ready,
      vec_wr_head.ready,
      vec_wr_ffn.ready,
      vec_wr_att.ready,
      vec_wr_nrm.ready
    }),
    .client_f_store({
      code_wr_nrm.region == sn_pkg::CREG_FCODES,
      vec_wr_head.region == sn_pkg::VREG_F,
      vec_wr_ffn.region == sn_pkg::VREG_F,
      vec_wr_att.region == sn_pkg::VREG_F,
      vec_wr_nrm.region == sn_pkg::VREG_F
    }),
    .client_kv_pos(kv_wr.pos)
);

// Output FIFO contents of the spill, which induction cannot reach otherwise.
// The bind names the instance, because the save's queue is an sn_fifo too.
bind sn_fifo : spill_formal.u_spm.u_spill.u_out spill_out_track #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_spill_out_track (
    .clk(clk),
    .count(count),
    .rd_ptr(rd_ptr),
    .wr_ptr(wr_ptr),
    .mem(mem)
);
