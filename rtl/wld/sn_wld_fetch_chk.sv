// Assertions for sn_wld_fetch, bound into every instance
module sn_wld_fetch_chk (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic seg_push,
    input logic seg_in_ready,
    input logic [2:0] seg_count,
    input logic req_valid,
    input logic req_ready,
    input logic [31:0] req_addr,
    input logic [17:0] req_words,
    input logic claim_valid,
    input logic claim_last,
    input logic [sn_pkg::BCOUNT_W-1:0] claim_out_rows,
    input logic [sn_pkg::BCOUNT_W-1:0] step_rows
);

  a_seg_room :
  assert property (@(posedge clk) disable iff (!rst_n || flush) seg_push |-> seg_in_ready);

  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (req_valid && !req_ready) |=> (req_valid && $stable(
      req_addr
  ) && $stable(
      req_words
  )));

  a_req_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> (req_addr[1:0] == 2'b00));

  a_req_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> (req_words != '0));

  c_clipped_panel :
  cover property (@(posedge clk) disable iff (!rst_n || flush)
      claim_valid && claim_last && (claim_out_rows != step_rows));

endmodule

bind sn_wld_fetch sn_wld_fetch_chk u_sn_wld_fetch_chk (.*);
