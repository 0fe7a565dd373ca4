// Assertions for sn_cmd_job: token reads and writes, window bounds, and the
// sequences of a batched job
module sn_cmd_job_chk
  import sn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic halt,
    input logic rd_req_valid,
    input logic rd_req_ready,
    input logic [ADDR_W-1:0] rd_req_addr,
    input logic [DMA_WORDS_W-1:0] rd_req_words,
    input logic wr_req_valid,
    input logic wr_req_ready,
    input logic [ADDR_W-1:0] wr_req_addr,
    input logic wr_data_valid,
    input logic wr_data_ready,
    input logic [BEAT_W-1:0] wr_data,
    input logic [BEAT_BYTES-1:0] wr_strb,
    input logic [SEQS-1:0][COUNT_W-1:0] window_rows,
    input logic [COUNT_W-1:0] window_size,
    input logic run_valid,
    input logic run_prefill,
    input logic rand_read,
    input logic rand_load,
    input logic sampled,
    input logic [SEQS-1:0][31:0] rand_words,
    input logic [SEQS-1:0][ADDR_W-1:0] rand_addr,
    input logic cur,
    input logic batched,
    input logic [SEQS-1:0] live,
    input src_e rd_req_src,
    input src_e wr_req_src,
    input logic clear,
    input logic scoring,
    input logic resp_token,
    input logic resp_row,
    input logic resp_last,
    input logic resp_ok,
    input logic [SEQS-1:0] token_failed,
    input logic row_failed,
    input logic resp_seq,
    input logic [SEQ_W-1:0] generated,
    input logic [SEQ_W-1:0] generated1,
    input logic [SEQ_W-1:0] scored
);

  logic token_counts;
  logic row_counts;
  logic [SEQ_W-1:0] generated_next;
  logic [SEQ_W-1:0] generated1_next;
  logic [SEQ_W-1:0] scored_next;

  assign token_counts = resp_token && resp_ok && resp_last && !token_failed[resp_seq];
  assign row_counts   = resp_row && scoring && resp_ok && resp_last && !row_failed;

  a_rd_held :
  assert property (@(posedge clk) disable iff (!rst_n || halt)
      (rd_req_valid && !rd_req_ready) |=> (rd_req_valid && $stable(
      rd_req_addr
  )));
  a_rd_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid |-> (rd_req_words != '0 && rd_req_words <= 4 && rd_req_addr[1:0] == '0));
  a_wr_held :
  assert property (@(posedge clk) disable iff (!rst_n || halt)
      (wr_req_valid && !wr_req_ready) |=> (wr_req_valid && $stable(
      wr_req_addr
  )));
  a_wr_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) wr_req_valid |-> (wr_req_addr[3:0] == '0));
  a_token_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) wr_data_valid |-> ($countones(
      wr_strb
  ) == 2 && $onehot(
      {wr_strb[14], wr_strb[12],
      wr_strb[10], wr_strb[8], wr_strb[6], wr_strb[4], wr_strb[2], wr_strb[0]}
  )));
  a_data_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wr_data_valid && !wr_data_ready) |=> (wr_data_valid && $stable(
      wr_data
  )));
  // Random words: one aligned word per step, held through the prefill
  a_rand_one_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rd_req_valid && rand_read) |-> (rd_req_words == DMA_WORDS_W'(1) && rand_addr[cur][1:0] == '0));
  a_rand_sampled_only :
  assert property (@(posedge clk) disable iff (!rst_n) rand_read |-> sampled);
  a_rand_held :
  assert property (@(posedge clk) disable iff (!rst_n) !rand_load |=> $stable(rand_words));

  // Status counts move only on an OKAY response ahead of any failed one
  always_ff @(posedge clk) begin
    generated_next <= generated + SEQ_W'(token_counts && !resp_seq);
    generated1_next <= generated1 + SEQ_W'(token_counts && resp_seq);
    scored_next <= scored + SEQ_W'(row_counts);
  end

  a_generated_step :
  assert property (@(posedge clk) disable iff (!rst_n) !clear |=> (generated == generated_next));
  a_generated1_step :
  assert property (@(posedge clk) disable iff (!rst_n) !clear |=> (generated1 == generated1_next));
  a_generated1_batched :
  assert property (@(posedge clk) disable iff (!rst_n) (generated1 != '0) |-> batched);
  a_scored_step :
  assert property (@(posedge clk) disable iff (!rst_n) !clear |=> (scored == scored_next));
  for (genvar s = 0; s < SEQS; s++) begin : g_failed
    a_token_failed_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        (token_failed[s] && !clear) |=> token_failed[s]);
  end
  a_row_failed_held :
  assert property (@(posedge clk) disable iff (!rst_n) (row_failed && !clear) |=> row_failed);
  a_token_kind :
  assert property (@(posedge clk) disable iff (!rst_n) resp_token |-> (resp_last && !resp_row));
  a_scored_in_scoring :
  assert property (@(posedge clk) disable iff (!rst_n) (scored != '0) |-> scoring);

  // Counts after a fault, and a row answered OKAY behind a failed one
  c_token_counted_in_halt :
  cover property (@(posedge clk) disable iff (!rst_n) halt && token_counts);
  c_row_counted_in_halt :
  cover property (@(posedge clk) disable iff (!rst_n) halt && row_counts);
  c_row_after_failure :
  cover property (@(posedge clk) disable iff (!rst_n) resp_row && resp_ok && row_failed);

  a_window_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (run_valid && run_prefill && (!batched || live[0])) |->
      (window_rows[0] != '0 && window_rows[0] <= window_size));
  a_window1_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (run_valid && run_prefill && batched && live[1]) |->
      (window_rows[1] != '0 && window_rows[1] <= window_size));

  // Sequences of a batched job: a step runs with one of them live, and the
  // bus requests of each carry its own tag. A sequence that has dropped out
  // reads and writes nothing more.
  a_step_live :
  assert property (@(posedge clk) disable iff (!rst_n) (run_valid && run_prefill) |-> (live != '0));
  a_one_seq :
  assert property (@(posedge clk) disable iff (!rst_n) !batched |-> (!cur && !live[1]));
  a_rd_src :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid |-> (rd_req_src == (cur ? SRC_SEQ1 : SRC_SEQ0)));
  a_wr_src :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req_valid |-> (wr_req_src == (cur ? SRC_SEQ1 : SRC_SEQ0)));
  a_rand_live :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_req_valid && rand_read) |-> live[cur]);
  a_token_live :
  assert property (@(posedge clk) disable iff (!rst_n) wr_req_valid |-> live[cur]);

endmodule

bind sn_cmd_job sn_cmd_job_chk u_sn_cmd_job_chk (.*);
