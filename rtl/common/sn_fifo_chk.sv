// Assertions for sn_fifo, bound into every instance
module sn_fifo_chk #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4,
    localparam int CW = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic in_valid,
    input logic in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic out_valid,
    input logic out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic [CW-1:0] count
);

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CW'(DEPTH));

  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) (count == CW'(DEPTH)) |-> !in_ready);

  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (out_valid && !out_ready) |=> (out_valid && $stable(
      out_data
  )));

  // Reference queue of the words held
  logic [WIDTH-1:0] held_words[$];
  logic [WIDTH-1:0] expect_data;
  int held_count;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      held_words.delete();
    end else begin
      if (out_valid && out_ready && held_words.size() != 0) begin
        void'(held_words.pop_front());
      end
      if (in_valid && in_ready) begin
        held_words.push_back(in_data);
      end
    end
  end

  always_comb begin
    held_count  = held_words.size();
    expect_data = (held_count != 0) ? held_words[0] : '0;
  end

  // Every word leaves once, in push order, and no push is taken when full
  a_pop_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_valid && out_ready) |-> (held_count != 0) && (out_data == expect_data));

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (in_valid && in_ready) |-> (held_count < DEPTH));

  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (held_count != 0));

endmodule

bind sn_fifo sn_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_sn_fifo_chk (.*);
