// Assertions for sn_cmd_ring and the fault collector: status and completion
// order, the ring bus grant and the owner's drain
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
    input logic flush_pending,
    input logic bus_gnt,
    input logic bus_block,
    input logic bus_want,
    input logic status_resp,
    input logic drain_owner,
    input logic release_units,
    input logic own
);

  a_complete_busy :
  assert property (@(posedge clk) disable iff (!rst_n) complete |-> busy);
  a_complete_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) complete |=> !complete);
  // The completion follows the status write's own response, two cycles
  // later for OKAY and four for an error
  a_complete_after_resp :
  assert property (@(posedge clk) disable iff (!rst_n) complete |-> ($past(
      status_resp
  ) || $past(
      status_resp, 3
  )));
  // The owner's status block lands behind every data write of its job
  a_status_after_idle :
  assert property (@(posedge clk) disable iff (!rst_n) release_units |-> (dma_rd_idle && dma_wr_idle
      && drain_owner));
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
  // A fetch never flushes: its ring has no job on the units
  a_fetch_no_flush :
  assert property (@(posedge clk) disable iff (!rst_n) fetching |-> !flush_pending);
  a_start_checked :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> (desc_ok && !fault));
  // Ring requests only with the grant and never while a flush is due
  a_bus_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rd_req_valid || wr_req_valid || wr_data_valid) |-> (bus_gnt && bus_want));
  a_bus_not_blocked :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rd_req_valid || wr_req_valid) |-> !bus_block);
  // A job that loses the units never flushes
  a_flush_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      (flush_pending && busy && !fetching) |-> (own || drain_owner));

endmodule

bind sn_cmd_ring sn_cmd_ring_chk u_sn_cmd_ring_chk (.*);
