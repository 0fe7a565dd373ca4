// Assertions for sn_tmx, bound into every instance
module sn_tmx_chk (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic tile_valid,
    input logic tile_ready,
    input logic [3:0] tile_beat,
    input logic code_valid,
    input logic code_ready,
    input logic [5:0] code_slot,
    input logic [5:0] code_slice,
    input logic code_rsp_valid,
    input logic tag_valid,
    input logic req_fire,
    input logic tag_room,
    input logic [3:0] tag_count,
    input logic [1:0] ops,
    input logic op_valid,
    input logic op_ready,
    input logic tile_empty,
    input logic empty_now,
    input logic [1:0] loaded,
    input logic loading,
    input logic [1:0] acc_free,
    input logic epi_valid
);

  logic [3:0] expect_beat;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      expect_beat <= '0;
    end else if (tile_valid && tile_ready) begin
      expect_beat <= expect_beat + 1'b1;
    end
  end

  a_tile_order :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      tile_valid |-> (tile_beat == expect_beat));

  a_code_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (code_valid && !code_ready) |=> (code_valid && $stable(
      code_slot
  ) && $stable(
      code_slice
  )));

  // Responses only answer requests, so the tag queue is never empty here
  a_rsp_tagged :
  assert property (@(posedge clk) disable iff (!rst_n || flush) code_rsp_valid |-> tag_valid);

  a_tag_room :
  assert property (@(posedge clk) disable iff (!rst_n || flush) req_fire |-> tag_room);

  a_ops_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ops <= 2'd2);

  c_flush_open :
  cover property (@(posedge clk) disable iff (!rst_n) flush && (ops != 2'd0));

  // Empty flag against the state it stands for
  a_empty_no_matmul :
  assert property (@(posedge clk) disable iff (!rst_n) tile_empty |->
      (ops == 2'd0) && !code_valid && (tag_count == '0));

  a_empty_no_tile :
  assert property (@(posedge clk) disable iff (!rst_n) tile_empty |->
      (loaded == 2'b00) && !loading);

  a_empty_drained :
  assert property (@(posedge clk) disable iff (!rst_n) tile_empty |->
      (acc_free == 2'b11) && !epi_valid);

  a_empty_rises :
  assert property (@(posedge clk) disable iff (!rst_n)
      (empty_now && !op_valid && !tile_valid) |=> tile_empty);

  // A flush clears the array, so the flag is back two cycles later unless a
  // new operation or tile is offered
  a_flush_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      (flush ##1 (!op_valid && !tile_valid)) |=> tile_empty);

  // Nothing of the flushed matmuls comes out before the next operation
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
      !epi_valid && !code_valid && (ops == 2'd0));

  c_empty_after_flush :
  cover property (@(posedge clk) disable iff (!rst_n) flush && (ops != 2'd0) ##2 tile_empty);

endmodule

bind sn_tmx sn_tmx_chk u_sn_tmx_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .tile_valid(tile.valid),
    .tile_ready(tile.ready),
    .tile_beat(tile.beat),
    .code_valid(code_rd.req_valid),
    .code_ready(code_rd.req_ready),
    .code_slot(code_rd.req_slot),
    .code_slice(code_rd.req_slice),
    .code_rsp_valid(code_rd.rsp_valid),
    .tag_valid(tag_valid),
    .req_fire(req_fire),
    .tag_room(tag_room),
    .tag_count(tag_count),
    .ops(ops),
    .op_valid(op.valid),
    .op_ready(op.ready),
    .tile_empty(job.tile_empty),
    .empty_now(empty_now),
    .loaded(loaded),
    .loading(loading),
    .acc_free(acc_free),
    .epi_valid(epi.valid)
);
