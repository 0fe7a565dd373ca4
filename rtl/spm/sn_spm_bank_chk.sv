// Assertions for sn_spm_bank, bound into every instance
module sn_spm_bank_chk #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64,
    parameter int BUFFER = 4,
    localparam int CW = $clog2(BUFFER + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic rd_en,
    input logic wr_en,
    input logic drain,
    input logic room,
    input logic [CW-1:0] count
);

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CW'(BUFFER));

  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> (count < CW'(BUFFER)));

  a_drain_idle :
  assert property (@(posedge clk) disable iff (!rst_n) drain |-> !rd_en);

  // Two pushes can follow a room that has just fallen
  a_room_margin :
  assert property (@(posedge clk) disable iff (!rst_n) !room |-> (count >= CW'(BUFFER - 1)));

endmodule

bind sn_spm_bank sn_spm_bank_chk #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .BUFFER(BUFFER)
) u_sn_spm_bank_chk (.*);
