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

endmodule

bind sn_fifo sn_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_sn_fifo_chk (.*);
