// Assertions for the scale stage
module sn_rnd_scale_chk #(
    parameter int DEPTH = 9,
    parameter int OCC_W = 4
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic [OCC_W-1:0] occupancy,
    input logic fifo_push,
    input logic fifo_in_ready,
    input logic [OCC_W-1:0] fifo_count
);

  a_occupancy_bound :
  assert property (@(posedge clk) disable iff (!rst_n || flush) occupancy <= OCC_W'(DEPTH));

  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n || flush) fifo_push |-> fifo_in_ready);

  a_fifo_within_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n || flush) fifo_count <= occupancy);

endmodule

bind sn_rnd_scale sn_rnd_scale_chk #(
    .DEPTH(DEPTH),
    .OCC_W(OCC_W)
) u_sn_rnd_scale_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .occupancy(occupancy),
    .fifo_push(fifo_push),
    .fifo_in_ready(fifo_in_ready),
    .fifo_count(fifo_count)
);
