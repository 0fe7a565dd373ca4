// Assertions for sn_wld_unpack, bound into every instance
module sn_wld_unpack_chk (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic data_valid,
    input logic seg_valid,
    input logic [3:0] pend,
    input logic [3:0] close_any,
    input logic bad_valid
);

  // Data only arrives for a range that was requested
  a_data_has_segment :
  assert property (@(posedge clk) disable iff (!rst_n || flush) data_valid |-> seg_valid);

  // A deferred line never meets a new line of its bank
  a_pend_alone :
  assert property (@(posedge clk) disable iff (!rst_n || flush) (pend & close_any) == '0);

  c_code3 :
  cover property (@(posedge clk) disable iff (!rst_n || flush) bad_valid);

endmodule

bind sn_wld_unpack sn_wld_unpack_chk u_sn_wld_unpack_chk (.*);
