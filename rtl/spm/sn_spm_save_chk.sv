// Assertions for sn_spm_save: operation handshake, rows touched, bus framing
module sn_spm_save_chk
  import sn_pkg::*;
#(
    parameter int C_CAP = C_MAX,
    parameter int H_CAP = H_MAX
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic [HEAD_W:0] heads,

    // Operation port and the spill behind it
    input logic op_valid,
    input logic op_ready,
    input op_t  op_request,
    input logic op_done,
    input logic take,
    input logic save_done,
    input logic spill_op_valid,
    input logic spill_op_ready,
    input logic spill_op_done,
    input logic active,

    // X side
    input logic rd_valid,
    input logic rd_ready,
    input logic [POS_W-1:0] rd_row,
    input logic [VWORD_W-1:0] rd_word,
    input logic rsp_valid,
    input logic queue_room,
    input logic wr_valid,
    input logic [POS_W-1:0] wr_row,
    input logic [VWORD_W-1:0] wr_word,

    // Bus side of the save and restore, and of the spill
    input logic save_wr_valid,
    input logic save_data_valid,
    input logic restore_rd_valid,
    input logic spill_rd_valid,
    input logic spill_wr_valid,
    input logic spill_wr_data_valid,
    input logic dma_rd_valid,
    input logic dma_rd_ready,
    input logic [ADDR_W-1:0] dma_rd_addr,
    input logic [DMA_WORDS_W-1:0] dma_rd_words,
    input logic dma_data_valid,
    input logic dma_data_err,
    input logic dma_wr_valid,
    input logic dma_wr_ready,
    input logic [ADDR_W-1:0] dma_wr_addr,
    input logic [DMA_BEATS_W-1:0] dma_wr_beats,
    input logic dma_wr_data_valid,
    input logic dma_wr_data_ready,
    input logic [BEAT_BYTES-1:0] dma_wr_strb,
    input logic dma_wr_data_last
);

  // Open operation, from its take to its done
  logic save_open;
  logic restore_open;
  logic [POS_W-1:0] first_row;
  logic [BCOUNT_W-1:0] rows;
  logic [ADDR_W-1:0] base;
  int row_words;
  int row_beats;
  int reads_left;
  int beats_left;
  int requests_seen;
  int rows_requested;
  int rows_sent;
  int beat_in_row;
  int writes_seen;
  logic bus_error;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      save_open <= 1'b0;
      restore_open <= 1'b0;
    end else if (take) begin
      save_open <= (op_request.kind == OP_SAVE);
      restore_open <= (op_request.kind == OP_RESTORE);
    end else if (save_done) begin
      save_open <= 1'b0;
      restore_open <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      first_row <= op_request.row;
      rows <= op_request.count;
      base <= {op_request.addr[ADDR_W-1:4], 4'b0};
      row_words <= 4 * int'(heads);
      row_beats <= 5 * int'(heads);
      reads_left <= int'(op_request.count) * 4 * int'(heads);
      beats_left <= int'(op_request.count) * 5 * int'(heads);
      requests_seen <= 0;
      rows_requested <= 0;
      rows_sent <= 0;
      beat_in_row <= 0;
      writes_seen <= 0;
      bus_error <= 1'b0;
    end else begin
      if (rd_valid && rd_ready) reads_left <= reads_left - 1;
      if ((save_wr_valid && dma_wr_ready) || (restore_rd_valid && dma_rd_ready)) begin
        requests_seen <= requests_seen + 1;
      end
      if (save_wr_valid && dma_wr_ready) rows_requested <= rows_requested + 1;
      if (save_data_valid && dma_wr_data_ready) begin
        beats_left  <= beats_left - 1;
        beat_in_row <= (beat_in_row + 1 == row_beats) ? 0 : beat_in_row + 1;
        if (beat_in_row + 1 == row_beats) rows_sent <= rows_sent + 1;
      end
      if (wr_valid) writes_seen <= writes_seen + 1;
      if (restore_open && dma_data_valid && dma_data_err) bus_error <= 1'b1;
    end
  end

  function automatic logic in_rows(input logic [POS_W-1:0] row);
    return (int'(row) >= int'(first_row)) && (int'(row) < int'(first_row) + int'(rows));
  endfunction

  // Address of the next row's request: base + 80 H r
  logic [ADDR_W-1:0] next_addr;
  assign next_addr = base + ADDR_W'(80 * int'(heads) * (int'(first_row) + requests_seen));

  // Operations
  a_op_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> (op_request.count != '0) && (int'(op_request.count) <= BLOCK_MAX) &&
      (int'(op_request.row) + int'(op_request.count) <= C_CAP) && (heads != '0) &&
      (int'(heads) <= H_CAP));

  a_take_idle :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !save_open && !restore_open);

  // Done comes once per operation, and never for one that was flushed
  a_done_open :
  assert property (@(posedge clk) disable iff (!rst_n) save_done |-> (save_open || restore_open));

  a_done_alone :
  assert property (@(posedge clk) disable iff (!rst_n) save_done |-> !spill_op_done && !take);

  a_flush_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush |=> !active && !wr_valid && !save_done && !save_wr_valid && !save_data_valid &&
      !restore_rd_valid);

  // The spill and fill stay idle while a save or restore is open
  a_spill_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      active |-> spill_op_ready && !spill_op_done && !spill_rd_valid && !spill_wr_valid &&
      !spill_wr_data_valid);

  a_spill_not_taken :
  assert property (@(posedge clk) disable iff (!rst_n) (spill_op_valid && op_ready) |-> !active);

  // A save reads only words of its rows, 4 H of them per row, and holds each
  // read until it is taken
  a_save_read_rows :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> save_open && in_rows(
      rd_row
  ) && (int'(rd_word) < row_words) && (reads_left > 0));

  a_save_read_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (rd_valid && !rd_ready) |=> rd_valid && $stable(
      {rd_row, rd_word}
  ));

  a_save_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) (rsp_valid && save_open) |-> queue_room);

  a_save_done_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      (save_done && save_open) |-> (reads_left == 0) && (beats_left == 0) &&
      (requests_seen == int'(rows)));

  // A restore writes exactly the words of its rows, in order, unless a bus
  // error stopped its writes
  logic [  POS_W-1:0] want_row;
  logic [VWORD_W-1:0] want_word;

  always_ff @(posedge clk) begin
    if (take) begin
      want_row  <= op_request.row;
      want_word <= '0;
    end else if (wr_valid) begin
      want_word <= (int'(want_word) + 1 == row_words) ? '0 : want_word + 1'b1;
      if (int'(want_word) + 1 == row_words) want_row <= want_row + 1'b1;
    end
  end

  a_restore_write_rows :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> restore_open && in_rows(
      wr_row
  ) && (int'(wr_word) < row_words));

  a_restore_write_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid |-> (wr_row == want_row) && (wr_word == want_word));

  a_restore_done_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      (save_done && restore_open && !bus_error) |->
      (writes_seen == int'(rows) * row_words) && (requests_seen == int'(rows)));

  // Save area writes: one request per row, whole aligned rows, beats behind
  // a taken request, the last flag on the row's last beat
  a_save_traffic :
  assert property (@(posedge clk) disable iff (!rst_n)
      (save_wr_valid || save_data_valid) |-> save_open && !restore_rd_valid);

  a_save_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      save_wr_valid |-> dma_wr_valid && (dma_wr_addr == next_addr) && (dma_wr_addr[3:0] == '0) &&
      (int'(dma_wr_beats) == row_beats) && (requests_seen < int'(rows)));

  a_save_request_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (save_wr_valid && !dma_wr_ready) |=> save_wr_valid && $stable(
      {dma_wr_addr, dma_wr_beats}
  ));

  a_save_beat_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      save_data_valid |-> dma_wr_data_valid && (rows_requested > rows_sent) && (beats_left > 0));

  a_save_beat_framing :
  assert property (@(posedge clk) disable iff (!rst_n)
      save_data_valid |-> (dma_wr_strb == '1) &&
      (dma_wr_data_last == (beat_in_row + 1 == row_beats)));

  // Save area reads: one request per row, 20 H words from the row's address
  a_restore_traffic :
  assert property (@(posedge clk) disable iff (!rst_n)
      restore_rd_valid |-> restore_open && !save_wr_valid && !save_data_valid && !rd_valid);

  a_restore_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      restore_rd_valid |-> dma_rd_valid && (dma_rd_addr == next_addr) &&
      (int'(dma_rd_words) == 20 * int'(heads)) && (requests_seen < int'(rows)));

  a_restore_request_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (restore_rd_valid && !dma_rd_ready) |=> restore_rd_valid && $stable(
      {dma_rd_addr, dma_rd_words}
  ));

  c_save :
  cover property (@(posedge clk) disable iff (!rst_n || flush) save_open && save_done);

  c_restore :
  cover property (@(posedge clk) disable iff (!rst_n || flush) restore_open && save_done);

  // One row for a cached decode, several for a prefill window
  c_save_one_row :
  cover property (@(posedge clk) disable iff (!rst_n || flush)
      save_open && save_done && (rows == BCOUNT_W'(1)));
  c_save_many_rows :
  cover property (@(posedge clk) disable iff (!rst_n || flush)
      save_open && save_done && (rows > BCOUNT_W'(1)));
  c_restore_one_row :
  cover property (@(posedge clk) disable iff (!rst_n || flush)
      restore_open && save_done && !bus_error && (rows == BCOUNT_W'(1)));
  c_restore_many_rows :
  cover property (@(posedge clk) disable iff (!rst_n || flush)
      restore_open && save_done && !bus_error && (rows > BCOUNT_W'(1)));

endmodule

bind sn_spm_save sn_spm_save_chk #(
    .C_CAP(C_CAP),
    .H_CAP(H_CAP)
) u_sn_spm_save_chk (
    .op_valid(op.valid),
    .op_ready(op.ready),
    .op_request(op.op),
    .op_done(op.done),
    .dma_rd_valid(dma_rd.req_valid),
    .dma_rd_ready(dma_rd.req_ready),
    .dma_rd_addr(dma_rd.req_addr),
    .dma_rd_words(dma_rd.req_words),
    .dma_data_valid(dma_rd.data_valid),
    .dma_data_err(dma_rd.data_err),
    .dma_wr_valid(dma_wr.req_valid),
    .dma_wr_ready(dma_wr.req_ready),
    .dma_wr_addr(dma_wr.req_addr),
    .dma_wr_beats(dma_wr.req_beats),
    .dma_wr_data_valid(dma_wr.data_valid),
    .dma_wr_data_ready(dma_wr.data_ready),
    .dma_wr_strb(dma_wr.strb),
    .dma_wr_data_last(dma_wr.data_last),
    .*
);
