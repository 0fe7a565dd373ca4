// Assertions for sn_nrm, bound into every instance
module sn_nrm_chk
  import sn_pkg::*;
#(
    parameter int DIV_DEPTH = 8,
    parameter int TAG_W = 16,
    parameter int TAG_DEPTH = 16,
    parameter int CTX_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic op_valid,
    input logic op_ready,
    input logic op_done,
    input logic op_fault,

    input logic vdiv_req_valid,
    input logic vdiv_req_ready,
    input logic [LANES-1:0][DIV_NUM_W-1:0] vdiv_req_num,
    input logic [DIV_DEN_W-1:0] vdiv_req_den,
    input logic vdiv_req_first,
    input logic vdiv_req_last,
    input logic [TAG_W-1:0] vdiv_req_tag,
    input logic vdiv_rsp_valid,
    input logic vdiv_rsp_ready,
    input logic vdiv_rsp_last,

    input logic vec_rd_req_valid,
    input logic vec_rd_req_ready,
    input vreg_e vec_rd_req_region,
    input logic [POS_W-1:0] vec_rd_req_row,
    input logic [VWORD_W-1:0] vec_rd_req_word,
    input logic vec_rd_rsp_valid,

    input logic vec_wr_valid,
    input logic vec_wr_ready,
    input logic [POS_W-1:0] vec_wr_row,
    input logic [VWORD_W-1:0] vec_wr_word,
    input logic [LANES-1:0][ACT_W-1:0] vec_wr_data,

    input logic code_wr_valid,
    input logic code_wr_ready,
    input logic [SLOT_W-1:0] code_wr_slot,
    input logic [VWORD_W-1:0] code_wr_word,
    input logic [LANES-1:0][CODE_W-1:0] code_wr_code,
    input logic [AMAX_W-1:0] code_wr_amax,

    input logic [VWORD_W-1:0] d_words,
    input logic [VWORD_W-1:0] src_words,
    input logic tag_push,
    input logic tag_ready,
    input logic tag_valid,
    input logic st2_valid,
    input logic beat_ready,
    input logic wt_read,
    input logic wt_write,
    input logic wt_read_q,
    input logic wt_ready,
    input logic wt_pop,
    input logic wt_valid,
    input logic den_valid,
    input logic ctx_valid,
    input logic [$clog2(DIV_DEPTH+1)-1:0] credits,
    input logic [$clog2(DIV_DEPTH+1)-1:0] beat_count,
    input logic [$clog2(DIV_DEPTH+1)-1:0] wt_count,
    input logic [$clog2(TAG_DEPTH+1)-1:0] tag_count,
    input logic [$clog2(CTX_DEPTH+1)-1:0] den_count,
    input logic [$clog2(CTX_DEPTH+1)-1:0] ctx_count,
    input logic zero_row,
    input logic root_top,

    input logic [HEAD_W:0] heads,
    input logic rms_in_valid,
    input logic [SUMSQ_W-1:0] rms_in_sum,
    input logic rms_busy,
    input logic trial_valid,
    input logic [RMS_SUM_W-1:0] trial,
    input logic rms_out_valid,
    input logic [RMS_SUM_W-1:0] rms_out
);

  localparam int TALLY_W = 12;

  logic [TALLY_W-1:0] beats_out;
  logic [TALLY_W-1:0] vectors_out;
  logic req_take;
  logic rsp_take;

  assign req_take = vdiv_req_valid && vdiv_req_ready;
  assign rsp_take = vdiv_rsp_valid && vdiv_rsp_ready;

  // Beats and vectors inside the divider
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      beats_out   <= '0;
      vectors_out <= '0;
    end else begin
      beats_out <= beats_out + TALLY_W'(req_take) - TALLY_W'(rsp_take);
      vectors_out <= vectors_out + TALLY_W'(req_take && vdiv_req_last) -
          TALLY_W'(rsp_take && vdiv_rsp_last);
    end
  end

  // Operation handshake
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) op_done |=> !op_done);

  a_no_fault :
  assert property (@(posedge clk) disable iff (!rst_n) !op_fault);

  a_done_drained :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      op_done |-> (beats_out == '0) && (vectors_out == '0));

  a_take_idle :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (op_valid && op_ready) |-> (beats_out == '0));

  // Divider channel
  a_rsp_after_req :
  assert property (@(posedge clk) disable iff (!rst_n || flush) rsp_take |-> (beats_out != '0));

  a_rsp_last_after_req :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (rsp_take && vdiv_rsp_last) |-> (vectors_out != '0));

  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (vdiv_req_valid && !vdiv_req_ready) |=> vdiv_req_valid && $stable(
      vdiv_req_num
  ) && $stable(
      vdiv_req_den
  ) && $stable(
      vdiv_req_first
  ) && $stable(
      vdiv_req_last
  ) && $stable(
      vdiv_req_tag
  ));

  a_req_den :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      vdiv_req_valid |-> den_valid && (vdiv_req_den != '0));

  a_rsp_context :
  assert property (@(posedge clk) disable iff (!rst_n || flush) vdiv_rsp_valid |-> ctx_valid);

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) credits <= ($bits(credits))'(DIV_DEPTH));

  // Credits cover the numerator and weight queues
  a_beats_in_credit :
  assert property (@(posedge clk) disable iff (!rst_n || flush) beat_count <= credits);

  a_weights_in_credit :
  assert property (@(posedge clk) disable iff (!rst_n || flush) wt_count <= credits);

  a_reads_tagged :
  assert property (@(posedge clk) disable iff (!rst_n || flush) tag_count <= ($bits(
      tag_count
  ))'(TAG_DEPTH));

  // Every vector still held for its divisor also waits for its results
  a_den_behind_ctx :
  assert property (@(posedge clk) disable iff (!rst_n || flush) den_count <= ctx_count);

  // Scratchpad reads
  a_read_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (vec_rd_req_valid && !vec_rd_req_ready) |=> vec_rd_req_valid &&
      $stable(
      vec_rd_req_region
  ) && $stable(
      vec_rd_req_row
  ) && $stable(
      vec_rd_req_word
  ));

  a_read_in_row :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      vec_rd_req_valid |->
      (vec_rd_req_word < ((vec_rd_req_region == VREG_F) ? src_words : d_words)));

  a_read_h_row :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (vec_rd_req_valid && vec_rd_req_region == VREG_H) |-> (vec_rd_req_row < POS_W'(2)));

  a_rsp_tagged :
  assert property (@(posedge clk) disable iff (!rst_n || flush) vec_rd_rsp_valid |-> tag_valid);

  a_tag_room :
  assert property (@(posedge clk) disable iff (!rst_n || flush) tag_push |-> tag_ready);

  a_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n || flush) st2_valid |-> beat_ready);

  // Weights
  a_weight_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(wt_read && wt_write));

  a_weight_room :
  assert property (@(posedge clk) disable iff (!rst_n || flush) wt_read_q |-> wt_ready);

  a_weight_ready :
  assert property (@(posedge clk) disable iff (!rst_n || flush) wt_pop |-> wt_valid);

  // H and code writes
  a_h_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (vec_wr_valid && !vec_wr_ready) |=> vec_wr_valid && $stable(
      vec_wr_row
  ) && $stable(
      vec_wr_word
  ) && $stable(
      vec_wr_data
  ));

  a_h_in_row :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      vec_wr_valid |-> (vec_wr_row < POS_W'(2)) && (vec_wr_word < d_words));

  a_code_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (code_wr_valid && !code_wr_ready) |=> code_wr_valid && $stable(
      code_wr_slot
  ) && $stable(
      code_wr_word
  ) && $stable(
      code_wr_code
  ) && $stable(
      code_wr_amax
  ));

  a_code_in_row :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      code_wr_valid |-> (code_wr_word < src_words) && (code_wr_amax != '0));

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_code_range :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
        code_wr_valid |-> (code_wr_code[lane] != 8'h80));
  end

  // RMS sum of one row. The scan of the next row waits for the root, so we
  // hold the sum of squares of the row in the divider here.
  localparam longint EPSILON = 4295;
  localparam longint RMS_LIMIT = 64'd1 << RMS_SUM_W;
  localparam longint SUMSQ_PER_HEAD = 64'd1 << 43;

  logic [SUMSQ_W-1:0] rms_sum;
  longint scaled;
  longint divisor;
  longint trial_rest;
  longint rounded;
  longint rounded_rest;

  always_ff @(posedge clk) begin
    if (rms_in_valid) begin
      rms_sum <= rms_in_sum;
    end
  end

  assign divisor = longint'(heads);
  assign scaled = longint'(rms_sum) << 3;
  assign trial_rest = scaled - longint'(trial) * divisor;
  assign rounded = longint'(rms_out) - EPSILON;
  assign rounded_rest = scaled - rounded * divisor;

  a_rms_one_row :
  assert property (@(posedge clk) disable iff (!rst_n || flush) rms_in_valid |-> !rms_busy);

  a_rms_heads :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (rms_in_valid || rms_busy) |-> (heads != '0) && (heads <= (HEAD_W + 1)'(H_MAX)));

  a_rms_heads_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (rms_in_valid || rms_busy) |-> $stable(
      heads
  ));

  // D = 32 H squares of at most 2^38 each
  a_sumsq_bound :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      rms_in_valid |-> (longint'(rms_in_sum) <= longint'(heads) * SUMSQ_PER_HEAD));

  // 8 S / H + 1/2 below 2^47 - 4295 keeps u = R(8 S, H) + 4295 below 2^47
  a_rms_below :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      rms_in_valid |-> ((longint'(rms_in_sum) << 4) + longint'(heads) <
      2 * longint'(heads) * (RMS_LIMIT - EPSILON)));

  // The trial quotient is at most two below floor(8 S / H)
  a_rms_trial :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      trial_valid |-> (trial_rest >= 0) && (trial_rest < 3 * divisor));

  // After correction and rounding, |8 S - q H| <= H / 2 with ties on even q
  a_rms_rounded :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      rms_out_valid |-> (2 * rounded_rest <= divisor) && (-2 * rounded_rest <= divisor) &&
      ((2 * rounded_rest != divisor && -2 * rounded_rest != divisor) || !rounded[0]));

  // Corner values: an all-zero A8 row takes m = 1, a tie in R(8 S, 16) kept
  // on an even quotient or rounded up from an odd one, and the largest root
  c_a8_zero_row :
  cover property (@(posedge clk) disable iff (!rst_n || flush) zero_row);

  c_rms_tie_even :
  cover property (@(posedge clk) disable iff (!rst_n || flush)
      rms_out_valid && (heads == (HEAD_W + 1)'(16)) && rms_sum[0] && !rms_sum[1]);

  c_rms_tie_odd :
  cover property (@(posedge clk) disable iff (!rst_n || flush)
      rms_out_valid && (heads == (HEAD_W + 1)'(16)) && rms_sum[0] && rms_sum[1]);

  c_root_top :
  cover property (@(posedge clk) disable iff (!rst_n || flush) root_top);

endmodule

bind sn_nrm sn_nrm_chk #(
    .DIV_DEPTH(DIV_DEPTH),
    .TAG_W(TAG_W),
    .TAG_DEPTH(TAG_DEPTH),
    .CTX_DEPTH(CTX_DEPTH)
) u_sn_nrm_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .op_valid(op.valid),
    .op_ready(op.ready),
    .op_done(op.done),
    .op_fault(op.fault),
    .vdiv_req_valid(vdiv.req_valid),
    .vdiv_req_ready(vdiv.req_ready),
    .vdiv_req_num(vdiv.req_num),
    .vdiv_req_den(vdiv.req_den),
    .vdiv_req_first(vdiv.req_first),
    .vdiv_req_last(vdiv.req_last),
    .vdiv_req_tag(vdiv.req_tag),
    .vdiv_rsp_valid(vdiv.rsp_valid),
    .vdiv_rsp_ready(vdiv.rsp_ready),
    .vdiv_rsp_last(vdiv.rsp_last),
    .vec_rd_req_valid(vec_rd.req_valid),
    .vec_rd_req_ready(vec_rd.req_ready),
    .vec_rd_req_region(vec_rd.req_region),
    .vec_rd_req_row(vec_rd.req_row),
    .vec_rd_req_word(vec_rd.req_word),
    .vec_rd_rsp_valid(vec_rd.rsp_valid),
    .vec_wr_valid(vec_wr.valid),
    .vec_wr_ready(vec_wr.ready),
    .vec_wr_row(vec_wr.row),
    .vec_wr_word(vec_wr.word),
    .vec_wr_data(vec_wr.data),
    .code_wr_valid(code_wr.valid),
    .code_wr_ready(code_wr.ready),
    .code_wr_slot(code_wr.slot),
    .code_wr_word(code_wr.word),
    .code_wr_code(code_wr.code),
    .code_wr_amax(code_wr.amax),
    .d_words(d_words),
    .src_words(src_words),
    .tag_push(tag_push),
    .tag_ready(tag_ready),
    .tag_valid(tag_valid),
    .st2_valid(st2_valid),
    .beat_ready(beat_ready),
    .wt_read(wt_read),
    .wt_write(wt_write),
    .wt_read_q(wt_read_q),
    .wt_ready(wt_ready),
    .wt_pop(st1_valid && st1_wmode),
    .wt_valid(wt_valid),
    .den_valid(den_valid),
    .ctx_valid(u_wb.ctx_valid),
    .credits(credits),
    .beat_count(beat_count),
    .wt_count(wt_count),
    .tag_count(tag_count),
    .den_count(den_count),
    .ctx_count(u_wb.ctx_count),
    .zero_row(u_scan_max.valid_q[1] && u_scan_max.last_q[1] && (u_scan_max.run_next == '0)),
    .root_top(u_root.out_valid && u_root.out_root[sn_pkg::ROOT_W-1]),
    .heads(u_sumsq.g_scale.u_scale.heads),
    .rms_in_valid(u_sumsq.g_scale.u_scale.in_valid),
    .rms_in_sum(u_sumsq.g_scale.u_scale.in_sum),
    .rms_busy(|u_sumsq.g_scale.u_scale.valid_q),
    .trial_valid(u_sumsq.g_scale.u_scale.valid_q[3]),
    .trial(u_sumsq.g_scale.u_scale.trial_q),
    .rms_out_valid(u_sumsq.out_valid),
    .rms_out(u_sumsq.out_sum)
);
