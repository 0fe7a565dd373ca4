// Assertions for sn_cmd_ring and the fault collector: status and completion order
module sn_cmd_ring_chk
  import sn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic busy,
    input logic complete,
    input logic rd_req_valid,
    input logic wr_req_valid,
    input logic wr_data_valid,
    input logic wr_data_ready,
    input logic [BEAT_W-1:0] wr_data,
    input logic [BEAT_BYTES-1:0] wr_strb,
    input logic dma_rd_idle,
    input logic dma_wr_idle,
    input logic fetching,
    input logic job_start,
    input logic desc_ok,
    input logic fault,
    input logic flush_pending
);

  a_complete_busy :
  assert property (@(posedge clk) disable iff (!rst_n) complete |-> busy);
  a_complete_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) complete |=> !complete);
  a_complete_after_idle :
  assert property (@(posedge clk) disable iff (!rst_n) complete |-> $past(dma_wr_idle));
  a_status_after_idle :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      wr_req_valid
  ) |-> $past(
      dma_rd_idle && dma_wr_idle
  ));
  // The counts in the status beat are final once it is presented
  a_status_held :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_data_valid && !wr_data_ready) |=>
      (wr_data_valid && $stable(
      wr_data
  )));
  a_status_full_beat :
  assert property (@(posedge clk) disable iff (!rst_n) wr_data_valid |-> (wr_strb == '1));
  a_fetch_only :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req_valid |-> fetching);
  // The flush drops the descriptor read, so the fetch must be over by then
  a_fetch_before_flush :
  assert property (@(posedge clk) disable iff (!rst_n) fetching |-> !(fault && !flush_pending));
  a_start_checked :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> (desc_ok && !fault));

endmodule

bind sn_cmd_ring sn_cmd_ring_chk u_sn_cmd_ring_chk (.*);
