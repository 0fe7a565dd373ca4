// Assertions for sn_wld, bound into every instance
module sn_wld_chk (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic panels_empty,
    input logic empty_now,
    input logic op_valid,
    input logic op_ready,
    input logic fetch_idle,
    input logic seg_valid,
    input logic req_valid,
    input logic [1:0] buf_busy,
    input logic tile_valid,
    input logic tbl_valid,
    input logic tbl_busy,
    input logic [1:0] mm_open
);

  // Empty flag against the state it stands for
  a_empty_no_panel :
  assert property (@(posedge clk) disable iff (!rst_n) panels_empty |->
      (buf_busy == 2'b00) && !tile_valid);

  a_empty_no_fetch :
  assert property (@(posedge clk) disable iff (!rst_n) panels_empty |->
      fetch_idle && !seg_valid && !req_valid);

  a_empty_no_op :
  assert property (@(posedge clk) disable iff (!rst_n) panels_empty |->
      !tbl_busy && (mm_open == 2'd0));

  a_empty_rises :
  assert property (@(posedge clk) disable iff (!rst_n) (empty_now && !op_valid) |=> panels_empty);

  // A flush leaves nothing behind, so the flag is back two cycles later
  // unless a new operation is offered
  a_flush_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (flush ##1 !op_valid) |=> panels_empty);

  // Nothing of the flushed job comes out before the next operation
  logic since_flush;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_flush <= 1'b0;
    end else if (flush) begin
      since_flush <= 1'b1;
    end else if (op_valid && op_ready) begin
      since_flush <= 1'b0;
    end
  end

  a_flush_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) since_flush |->
      !tile_valid && !tbl_valid && !req_valid);

  c_empty_after_flush :
  cover property (@(posedge clk) disable iff (!rst_n) flush ##2 panels_empty);

endmodule

bind sn_wld sn_wld_chk u_sn_wld_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .panels_empty(job.panels_empty),
    .empty_now(empty_now),
    .op_valid(op.valid),
    .op_ready(op.ready),
    .fetch_idle(fetch_idle),
    .seg_valid(seg_valid),
    .req_valid(dma_rd.req_valid),
    .buf_busy(buf_busy),
    .tile_valid(tile.valid),
    .tbl_valid(tbl.valid),
    .tbl_busy(tbl_busy),
    .mm_open(mm_open)
);
