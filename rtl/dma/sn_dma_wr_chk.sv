// Assertions for sn_dma_wr
module sn_dma_wr_chk #(
    parameter int PTR_W = 6
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic beat_take,
    input logic buffer_space,
    input logic read_issue,
    input logic [PTR_W-1:0] write_ptr,
    input logic [PTR_W-1:0] read_ptr,
    input logic [PTR_W-1:0] commit_ptr,
    input logic aw_load,
    input logic draining,
    input logic req_accept
);

  logic [PTR_W-1:0] filled;
  logic [PTR_W-1:0] committed;

  assign filled = write_ptr - read_ptr;
  assign committed = commit_ptr - read_ptr;

  a_buffer_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) filled <= PTR_W'(32));

  a_commit_inside :
  assert property (@(posedge clk) disable iff (!rst_n) committed <= filled);

  a_take_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) beat_take |-> buffer_space);

  a_read_committed :
  assert property (@(posedge clk) disable iff (!rst_n) read_issue |-> (committed != '0));

  a_quiet_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n) (flush || draining) |->
      !(beat_take || aw_load || req_accept));

endmodule

bind sn_dma_wr sn_dma_wr_chk #(.PTR_W(PTR_W)) u_sn_dma_wr_chk (.*);
