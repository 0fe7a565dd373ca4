// Assertions for sn_head, bound into every instance
module sn_head_chk
  import sn_pkg::*;
#(
    parameter int LOGIT_DEPTH = 4,
    parameter int X_DEPTH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic op_valid,
    input logic op_ready,
    input logic op_done,
    input logic op_fault,
    input logic [HEAD_W:0] heads,
    input logic [VOCAB_W-1:0] vocab,

    input logic wr_req_valid,
    input logic wr_req_ready,
    input logic [ADDR_W-1:0] wr_req_addr,
    input logic [DMA_BEATS_W-1:0] wr_req_beats,
    input logic wr_data_valid,
    input logic wr_data_ready,
    input logic [BEAT_W-1:0] wr_data,
    input logic wr_data_last,
    input logic [DMA_BEATS_W-1:0] wr_sent,

    input logic vec_valid,
    input logic vec_ready,
    input logic [VWORD_W-1:0] vec_word,
    input logic [LANES-1:0][ACT_W-1:0] vec_data,

    input logic code_req_valid,
    input logic code_req_ready,
    input logic [SLICE_W-1:0] code_req_slice,
    input logic code_rsp_valid,

    input logic logit_push,
    input logic logit_ready,
    input logic [$clog2(LOGIT_DEPTH+1)-1:0] out_count,
    input logic x_push,
    input logic x_ready,
    input logic [$clog2(X_DEPTH+1)-1:0] x_count,

    input logic sampling,
    input logic [31:0] rand_word,
    input logic sample_start,
    input logic choice_valid,
    input logic choice_known,
    input logic logits_written,
    input logic argmax_tie
);

  localparam int TALLY_W = 8;

  logic [TALLY_W-1:0] codes_pending;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      codes_pending <= '0;
    end else begin
      codes_pending <= codes_pending + TALLY_W'(code_req_valid && code_req_ready) -
          TALLY_W'(code_rsp_valid);
    end
  end

  // Operation handshake
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) op_done |=> !op_done);

  a_no_fault :
  assert property (@(posedge clk) disable iff (!rst_n) !op_fault);

  a_take_idle :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (op_valid && op_ready) |-> (codes_pending == '0) && !wr_data_valid);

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

  a_wr_in_row :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      wr_data_valid |-> (wr_sent < DMA_BEATS_W'(vocab >> 2)));

  a_wr_last :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      wr_data_valid |-> (wr_data_last == (wr_sent == DMA_BEATS_W'(vocab >> 2) - 1'b1)));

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
  ));

  a_queue_bounds :
  assert property (@(posedge clk) disable iff (!rst_n) (out_count <= ($bits(
      out_count
  ))'(LOGIT_DEPTH)) && (x_count <= ($bits(
      x_count
  ))'(X_DEPTH)));

  // A later logit equal to the running maximum keeps the first index
  c_argmax_tie :
  cover property (@(posedge clk) disable iff (!rst_n || flush) argmax_tie);

endmodule

bind sn_head sn_head_chk #(
    .LOGIT_DEPTH(LOGIT_DEPTH),
    .X_DEPTH(X_DEPTH)
) u_sn_head_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .op_valid(op.valid),
    .op_ready(op.ready),
    .op_done(op.done),
    .op_fault(op.fault),
    .heads(heads),
    .vocab(vocab),
    .wr_req_valid(dma_wr.req_valid),
    .wr_req_ready(dma_wr.req_ready),
    .wr_req_addr(dma_wr.req_addr),
    .wr_req_beats(dma_wr.req_beats),
    .wr_data_valid(dma_wr.data_valid),
    .wr_data_ready(dma_wr.data_ready),
    .wr_data(dma_wr.data),
    .wr_data_last(dma_wr.data_last),
    .wr_sent(wr_sent),
    .vec_valid(vec_wr.valid),
    .vec_ready(vec_wr.ready),
    .vec_word(vec_wr.word),
    .vec_data(vec_wr.data),
    .code_req_valid(code_rd.req_valid),
    .code_req_ready(code_rd.req_ready),
    .code_req_slice(code_rd.req_slice),
    .code_rsp_valid(code_rd.rsp_valid),
    .logit_push(logit_take && pack_lane == 2'd3),
    .logit_ready(beat_ready),
    .out_count(out_count),
    .x_push(e1_valid && emb_adv),
    .x_ready(x_ready),
    .x_count(x_count),
    .sampling(sampling),
    .rand_word(op_rand_word),
    .sample_start(sample_start),
    .choice_valid(choice_valid),
    .choice_known(choice_known),
    .logits_written(logits_written),
    .argmax_tie(logit_take && (logit_index != '0) && ($signed(logit) == best))
);
