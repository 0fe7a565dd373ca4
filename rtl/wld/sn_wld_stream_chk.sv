// Assertions for sn_wld_stream, bound into every instance
module sn_wld_stream_chk (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic queue_in_valid,
    input logic queue_in_ready,
    input logic claim_valid,
    input logic claim_buf,
    input logic [1:0] busy,
    input logic full_valid,
    input logic full_buf,
    input logic tile_valid,
    input logic tile_ready,
    input logic [3:0] tile_beat,
    input logic [5:0] tile_slice
);

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n || flush) queue_in_valid |-> queue_in_ready);

  a_claim_free :
  assert property (@(posedge clk) disable iff (!rst_n || flush) claim_valid |-> !busy[claim_buf]);

  a_full_claimed :
  assert property (@(posedge clk) disable iff (!rst_n || flush) full_valid |-> busy[full_buf]);

  a_tile_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (tile_valid && !tile_ready) |=> (tile_valid && $stable(
      tile_beat
  ) && $stable(
      tile_slice
  )));

endmodule

bind sn_wld_stream sn_wld_stream_chk u_sn_wld_stream_chk (.*);
