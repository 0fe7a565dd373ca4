// Assertions for sn_cmd_job: token reads and writes, window bounds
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
    input logic [COUNT_W-1:0] window_rows,
    input logic [COUNT_W-1:0] window_size,
    input logic run_valid,
    input logic run_prefill,
    input logic rand_read,
    input logic rand_load,
    input logic sampled,
    input logic [31:0] rand_word,
    input logic [ADDR_W-1:0] rand_addr
);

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
      (rd_req_valid && rand_read) |-> (rd_req_words == DMA_WORDS_W'(1) && rand_addr[1:0] == '0));
  a_rand_sampled_only :
  assert property (@(posedge clk) disable iff (!rst_n) rand_read |-> sampled);
  a_rand_held :
  assert property (@(posedge clk) disable iff (!rst_n) !rand_load |=> $stable(rand_word));
  a_window_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (run_valid && run_prefill) |-> (window_rows != '0 && window_rows <= window_size));

endmodule

bind sn_cmd_job sn_cmd_job_chk u_sn_cmd_job_chk (.*);
