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
    input logic [sn_pkg::BCOUNT_W-1:0] step_rows,
    input logic start,
    input logic idle,
    input logic [sn_pkg::DIM_W-1:0] job_d,
    input logic [sn_pkg::FDIM_W-1:0] job_f,
    input logic [sn_pkg::ADDR_W-1:0] job_trit_base,
    input logic [sn_pkg::ADDR_W-1:0] job_layer_bytes,
    input logic [sn_pkg::DIM_W-1:0] d,
    input logic [sn_pkg::FDIM_W-1:0] f,
    input logic [sn_pkg::ADDR_W-1:0] trit_base,
    input logic [sn_pkg::ADDR_W-1:0] layer_bytes
);

  // The job copies lag the job port by a cycle, so the job fields must be
  // settled a cycle before a start and stay put while the fetch runs
  a_job_copy :
  assert property (@(posedge clk) disable iff (!rst_n) (start || !idle) |->
      (d == job_d && f == job_f && trit_base == job_trit_base && layer_bytes == job_layer_bytes));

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
