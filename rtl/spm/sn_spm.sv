// Scratchpad: the X prefix, H and A buffers, the code buffer and the K/V bank
// with the F store laid over it, the K/V spill and fill, and the save and
// restore of X rows at a session switch. Each region takes
// at most one read and one write per cycle, granted in fixed priority order.
// Client readies are registered: a request that loses its region is held and
// granted first, and no client is taken until every held request is granted,
// so regions see requests in the order they were taken. A read answers three
// cycles after its grant and sees every write taken in an earlier cycle,
// because reads forward from the banks' write buffers.
module sn_spm #(
    parameter int C_CAP = sn_pkg::C_MAX,
    parameter int H_CAP = sn_pkg::H_MAX,
    parameter int F_CAP = sn_pkg::F_MAX,
    // Lanes built in the layout build. The ports keep their product width,
    // and the lanes that are not built read as zero.
    parameter int KV_LANES = sn_pkg::ATT_LANES,
    parameter int VEC_LANES = sn_pkg::LANES,
    parameter int SLICE_BANKS = sn_pkg::TILE_COLS / sn_pkg::LANES,
    // Code slots that keep their maxima, fewer only in the layout build
    parameter int AMAX_SLOTS = sn_pkg::BLOCK_MAX,
    // The layout build lays out the K/V bank alone as its own unit
    parameter bit KV_BANK = 1'b1
) (
    input logic clk,
    input logic rst_n,

    sn_job_if.unit job,
    sn_op_if.unit  op,

    sn_vec_rd_if.spm vec_rd_nrm,
    sn_vec_rd_if.spm vec_rd_att,
    sn_vec_rd_if.spm vec_rd_ffn,

    sn_vec_wr_if.spm vec_wr_nrm,
    sn_vec_wr_if.spm vec_wr_att,
    sn_vec_wr_if.spm vec_wr_ffn,
    sn_vec_wr_if.spm vec_wr_head,

    sn_code_rd_if.spm code_rd_tmx,
    sn_code_rd_if.spm code_rd_head,
    sn_code_wr_if.spm code_wr_nrm,

    sn_kv_wr_if.spm kv_wr,
    sn_kv_rd_if.spm kv_rd,

    sn_dma_rd_if.client dma_rd,
    sn_dma_wr_if.client dma_wr,

    sn_sink_if.sink sink
);
  import sn_pkg::*;

  localparam int D_CAP = HEAD_DIM * H_CAP;
  localparam int D_WORDS = D_CAP / LANES;
  localparam int F_ROWS = ffn_block_rows(C_CAP, D_CAP, F_CAP);
  localparam int VEC_BITS = LANES * ACT_W;
  localparam int VEC_BUILT = VEC_LANES * ACT_W;
  localparam logic [VEC_BITS-1:0] VEC_MASK = {VEC_BITS{1'b1}} >> (VEC_BITS - VEC_BUILT);
  localparam int CODE_BITS = LANES * CODE_W;
  localparam int SLICE_BITS = TILE_COLS * CODE_W;
  localparam int LINE_BITS = ATT_LANES * CODE_W;
  localparam int AMAX_BITS = ATT_HEADS * AMAX_W;
  localparam int H_ROWS = 2;

  // Readers in priority order
  localparam int READERS = 7;
  localparam int RD_NRM = 0;
  localparam int RD_ATT = 1;
  localparam int RD_FFN = 2;
  localparam int RD_TMX = 3;
  localparam int RD_HEAD = 4;
  localparam int RD_KV = 5;
  localparam int RD_SPILL = 6;

  // Writers in priority order, except the fill, which comes first
  localparam int WRITERS = 7;
  localparam int WR_NRM = 0;
  localparam int WR_ATT = 1;
  localparam int WR_FFN = 2;
  localparam int WR_HEAD = 3;
  localparam int WR_CODE = 4;
  localparam int WR_KV = 5;
  localparam int WR_FILL = 6;

  function automatic spm_array_e vec_array(input vreg_e region);
    case (region)
      VREG_X:  return ARRAY_X;
      VREG_H:  return ARRAY_H;
      VREG_A:  return ARRAY_A;
      default: return ARRAY_KV;
    endcase
  endfunction

  function automatic spm_array_e code_array(input creg_e region);
    return (region == CREG_CODEBUF) ? ARRAY_CODE : ARRAY_KV;
  endfunction

  // Spill and fill
  logic spill_rd_valid;
  logic spill_rd_is_v;
  logic [POS_W-1:0] spill_rd_pos;
  logic [VWORD_W-1:0] spill_rd_index;
  logic [BEAT_W-1:0] rsp_spill_code;
  logic [AMAX_BITS-1:0] rsp_spill_amax;
  logic fill_valid;
  logic fill_max;
  logic fill_is_v;
  logic [POS_W-1:0] fill_pos;
  logic [VWORD_W-1:0] fill_index;
  logic [BEAT_W-1:0] fill_data;
  logic spill_rd_ready;
  logic flush;

  assign flush = job.flush;

  // Save and restore share the op port, the spill's read port, the fill's
  // write port and both bus clients with the spill and fill, one at a time
  logic spill_op_valid;
  logic spill_op_ready;
  logic spill_op_done;
  logic save_active;
  logic spill_dma_rd_valid;
  logic [ADDR_W-1:0] spill_dma_rd_addr;
  logic [DMA_WORDS_W-1:0] spill_dma_rd_words;
  src_e spill_dma_rd_src;
  logic spill_dma_wr_valid;
  logic [ADDR_W-1:0] spill_dma_wr_addr;
  logic [DMA_BEATS_W-1:0] spill_dma_wr_beats;
  src_e spill_dma_wr_src;
  logic spill_dma_wr_data_valid;
  logic [BEAT_W-1:0] spill_dma_wr_data;
  logic [BEAT_BYTES-1:0] spill_dma_wr_strb;
  logic spill_dma_wr_data_last;

  sn_spm_spill #(
      .C_CAP(C_CAP),
      .H_CAP(H_CAP)
  ) u_spill (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .kv_base(job.job.kv_base),
      .kv_base1(job.job.kv_base1),
      .context_rows(job.job.c),
      .heads(job.job.heads),
      .op_valid(spill_op_valid),
      .op_ready(spill_op_ready),
      .op(op.op),
      .op_done(spill_op_done),
      .rd_valid(spill_rd_valid),
      .rd_ready(spill_rd_ready),
      .rd_is_v(spill_rd_is_v),
      .rd_pos(spill_rd_pos),
      .rd_index(spill_rd_index),
      .rsp_code(rsp_spill_code),
      .rsp_amax(rsp_spill_amax),
      .wr_valid(fill_valid),
      .wr_max(fill_max),
      .wr_is_v(fill_is_v),
      .wr_pos(fill_pos),
      .wr_index(fill_index),
      .wr_data(fill_data),
      .dma_rd_valid(spill_dma_rd_valid),
      .dma_rd_ready(dma_rd.req_ready),
      .dma_rd_addr(spill_dma_rd_addr),
      .dma_rd_words(spill_dma_rd_words),
      .dma_rd_src(spill_dma_rd_src),
      .dma_data_valid(dma_rd.data_valid),
      .dma_data(dma_rd.data),
      .dma_data_err(dma_rd.data_err),
      .dma_wr_valid(spill_dma_wr_valid),
      .dma_wr_ready(dma_wr.req_ready),
      .dma_wr_addr(spill_dma_wr_addr),
      .dma_wr_beats(spill_dma_wr_beats),
      .dma_wr_src(spill_dma_wr_src),
      .dma_wr_data_valid(spill_dma_wr_data_valid),
      .dma_wr_data_ready(dma_wr.data_ready),
      .dma_wr_data(spill_dma_wr_data),
      .dma_wr_strb(spill_dma_wr_strb),
      .dma_wr_data_last(spill_dma_wr_data_last)
  );

  logic save_rd_valid;
  logic [POS_W-1:0] save_rd_row;
  logic [VWORD_W-1:0] save_rd_word;
  logic [VEC_BITS-1:0] rsp_save_data;
  logic restore_valid;
  logic [POS_W-1:0] restore_row;
  logic [VWORD_W-1:0] restore_word;
  logic [VEC_BITS-1:0] restore_data;
  logic [READERS-1:0] rsp_valid;

  sn_spm_save #(
      .C_CAP(C_CAP),
      .H_CAP(H_CAP),
      .VEC_LANES(VEC_LANES)
  ) u_save (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .heads(job.job.heads),
      .op(op),
      .spill_op_valid(spill_op_valid),
      .spill_op_ready(spill_op_ready),
      .spill_op_done(spill_op_done),
      .active(save_active),
      .rd_valid(save_rd_valid),
      .rd_ready(spill_rd_ready),
      .rd_row(save_rd_row),
      .rd_word(save_rd_word),
      .rsp_valid(rsp_valid[RD_SPILL]),
      .rsp_data(rsp_save_data),
      .wr_valid(restore_valid),
      .wr_row(restore_row),
      .wr_word(restore_word),
      .wr_data(restore_data),
      .dma_rd(dma_rd),
      .dma_wr(dma_wr),
      .spill_rd_valid(spill_dma_rd_valid),
      .spill_rd_addr(spill_dma_rd_addr),
      .spill_rd_words(spill_dma_rd_words),
      .spill_rd_src(spill_dma_rd_src),
      .spill_wr_valid(spill_dma_wr_valid),
      .spill_wr_addr(spill_dma_wr_addr),
      .spill_wr_beats(spill_dma_wr_beats),
      .spill_wr_src(spill_dma_wr_src),
      .spill_wr_data_valid(spill_dma_wr_data_valid),
      .spill_wr_data(spill_dma_wr_data),
      .spill_wr_strb(spill_dma_wr_strb),
      .spill_wr_data_last(spill_dma_wr_data_last)
  );

  // Client read requests
  logic [READERS-1:0] in_rd_valid;
  spm_array_e [READERS-1:0] in_rd_target;
  logic [READERS-1:0][POS_W-1:0] in_rd_row;
  logic [READERS-1:0][VWORD_W-1:0] in_rd_index;
  logic [READERS-1:0] in_rd_is_v;

  assign in_rd_valid[RD_NRM] = vec_rd_nrm.req_valid;
  assign in_rd_target[RD_NRM] = vec_array(vec_rd_nrm.req_region);
  assign in_rd_row[RD_NRM] = vec_rd_nrm.req_row;
  assign in_rd_index[RD_NRM] = vec_rd_nrm.req_word;
  assign in_rd_is_v[RD_NRM] = 1'b0;

  assign in_rd_valid[RD_ATT] = vec_rd_att.req_valid;
  assign in_rd_target[RD_ATT] = vec_array(vec_rd_att.req_region);
  assign in_rd_row[RD_ATT] = vec_rd_att.req_row;
  assign in_rd_index[RD_ATT] = vec_rd_att.req_word;
  assign in_rd_is_v[RD_ATT] = 1'b0;

  assign in_rd_valid[RD_FFN] = vec_rd_ffn.req_valid;
  assign in_rd_target[RD_FFN] = vec_array(vec_rd_ffn.req_region);
  assign in_rd_row[RD_FFN] = vec_rd_ffn.req_row;
  assign in_rd_index[RD_FFN] = vec_rd_ffn.req_word;
  assign in_rd_is_v[RD_FFN] = 1'b0;

  assign in_rd_valid[RD_TMX] = code_rd_tmx.req_valid;
  assign in_rd_target[RD_TMX] = code_array(code_rd_tmx.req_region);
  assign in_rd_row[RD_TMX] = POS_W'(code_rd_tmx.req_slot);
  assign in_rd_index[RD_TMX] = VWORD_W'(code_rd_tmx.req_slice);
  assign in_rd_is_v[RD_TMX] = 1'b0;

  assign in_rd_valid[RD_HEAD] = code_rd_head.req_valid;
  assign in_rd_target[RD_HEAD] = code_array(code_rd_head.req_region);
  assign in_rd_row[RD_HEAD] = POS_W'(code_rd_head.req_slot);
  assign in_rd_index[RD_HEAD] = VWORD_W'(code_rd_head.req_slice);
  assign in_rd_is_v[RD_HEAD] = 1'b0;

  assign in_rd_valid[RD_KV] = kv_rd.req_valid;
  assign in_rd_target[RD_KV] = ARRAY_KV;
  assign in_rd_row[RD_KV] = kv_rd.req_pos;
  assign in_rd_index[RD_KV] = VWORD_W'(kv_rd.req_group);
  assign in_rd_is_v[RD_KV] = kv_rd.req_is_v;

  assign in_rd_valid[RD_SPILL] = spill_rd_valid || save_rd_valid;
  assign in_rd_target[RD_SPILL] = save_active ? ARRAY_X : ARRAY_KV;
  assign in_rd_row[RD_SPILL] = save_active ? save_rd_row : spill_rd_pos;
  assign in_rd_index[RD_SPILL] = save_active ? save_rd_word : spill_rd_index;
  assign in_rd_is_v[RD_SPILL] = spill_rd_is_v;

  // Client write requests
  logic [WRITERS-1:0] in_wr_valid;
  spm_array_e [WRITERS-1:0] in_wr_target;
  logic [WRITERS-1:0][POS_W-1:0] in_wr_row;
  logic [WRITERS-1:0][VWORD_W-1:0] in_wr_index;
  logic [WRITERS-1:0][VEC_BITS-1:0] in_wr_data;
  logic [WRITERS-1:0] in_wr_is_v;
  logic [WRITERS-1:0] in_wr_amax_valid;
  logic [WRITERS-1:0][AMAX_W-1:0] in_wr_amax;

  assign in_wr_valid[WR_NRM] = vec_wr_nrm.valid;
  assign in_wr_target[WR_NRM] = vec_array(vec_wr_nrm.region);
  assign in_wr_row[WR_NRM] = vec_wr_nrm.row;
  assign in_wr_index[WR_NRM] = vec_wr_nrm.word;
  assign in_wr_data[WR_NRM] = vec_wr_nrm.data & VEC_MASK;
  assign in_wr_is_v[WR_NRM] = 1'b0;
  assign in_wr_amax_valid[WR_NRM] = 1'b0;
  assign in_wr_amax[WR_NRM] = '0;

  assign in_wr_valid[WR_ATT] = vec_wr_att.valid;
  assign in_wr_target[WR_ATT] = vec_array(vec_wr_att.region);
  assign in_wr_row[WR_ATT] = vec_wr_att.row;
  assign in_wr_index[WR_ATT] = vec_wr_att.word;
  assign in_wr_data[WR_ATT] = vec_wr_att.data & VEC_MASK;
  assign in_wr_is_v[WR_ATT] = 1'b0;
  assign in_wr_amax_valid[WR_ATT] = 1'b0;
  assign in_wr_amax[WR_ATT] = '0;

  assign in_wr_valid[WR_FFN] = vec_wr_ffn.valid;
  assign in_wr_target[WR_FFN] = vec_array(vec_wr_ffn.region);
  assign in_wr_row[WR_FFN] = vec_wr_ffn.row;
  assign in_wr_index[WR_FFN] = vec_wr_ffn.word;
  assign in_wr_data[WR_FFN] = vec_wr_ffn.data & VEC_MASK;
  assign in_wr_is_v[WR_FFN] = 1'b0;
  assign in_wr_amax_valid[WR_FFN] = 1'b0;
  assign in_wr_amax[WR_FFN] = '0;

  assign in_wr_valid[WR_HEAD] = vec_wr_head.valid;
  assign in_wr_target[WR_HEAD] = vec_array(vec_wr_head.region);
  assign in_wr_row[WR_HEAD] = vec_wr_head.row;
  assign in_wr_index[WR_HEAD] = vec_wr_head.word;
  assign in_wr_data[WR_HEAD] = vec_wr_head.data & VEC_MASK;
  assign in_wr_is_v[WR_HEAD] = 1'b0;
  assign in_wr_amax_valid[WR_HEAD] = 1'b0;
  assign in_wr_amax[WR_HEAD] = '0;

  assign in_wr_valid[WR_CODE] = code_wr_nrm.valid;
  assign in_wr_target[WR_CODE] = code_array(code_wr_nrm.region);
  assign in_wr_row[WR_CODE] = POS_W'(code_wr_nrm.slot);
  assign in_wr_index[WR_CODE] = code_wr_nrm.word;
  assign in_wr_data[WR_CODE] = VEC_BITS'(code_wr_nrm.code);
  assign in_wr_is_v[WR_CODE] = 1'b0;
  assign in_wr_amax_valid[WR_CODE] = code_wr_nrm.amax_valid;
  assign in_wr_amax[WR_CODE] = code_wr_nrm.amax;

  // A K/V beat is addressed by its 8-code word within the position, and
  // the head maximum is written with word 0.
  assign in_wr_valid[WR_KV] = kv_wr.valid;
  assign in_wr_target[WR_KV] = ARRAY_KV;
  assign in_wr_row[WR_KV] = kv_wr.pos;
  assign in_wr_index[WR_KV] = VWORD_W'({kv_wr.head, kv_wr.word});
  assign in_wr_data[WR_KV] = VEC_BITS'(kv_wr.code);
  assign in_wr_is_v[WR_KV] = kv_wr.is_v;
  assign in_wr_amax_valid[WR_KV] = (kv_wr.word == 2'd0);
  assign in_wr_amax[WR_KV] = kv_wr.amax;

  assign in_wr_valid[WR_FILL] = fill_valid || restore_valid;
  assign in_wr_target[WR_FILL] = save_active ? ARRAY_X : ARRAY_KV;
  assign in_wr_row[WR_FILL] = save_active ? restore_row : fill_pos;
  assign in_wr_index[WR_FILL] = save_active ? restore_word : fill_index;
  assign in_wr_data[WR_FILL] = save_active ? restore_data : VEC_BITS'(fill_data);
  assign in_wr_is_v[WR_FILL] = fill_is_v;
  assign in_wr_amax_valid[WR_FILL] = 1'b0;
  assign in_wr_amax[WR_FILL] = '0;

  // Hold stage and arbitration
  logic accept;
  logic [READERS-1:0] rd_fire;
  spm_array_e [READERS-1:0] rd_target;
  logic [SPM_ARRAYS-1:0] array_room;
  logic [SPM_ARRAYS-1:0] array_rd_req;
  logic [SPM_ARRAYS-1:0][POS_W-1:0] array_rd_row;
  logic [SPM_ARRAYS-1:0][VWORD_W-1:0] array_rd_index;
  logic [SPM_ARRAYS-1:0] array_wr_req;
  logic [SPM_ARRAYS-1:0][POS_W-1:0] array_wr_row;
  logic [SPM_ARRAYS-1:0][VWORD_W-1:0] array_wr_index;
  logic [SPM_ARRAYS-1:0][VEC_BITS-1:0] array_wr_data;
  logic [READERS-1:0] kv_rd_sel;
  logic [WRITERS-1:0] kv_wr_sel;
  logic kv_rd_is_v;
  logic kv_wr_is_v;
  logic kv_wr_amax_valid;
  logic [AMAX_W-1:0] kv_wr_amax;
  logic code_wr_amax_valid;
  logic [AMAX_W-1:0] code_wr_amax;

  sn_spm_arb #(
      .VEC_LANES(VEC_LANES),
      .READERS(READERS),
      .WRITERS(WRITERS),
      .RD_SPILL(RD_SPILL),
      .WR_CODE(WR_CODE),
      .WR_KV(WR_KV),
      .WR_FILL(WR_FILL)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_rd_valid(in_rd_valid),
      .in_rd_target(in_rd_target),
      .in_rd_row(in_rd_row),
      .in_rd_index(in_rd_index),
      .in_rd_is_v(in_rd_is_v),
      .in_wr_valid(in_wr_valid),
      .in_wr_target(in_wr_target),
      .in_wr_row(in_wr_row),
      .in_wr_index(in_wr_index),
      .in_wr_data(in_wr_data),
      .in_wr_is_v(in_wr_is_v),
      .in_wr_amax_valid(in_wr_amax_valid),
      .in_wr_amax(in_wr_amax),
      .accept(accept),
      .spill_rd_ready(spill_rd_ready),
      .rd_fire(rd_fire),
      .rd_target(rd_target),
      .array_room(array_room),
      .array_rd_req(array_rd_req),
      .array_rd_row(array_rd_row),
      .array_rd_index(array_rd_index),
      .array_wr_req(array_wr_req),
      .array_wr_row(array_wr_row),
      .array_wr_index(array_wr_index),
      .array_wr_data(array_wr_data),
      .kv_rd_sel(kv_rd_sel),
      .kv_wr_sel(kv_wr_sel),
      .kv_rd_is_v(kv_rd_is_v),
      .kv_wr_is_v(kv_wr_is_v),
      .kv_wr_amax_valid(kv_wr_amax_valid),
      .kv_wr_amax(kv_wr_amax),
      .code_wr_amax_valid(code_wr_amax_valid),
      .code_wr_amax(code_wr_amax)
  );

  assign vec_rd_nrm.req_ready = accept;
  assign vec_rd_att.req_ready = accept;
  assign vec_rd_ffn.req_ready = accept;
  assign code_rd_tmx.req_ready = accept;
  assign code_rd_head.req_ready = accept;
  assign kv_rd.req_ready = accept;

  assign vec_wr_nrm.ready = accept;
  assign vec_wr_att.ready = accept;
  assign vec_wr_ffn.ready = accept;
  assign vec_wr_head.ready = accept;
  assign code_wr_nrm.ready = accept;
  assign kv_wr.ready = accept;

  // Vector regions
  logic [VEC_BITS-1:0] x_data;
  logic [VEC_BITS-1:0] h_data;
  logic [VEC_BITS-1:0] a_data;

  sn_spm_vec #(
      .ROWS(C_CAP),
      .WORDS(D_WORDS),
      .FULL_ROWS(C_MAX),
      .FULL_WORDS(D_MAX / LANES),
      .STORED_LANES(VEC_LANES)
  ) u_x (
      .clk(clk),
      .rst_n(rst_n),
      .rd_req(array_rd_req[ARRAY_X]),
      .rd_row(array_rd_row[ARRAY_X]),
      .rd_word(array_rd_index[ARRAY_X]),
      .rd_data(x_data),
      .wr_req(array_wr_req[ARRAY_X]),
      .wr_row(array_wr_row[ARRAY_X]),
      .wr_word(array_wr_index[ARRAY_X]),
      .wr_data(array_wr_data[ARRAY_X]),
      .room(array_room[ARRAY_X])
  );

  sn_spm_vec #(
      .ROWS(H_ROWS),
      .WORDS(D_WORDS),
      .FULL_WORDS(D_MAX / LANES),
      .STORED_LANES(VEC_LANES)
  ) u_h (
      .clk(clk),
      .rst_n(rst_n),
      .rd_req(array_rd_req[ARRAY_H]),
      .rd_row(array_rd_row[ARRAY_H]),
      .rd_word(array_rd_index[ARRAY_H]),
      .rd_data(h_data),
      .wr_req(array_wr_req[ARRAY_H]),
      .wr_row(array_wr_row[ARRAY_H]),
      .wr_word(array_wr_index[ARRAY_H]),
      .wr_data(array_wr_data[ARRAY_H]),
      .room(array_room[ARRAY_H])
  );

  sn_spm_vec #(
      .ROWS(ATT_BLOCK_MAX),
      .WORDS(D_WORDS),
      .FULL_WORDS(D_MAX / LANES),
      .STORED_LANES(VEC_LANES)
  ) u_a (
      .clk(clk),
      .rst_n(rst_n),
      .rd_req(array_rd_req[ARRAY_A]),
      .rd_row(array_rd_row[ARRAY_A]),
      .rd_word(array_rd_index[ARRAY_A]),
      .rd_data(a_data),
      .wr_req(array_wr_req[ARRAY_A]),
      .wr_row(array_wr_row[ARRAY_A]),
      .wr_word(array_wr_index[ARRAY_A]),
      .wr_data(array_wr_data[ARRAY_A]),
      .room(array_room[ARRAY_A])
  );

  // Code buffer
  logic [SLICE_BITS-1:0] code_data;
  logic [AMAX_W-1:0] code_amax;

  sn_spm_code #(
      .H_CAP(H_CAP),
      .SLICE_BANKS(SLICE_BANKS),
      .AMAX_SLOTS(AMAX_SLOTS)
  ) u_code (
      .clk(clk),
      .rst_n(rst_n),
      .rd_req(array_rd_req[ARRAY_CODE]),
      .rd_slot(SLOT_W'(array_rd_row[ARRAY_CODE])),
      .rd_slice(SLICE_W'(array_rd_index[ARRAY_CODE])),
      .rd_code(code_data),
      .rd_amax(code_amax),
      .wr_req(array_wr_req[ARRAY_CODE]),
      .wr_slot(SLOT_W'(array_wr_row[ARRAY_CODE])),
      .wr_word(array_wr_index[ARRAY_CODE]),
      .wr_code(CODE_BITS'(array_wr_data[ARRAY_CODE])),
      .wr_amax_valid(code_wr_amax_valid),
      .wr_amax(code_wr_amax),
      .room(array_room[ARRAY_CODE])
  );

  // K/V bank and F store
  logic [LINE_BITS-1:0] kv_data;
  logic [AMAX_BITS-1:0] kv_amax;

  logic kv_write;
  logic fill_write;
  logic spill_read;

  assign kv_write   = kv_wr_sel[WR_KV];
  assign fill_write = kv_wr_sel[WR_FILL];
  assign spill_read = kv_rd_sel[RD_SPILL];

  if (KV_BANK) begin : g_kv
    sn_spm_kv #(
        .C_CAP(C_CAP),
        .H_CAP(H_CAP),
        .F_CAP(F_CAP),
        .F_ROWS(F_ROWS),
        .LINE_LANES(KV_LANES)
    ) u_kv (
        .clk(clk),
        .rst_n(rst_n),
        .rd_req(array_rd_req[ARRAY_KV]),
        .rd_kv(kv_rd_sel[RD_KV]),
        .rd_beat(spill_read),
        .rd_code(kv_rd_sel[RD_TMX] || kv_rd_sel[RD_HEAD]),
        .rd_is_v(kv_rd_is_v),
        .rd_row(array_rd_row[ARRAY_KV]),
        .rd_index(array_rd_index[ARRAY_KV]),
        .rd_data(kv_data),
        .rd_amax(kv_amax),
        .wr_req(array_wr_req[ARRAY_KV]),
        .wr_kv(kv_write),
        .wr_beat(fill_write && !fill_max),
        .wr_max(fill_write && fill_max),
        .wr_code(kv_wr_sel[WR_CODE]),
        .wr_is_v(kv_wr_is_v),
        .wr_row(array_wr_row[ARRAY_KV]),
        .wr_index(array_wr_index[ARRAY_KV]),
        .wr_data(array_wr_data[ARRAY_KV]),
        .wr_amax_valid(kv_wr_amax_valid),
        .wr_amax(kv_wr_amax),
        .room(array_room[ARRAY_KV])
    );
  end else begin : g_no_kv
    assign kv_data = '0;
    assign kv_amax = '0;
    assign array_room[ARRAY_KV] = 1'b1;
  end

  // Response pipeline: stage 1 reads the banks, stage 2 has their data
  logic [READERS-1:0] rsp_stage1;
  logic [READERS-1:0] rsp_stage2;
  spm_array_e [READERS-1:0] rsp_target1;
  spm_array_e [READERS-1:0] rsp_target2;

  // A flush drops the reads still in flight, so a client that was told to
  // stop never sees a stray response
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      rsp_stage1 <= '0;
      rsp_stage2 <= '0;
      rsp_valid  <= '0;
    end else begin
      rsp_stage1 <= rd_fire;
      rsp_stage2 <= rsp_stage1;
      rsp_valid  <= rsp_stage2;
    end
  end

  always_ff @(posedge clk) begin
    rsp_target1 <= rd_target;
    rsp_target2 <= rsp_target1;
  end

  function automatic logic [VEC_BITS-1:0] vec_result(
      input spm_array_e target, input logic [VEC_BITS-1:0] x, input logic [VEC_BITS-1:0] h,
      input logic [VEC_BITS-1:0] a, input logic [VEC_BITS-1:0] f);
    case (target)
      ARRAY_X: return x;
      ARRAY_H: return h;
      ARRAY_A: return a;
      default: return f;
    endcase
  endfunction

  logic [VEC_BITS-1:0] f_data;

  assign f_data = kv_data[VEC_BITS-1:0] & VEC_MASK;

  logic [VEC_BITS-1:0] rsp_nrm_data;
  logic [VEC_BITS-1:0] rsp_att_data;
  logic [VEC_BITS-1:0] rsp_ffn_data;
  logic [SLICE_BITS-1:0] rsp_tmx_code;
  logic [SLICE_BITS-1:0] rsp_head_code;
  logic [AMAX_W-1:0] rsp_tmx_amax;
  logic [AMAX_W-1:0] rsp_head_amax;
  logic [LINE_BITS-1:0] rsp_kv_code;
  logic [AMAX_BITS-1:0] rsp_kv_amax;

  always_ff @(posedge clk) begin
    if (rsp_stage2[RD_NRM]) begin
      rsp_nrm_data <= vec_result(rsp_target2[RD_NRM], x_data, h_data, a_data, f_data);
    end
    if (rsp_stage2[RD_ATT]) begin
      rsp_att_data <= vec_result(rsp_target2[RD_ATT], x_data, h_data, a_data, f_data);
    end
    if (rsp_stage2[RD_FFN]) begin
      rsp_ffn_data <= vec_result(rsp_target2[RD_FFN], x_data, h_data, a_data, f_data);
    end
    if (rsp_stage2[RD_TMX]) begin
      if (rsp_target2[RD_TMX] == ARRAY_CODE) begin
        rsp_tmx_code <= code_data;
        rsp_tmx_amax <= code_amax;
      end else begin
        rsp_tmx_code <= kv_data[SLICE_BITS-1:0];
        rsp_tmx_amax <= kv_amax[AMAX_W-1:0];
      end
    end
    if (rsp_stage2[RD_HEAD]) begin
      if (rsp_target2[RD_HEAD] == ARRAY_CODE) begin
        rsp_head_code <= code_data;
        rsp_head_amax <= code_amax;
      end else begin
        rsp_head_code <= kv_data[SLICE_BITS-1:0];
        rsp_head_amax <= kv_amax[AMAX_W-1:0];
      end
    end
    if (rsp_stage2[RD_KV]) begin
      rsp_kv_code <= kv_data;
      rsp_kv_amax <= kv_amax;
    end
    if (rsp_stage2[RD_SPILL]) begin
      rsp_spill_code <= kv_data[BEAT_W-1:0];
      rsp_spill_amax <= kv_amax;
      rsp_save_data  <= x_data;
    end
  end

  assign vec_rd_nrm.rsp_valid = rsp_valid[RD_NRM];
  assign vec_rd_nrm.rsp_data = rsp_nrm_data;
  assign vec_rd_att.rsp_valid = rsp_valid[RD_ATT];
  assign vec_rd_att.rsp_data = rsp_att_data;
  assign vec_rd_ffn.rsp_valid = rsp_valid[RD_FFN];
  assign vec_rd_ffn.rsp_data = rsp_ffn_data;
  assign code_rd_tmx.rsp_valid = rsp_valid[RD_TMX];
  assign code_rd_tmx.rsp_code = rsp_tmx_code;
  assign code_rd_tmx.rsp_amax = rsp_tmx_amax;
  assign code_rd_head.rsp_valid = rsp_valid[RD_HEAD];
  assign code_rd_head.rsp_code = rsp_head_code;
  assign code_rd_head.rsp_amax = rsp_head_amax;
  assign kv_rd.rsp_valid = rsp_valid[RD_KV];
  assign kv_rd.rsp_code = rsp_kv_code;
  assign kv_rd.rsp_amax = rsp_kv_amax;

  // K/V sink: the pulse follows the take of the last beat by two cycles.
  // A held beat may still be waiting then, but no later request can pass it,
  // so a read issued on the pulse still sees it.
  logic last_taken;
  logic last_written;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_taken   <= 1'b0;
      last_written <= 1'b0;
    end else begin
      last_taken   <= kv_wr.valid && accept && kv_wr.last;
      last_written <= last_taken;
    end
  end

  assign sink.last_done = last_written;

endmodule
