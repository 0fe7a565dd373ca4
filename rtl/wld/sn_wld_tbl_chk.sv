// Assertions for sn_wld_tbl, bound into every instance
module sn_wld_tbl_chk (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic busy,
    input logic data_valid,
    input logic queue_in_ready,
    input logic [4:0] queue_count,
    input logic [4:0] room,
    input logic req_valid,
    input logic req_ready,
    input logic [31:0] req_addr,
    input logic start,
    input logic [sn_pkg::DIM_W-1:0] job_d,
    input logic [sn_pkg::COUNT_W-1:0] job_p_rope,
    input logic [sn_pkg::ADDR_W-1:0] job_exp_base,
    input logic [sn_pkg::ADDR_W-1:0] job_norm_base,
    input logic [sn_pkg::DIM_W-1:0] d,
    input logic [sn_pkg::COUNT_W-1:0] p_rope,
    input logic [sn_pkg::ADDR_W-1:0] exp_base,
    input logic [sn_pkg::ADDR_W-1:0] norm_base
);

  // The job copies lag the job port by a cycle
  a_job_copy :
  assert property (@(posedge clk) disable iff (!rst_n) (start || busy) |->
      (d == job_d && p_rope == job_p_rope && exp_base == job_exp_base && norm_base == job_norm_base));

  // The credit never lets the landing queue overflow
  a_land_room :
  assert property (@(posedge clk) disable iff (!rst_n || flush) (data_valid && busy) |-> queue_in_ready);

  a_room_bound :
  assert property (@(posedge clk) disable iff (!rst_n || flush) busy |-> (room <= 5'd16));

  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (req_valid && !req_ready) |=> (req_valid && $stable(
      req_addr
  )));

endmodule

bind sn_wld_tbl sn_wld_tbl_chk u_sn_wld_tbl_chk (.*);
