// Assertions for sn_tmx, bound into every instance
module sn_tmx_chk
  import sn_pkg::*;
(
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
    input op_t op,
    input logic [COUNT_W-1:0] job_c,
    input logic job_batched,
    input logic tile_empty,
    input logic empty_now,
    input logic [1:0] loaded,
    input logic loading,
    input logic [1:0] acc_free,
    input logic epi_valid,
    input logic epi_ready,
    input epi_tags_t epi_tags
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

  // Slot ranges of a matmul. A block of two ranges starts with sequence 0,
  // and in a batched job each range stays inside its own sequence's rows.
  logic op_take;
  logic [POS_W:0] first_end;
  logic [POS_W:0] second_end;

  assign op_take = op_valid && op_ready;
  assign first_end = (POS_W + 1)'(op.row) + (POS_W + 1)'((op.split != '0) ? op.split : op.count);
  assign second_end = (POS_W + 1)'(op.row1) + (POS_W + 1)'(op.count - op.split);

  a_split_first_seq :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (op_take && op.split != '0) |-> !op.seq && (op.split < op.count));

  a_split_batched :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (op_take && op.split != '0) |-> job_batched);

  a_first_range_seq :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (op_take && job_batched) |->
      ((op.seq ? job_c : '0) <= COUNT_W'(op.row)) &&
      (first_end <= (POS_W + 1)'(op.seq ? 2 * job_c : job_c)));

  a_second_range_seq :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (op_take && op.split != '0) |->
      (job_c <= COUNT_W'(op.row1)) && (second_end <= (POS_W + 1)'(2 * job_c)));

  // Matmuls in drain order, at most two open
  op_t open_op[2];
  logic take_ptr;
  logic drain_ptr;
  op_t drain_op;
  logic [SLOT_W-1:0] block_row;
  logic second;
  logic [POS_W-1:0] want_row;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      take_ptr  <= 1'b0;
      drain_ptr <= 1'b0;
    end else begin
      if (op_take) begin
        take_ptr <= !take_ptr;
      end
      if (epi_valid && epi_ready && epi_tags.last) begin
        drain_ptr <= !drain_ptr;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (op_take) begin
      open_op[take_ptr] <= op;
    end
  end

  assign drain_op = open_op[drain_ptr];
  assign block_row = epi_tags.slot - drain_op.slot;
  assign second = (drain_op.split != '0) && (BCOUNT_W'(block_row) >= drain_op.split);
  assign want_row = second ? drain_op.row1 + POS_W'(BCOUNT_W'(block_row) - drain_op.split) :
      drain_op.row + POS_W'(block_row);

  // Tags of every drained row against the ranges of its matmul
  a_tag_in_block :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      epi_valid |-> (BCOUNT_W'(block_row) < drain_op.count));

  a_tag_first_range :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (epi_valid && !second) |-> (epi_tags.seq == drain_op.seq) && (epi_tags.row == want_row));

  a_tag_second_range :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (epi_valid && second) |-> epi_tags.seq && (epi_tags.row == want_row));

  a_tag_seq_rows :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (epi_valid && job_batched) |->
      ((epi_tags.seq ? job_c : '0) <= COUNT_W'(epi_tags.row)) &&
      (COUNT_W'(epi_tags.row) < (epi_tags.seq ? 2 * job_c : job_c)));

  c_split_one :
  cover property (@(posedge clk) disable iff (!rst_n || flush)
      op_take && (op.split == BCOUNT_W'(1)));

  c_split_last :
  cover property (@(posedge clk) disable iff (!rst_n || flush)
      op_take && (op.split != '0) && (op.split == op.count - 1'b1));

  c_second_range_beat :
  cover property (@(posedge clk) disable iff (!rst_n || flush) epi_valid && epi_ready && second);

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
    .op(op.op),
    .job_c(job.job.c),
    .job_batched(job.job.batched),
    .tile_empty(job.tile_empty),
    .empty_now(empty_now),
    .loaded(loaded),
    .loading(loading),
    .acc_free(acc_free),
    .epi_valid(epi.valid),
    .epi_ready(epi.ready),
    .epi_tags(epi.beat.tags)
);
