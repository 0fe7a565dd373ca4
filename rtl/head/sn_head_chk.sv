// Assertions for sn_head, bound into every instance
module sn_head_chk
  import sn_pkg::*;
#(
    parameter int LOGIT_DEPTH = 4,
    parameter int PAIR_DEPTH = 8,
    parameter int PAIR_CHUNK = 4,
    parameter int X_DEPTH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic op_valid,
    input logic op_ready,
    input logic op_done,
    input logic op_fault,
    input op_kind_e op_kind,
    input logic [HEAD_W:0] heads,
    input logic [VOCAB_W-1:0] vocab,
    input logic pair,
    input logic op_seq,
    input logic [ADDR_W-1:0] op_addr,
    input logic [ADDR_W-1:0] op_addr1,

    input logic wr_req_valid,
    input logic wr_req_ready,
    input logic [ADDR_W-1:0] wr_req_addr,
    input logic [DMA_BEATS_W-1:0] wr_req_beats,
    input src_e wr_req_src,
    input logic wr_data_valid,
    input logic wr_data_ready,
    input logic [BEAT_W-1:0] wr_data,
    input logic wr_data_last,
    input logic [DMA_BEATS_W-1:0] wr_sent,
    input logic [DMA_BEATS_W-1:0] wr_beats,
    input logic wr_row,

    input logic vec_valid,
    input logic vec_ready,
    input logic [VWORD_W-1:0] vec_word,
    input logic [LANES-1:0][ACT_W-1:0] vec_data,

    input logic code_req_valid,
    input logic code_req_ready,
    input logic [SLICE_W-1:0] code_req_slice,
    input logic code_rsp_valid,

    input logic fetch_start,
    input logic head_take,
    input logic pair_take,
    input logic row_last,
    input logic row_last1,
    input logic logit_valid,
    input logic logit_valid1,
    input logic logit_take,
    input logic [VOCAB_W-1:0] logit_index,

    input logic logit_push,
    input logic logit_ready,
    input logic logit_push1,
    input logic logit_ready1,
    input logic [$clog2(PAIR_DEPTH+1)-1:0] out_count,
    input logic [$clog2(PAIR_DEPTH+1)-1:0] out_count1,
    input logic x_push,
    input logic x_ready,
    input logic [$clog2(X_DEPTH+1)-1:0] x_count,

    input logic sampling,
    input logic [31:0] rand_word,
    input logic [31:0] rand_word1,
    input logic sample_start,
    input logic choice_valid,
    input logic choice_known,
    input logic logits_written,
    input logic argmax_tie
);

  localparam int TALLY_W = 8;
  localparam int PASS_W = 20;

  logic [TALLY_W-1:0] codes_pending;
  logic head_op;
  logic fetch_started;
  logic [PASS_W-1:0] beats_taken;
  logic [VOCAB_W:0] rows_taken;
  logic [VOCAB_W:0] rows_taken1;
  logic [PASS_W-1:0] pass_beats;
  logic [1:0][DMA_BEATS_W-1:0] row_written;
  logic [1:0][ADDR_W-1:0] row_expect;
  logic [DMA_BEATS_W-1:0] row_beats;

  assign pass_beats = PASS_W'(vocab) * PASS_W'(heads) * PASS_W'(2);
  assign row_beats  = DMA_BEATS_W'(vocab >> 2);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      codes_pending <= '0;
    end else begin
      codes_pending <= codes_pending + TALLY_W'(code_req_valid && code_req_ready) -
          TALLY_W'(code_rsp_valid);
    end
  end

  // Pass over the embedding, counted from the operation's take
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      head_op <= 1'b0;
      fetch_started <= 1'b0;
      beats_taken <= '0;
      rows_taken <= '0;
      rows_taken1 <= '0;
    end else if (op_valid && op_ready) begin
      head_op <= (op_kind == OP_HEAD);
      fetch_started <= 1'b0;
      beats_taken <= '0;
      rows_taken <= '0;
      rows_taken1 <= '0;
    end else begin
      if (fetch_start) fetch_started <= 1'b1;
      if (head_take) beats_taken <= beats_taken + 1'b1;
      if (head_take && row_last) rows_taken <= rows_taken + 1'b1;
      if (pair_take && row_last1) rows_taken1 <= rows_taken1 + 1'b1;
    end
  end

  // Logit beats written and the next address of each row
  always_ff @(posedge clk) begin
    if (op_valid && op_ready) begin
      row_written <= '0;
    end else if (wr_data_valid && wr_data_ready) begin
      row_written[wr_row] <= row_written[wr_row] + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_start) begin
      row_expect[0] <= op_addr;
      row_expect[1] <= op_addr1;
    end else if (wr_req_valid && wr_req_ready) begin
      row_expect[wr_row] <= row_expect[wr_row] + ADDR_W'({wr_req_beats, 4'd0});
    end
  end

  // Operation handshake
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) op_done |=> !op_done);

  a_no_fault :
  assert property (@(posedge clk) disable iff (!rst_n) !op_fault);

  a_take_idle :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (op_valid && op_ready) |-> (codes_pending == '0) && !wr_data_valid && (out_count == '0) &&
      (out_count1 == '0));

  // Code reads
  a_code_rsp :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      code_rsp_valid |-> (codes_pending != '0));

  a_code_slice :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      code_req_valid |-> (code_req_slice < SLICE_W'(heads)));

  // Logits write
  a_wr_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (wr_req_valid && !wr_req_ready) |=> wr_req_valid && $stable(
      wr_req_addr
  ) && $stable(
      wr_req_beats
  ));

  a_wr_req_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req_valid |-> (wr_req_addr[3:0] == 4'd0) && (wr_req_beats != '0));

  a_wr_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (wr_data_valid && !wr_data_ready) |=> wr_data_valid && $stable(
      wr_data
  ) && $stable(
      wr_data_last
  ));

  a_wr_in_request :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      wr_data_valid |-> (wr_sent < wr_beats));

  a_wr_last :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      wr_data_valid |-> (wr_data_last == (wr_sent == wr_beats - 1'b1)));

  // A single row keeps its one request for the whole row
  a_wr_single :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (wr_req_valid && !pair) |-> (wr_req_beats == row_beats) && (wr_req_addr == op_addr) &&
      !wr_row && (wr_req_src == (op_seq ? SRC_SEQ1 : SRC_SEQ0)));

  // Each request of a pair continues its own row where the last one ended
  a_wr_pair_request :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (wr_req_valid && pair) |-> (wr_req_beats <= DMA_BEATS_W'(PAIR_CHUNK)) &&
      (wr_req_addr == row_expect[wr_row]) &&
      (row_written[wr_row] + wr_req_beats <= row_beats) &&
      (wr_req_src == (wr_row ? SRC_SEQ1 : SRC_SEQ0)));

  a_wr_pair_done :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (op_done && head_op && pair) |-> (row_written[0] == row_beats) &&
      (row_written[1] == row_beats));

  // Both rows of a pair take every E8 beat in the same cycle, so their
  // pipelines stay in step and their logits leave together
  a_pair_same_beat :
  assert property (@(posedge clk) disable iff (!rst_n || flush) pair |-> (pair_take == head_take));

  a_pair_lockstep :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      pair |-> (logit_valid1 == logit_valid) && (!pair_take || (row_last1 == row_last)));

  a_single_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      !pair |-> !pair_take && !logit_valid1 && !logit_push1);

  // One pass over the embedding, V rows of 2 H beats, each once
  a_pass_start_once :
  assert property (@(posedge clk) disable iff (!rst_n || flush) fetch_start |-> !fetch_started);

  a_pass_row_bound :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (head_take && row_last) |-> (rows_taken < (VOCAB_W + 1)'(vocab)));

  a_pass_done :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (op_done && head_op) |-> (rows_taken == (VOCAB_W + 1)'(vocab)) &&
      (beats_taken == pass_beats) && (logit_index == vocab) &&
      (!pair || rows_taken1 == (VOCAB_W + 1)'(vocab)));

  a_logit_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      logit_take |-> (logit_index < vocab));

  // X writes
  a_x_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (vec_valid && !vec_ready) |=> vec_valid && $stable(
      vec_word
  ) && $stable(
      vec_data
  ));

  a_x_in_row :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      vec_valid |-> (vec_word < VWORD_W'({heads, 2'b00})));

  // Output queues never overflow
  a_logit_room :
  assert property (@(posedge clk) disable iff (!rst_n || flush) logit_push |-> logit_ready);

  a_logit_room1 :
  assert property (@(posedge clk) disable iff (!rst_n || flush) logit_push1 |-> logit_ready1);

  a_x_room :
  assert property (@(posedge clk) disable iff (!rst_n || flush) x_push |-> x_ready);

  // Sampled choice
  a_sample_start :
  assert property (@(posedge clk) disable iff (!rst_n || flush) sample_start |-> sampling);

  a_choice_in_op :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      choice_valid |-> (sampling && !op_ready && !choice_known));

  a_sampled_done :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (op_done && sampling) |-> (choice_known && logits_written));

  a_rand_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush) (sampling && !op_ready) |=> $stable(
      rand_word
  ) && $stable(
      rand_word1
  ));

  a_queue_bounds :
  assert property (@(posedge clk) disable iff (!rst_n) (out_count <= ($bits(
      out_count
  ))'(pair ? PAIR_DEPTH : LOGIT_DEPTH)) && (out_count1 <= ($bits(
      out_count1
  ))'(PAIR_DEPTH)) && (x_count <= ($bits(
      x_count
  ))'(X_DEPTH)));

  // A later logit equal to the running maximum keeps the first index
  c_argmax_tie :
  cover property (@(posedge clk) disable iff (!rst_n || flush) argmax_tie);

  // Both logit queues of a pair full at once
  c_pair_full :
  cover property (@(posedge clk) disable iff (!rst_n || flush)
      pair && !logit_ready && !logit_ready1);

endmodule

bind sn_head sn_head_chk #(
    .LOGIT_DEPTH(LOGIT_DEPTH),
    .PAIR_DEPTH(PAIR_DEPTH),
    .PAIR_CHUNK(PAIR_CHUNK),
    .X_DEPTH(X_DEPTH)
) u_sn_head_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .op_valid(op.valid),
    .op_ready(op.ready),
    .op_done(op.done),
    .op_fault(op.fault),
    .op_kind(op.op.kind),
    .heads(heads),
    .vocab(vocab),
    .pair(pair),
    .op_seq(op_seq),
    .op_addr(op_addr),
    .op_addr1(op_addr1),
    .wr_req_valid(dma_wr.req_valid),
    .wr_req_ready(dma_wr.req_ready),
    .wr_req_addr(dma_wr.req_addr),
    .wr_req_beats(dma_wr.req_beats),
    .wr_req_src(dma_wr.req_src),
    .wr_data_valid(dma_wr.data_valid),
    .wr_data_ready(dma_wr.data_ready),
    .wr_data(dma_wr.data),
    .wr_data_last(dma_wr.data_last),
    .wr_sent(wr_sent),
    .wr_beats(wr_beats),
    .wr_row(wr_row),
    .vec_valid(vec_wr.valid),
    .vec_ready(vec_wr.ready),
    .vec_word(vec_wr.word),
    .vec_data(vec_wr.data),
    .code_req_valid(code_rd.req_valid),
    .code_req_ready(code_rd.req_ready),
    .code_req_slice(code_rd.req_slice),
    .code_rsp_valid(code_rd.rsp_valid),
    .fetch_start(fetch_start),
    .head_take(head_take),
    .pair_take(pair_take),
    .row_last(row_last),
    .row_last1(row_last1),
    .logit_valid(logit_valid),
    .logit_valid1(logit_valid1),
    .logit_take(logit_take),
    .logit_index(logit_index),
    .logit_push(logit_take && pack_lane == 2'd3),
    .logit_ready(queue_ready),
    .logit_push1(logit_take && pack_lane == 2'd3 && pair),
    .logit_ready1(queue_ready1),
    .out_count(out_count),
    .out_count1(out_count1),
    .x_push(e1_valid && emb_adv),
    .x_ready(x_ready),
    .x_count(x_count),
    .sampling(sampling),
    .rand_word(op_rand_word),
    .rand_word1(op_rand_word1),
    .sample_start(sample_start),
    .choice_valid(choice_valid),
    .choice_known(choice_known),
    .logits_written(logits_written),
    .argmax_tie(logit_take && (logit_index != '0) && ($signed(logit) == best))
);
