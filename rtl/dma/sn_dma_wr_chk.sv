// Assertions for sn_dma_wr
module sn_dma_wr_chk
  import sn_pkg::*;
#(
    parameter int CLIENTS = 3,
    parameter int CLIENT_W = 2,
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
    input logic req_active,
    input logic req_accept,
    input logic [CLIENTS-1:0] req_valid,
    input logic [CLIENTS-1:0] req_ready,
    input logic [CLIENTS-1:0][DMA_BEATS_W-1:0] req_beats,
    input logic [CLIENTS-1:0] req_token,
    input logic [CLIENTS-1:0] req_row,
    input logic [CLIENT_W-1:0] accept_index,
    input logic b_valid,
    input logic resp_valid,
    input logic resp_token,
    input logic resp_row,
    input logic idle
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

  // Write kinds and their response reports
  for (genvar c = 0; c < CLIENTS; c++) begin : g_kind
    a_kind_held :
    assert property (@(posedge clk) disable iff (!rst_n) (req_valid[c] && !req_ready[c]) |=>
        (!req_valid[c] || ($stable(
        req_token[c]
    ) && $stable(
        req_row[c]
    ))));
  end

  a_token_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n) (req_accept && req_token[accept_index]) |->
      (req_beats[accept_index] == DMA_BEATS_W'(1) && !req_row[accept_index]));

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> resp_valid);

  a_report_after_b :
  assert property (@(posedge clk) disable iff (!rst_n) (resp_token || resp_row) |-> $past(
      b_valid
  ) && !(resp_token && resp_row));

  // sn_cmd reads the counts once the path is idle
  a_report_before_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (resp_token || resp_row) |-> !idle);

  c_report_in_drain :
  cover property (@(posedge clk) disable iff (!rst_n) draining && (resp_token || resp_row));

  a_quiet_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n) (flush || draining) |->
      !(beat_take || aw_load || req_accept));

  // A request or beat offered in the flush cycle sees ready but leaves nothing
  a_flush_drops :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=>
      (!req_active && (write_ptr == commit_ptr)));

endmodule

bind sn_dma_wr sn_dma_wr_chk #(
    .CLIENTS(CLIENTS),
    .CLIENT_W(CLIENT_W),
    .PTR_W(PTR_W)
) u_sn_dma_wr_chk (.*);
