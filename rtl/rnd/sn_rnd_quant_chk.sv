// Assertions for the quantize stage
module sn_rnd_quant_chk #(
    parameter int DEPTH  = 10,
    parameter int OCC_W  = 4,
    parameter int MAX_W  = 3,
    parameter int WAIT_W = 4
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic [OCC_W-1:0] occupancy,
    input logic out_push,
    input logic out_in_ready,
    input logic max_push,
    input logic max_fifo_in_ready,
    input logic [MAX_W-1:0] max_count,
    input logic head_done,
    input logic issue,
    input logic wait_kv,
    input logic [1:0] issue_word,
    input logic [OCC_W-1:0] out_count,
    input logic wait_valid,
    input logic [WAIT_W-1:0] wait_count
);

  a_occupancy_bound :
  assert property (@(posedge clk) disable iff (!rst_n || flush) occupancy <= OCC_W'(DEPTH));

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n || flush) out_push |-> out_in_ready);

  a_max_room :
  assert property (@(posedge clk) disable iff (!rst_n || flush) max_push |-> max_fifo_in_ready);

  a_out_within_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n || flush) out_count <= occupancy);

  a_wait_count :
  assert property (@(posedge clk) disable iff (!rst_n || flush) wait_valid == (wait_count != '0));

  // A head maximum is used up by exactly the fourth beat of its head
  logic [1:0] issued_word;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      issued_word <= '0;
    end else if (issue && wait_kv) begin
      issued_word <= issued_word + 1'b1;
    end
  end

  a_issue_grouping :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (issue && wait_kv) |-> (issue_word == issued_word));

  a_head_done_has_max :
  assert property (@(posedge clk) disable iff (!rst_n || flush) head_done |-> (max_count != '0));

endmodule

bind sn_rnd_quant sn_rnd_quant_chk #(
    .DEPTH (DEPTH),
    .OCC_W (OCC_W),
    .MAX_W ($clog2(MAX_DEPTH + 1)),
    .WAIT_W($clog2(WAIT_DEPTH + 1))
) u_sn_rnd_quant_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .occupancy(occupancy),
    .out_push(out_push),
    .out_in_ready(out_in_ready),
    .max_push(max_push),
    .max_fifo_in_ready(max_fifo_in_ready),
    .max_count(max_count),
    .head_done(head_done),
    .issue(issue),
    .wait_kv(wait_kv),
    .issue_word(wait_beat.tags.col[4:3]),
    .out_count(out_count),
    .wait_valid(wait_valid),
    .wait_count(wait_count)
);
