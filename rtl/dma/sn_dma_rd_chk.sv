// Assertions for sn_dma_rd
module sn_dma_rd_chk #(
    parameter  int CLIENTS = 4,
    localparam int COUNT_W = 5
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic issue,
    input logic [CLIENTS-1:0] grant,
    input logic [CLIENTS-1:0] slot_valid,
    input logic [CLIENTS-1:0] slot_done,
    input logic [CLIENTS-1:0][4:0] slot_cap,
    input logic r_valid_q,
    input logic burst_head_valid,
    input logic [COUNT_W-1:0] burst_count,
    input logic draining
);

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> ($onehot(
      grant
  ) && ((grant & slot_valid) != '0)));

  a_beat_has_burst :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid_q |-> burst_head_valid);

  a_no_issue_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n) (flush || draining) |-> !issue);

  // A request offered in the flush cycle sees ready but holds no slot
  a_flush_drops :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> (slot_valid == '0));

  a_bursts_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) burst_count <= COUNT_W'(16));

  // A request cut at a 4 KiB page with more beats to follow
  logic [CLIENTS-1:0] page_cut;

  for (genvar c = 0; c < CLIENTS; c++) begin : g_cut
    assign page_cut[c] = (slot_cap[c] != 5'd16) && !slot_done[c];
  end

  c_page_split :
  cover property (@(posedge clk) disable iff (!rst_n || flush) issue && ((grant & page_cut) != '0));

endmodule

bind sn_dma_rd sn_dma_rd_chk #(.CLIENTS(CLIENTS)) u_sn_dma_rd_chk (.*);
