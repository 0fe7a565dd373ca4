// Assertions for sn_spm_spill: operation and bus handshakes, record framing,
// and the slots, records and traffic source of the operation's sequence
module sn_spm_spill_chk
  import sn_pkg::*;
#(
    parameter int C_CAP = C_MAX,
    parameter int H_CAP = H_MAX
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic [ADDR_W-1:0] kv_base,
    input logic [ADDR_W-1:0] kv_base1,
    input logic [COUNT_W-1:0] context_rows,
    input logic [HEAD_W:0] heads,
    input logic op_valid,
    input logic op_ready,
    input op_t op,
    input logic op_done,
    input logic is_fill,
    input logic [7:0] record_beats,
    input logic rd_valid,
    input logic rd_ready,
    input logic rd_is_v,
    input logic [POS_W-1:0] rd_pos,
    input logic [VWORD_W-1:0] rd_index,
    input logic wr_valid,
    input logic [POS_W-1:0] wr_pos,
    input logic landing_valid,
    input logic out_room,
    input logic spill_data,
    input logic dma_rd_valid,
    input logic dma_rd_ready,
    input logic [ADDR_W-1:0] dma_rd_addr,
    input logic [DMA_WORDS_W-1:0] dma_rd_words,
    input src_e dma_rd_src,
    input logic dma_wr_valid,
    input logic dma_wr_ready,
    input logic [ADDR_W-1:0] dma_wr_addr,
    input logic [DMA_BEATS_W-1:0] dma_wr_beats,
    input src_e dma_wr_src,
    input logic dma_wr_data_valid,
    input logic dma_wr_data_ready,
    input logic [BEAT_BYTES-1:0] dma_wr_strb,
    input logic dma_wr_data_last
);

  // Operations
  a_op_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      (op_valid && op_ready) |-> (op.kind == OP_SPILL || op.kind == OP_FILL) &&
      (op.count != '0) && (int'(op.row) + int'(op.count) <= C_CAP));
  a_done_idle :
  assert property (@(posedge clk) disable iff (!rst_n) op_done |-> !(op_valid && op_ready));

  // Bank reads held until taken
  a_rd_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (rd_valid && !rd_ready) |=> (rd_valid && $stable(
      {rd_is_v, rd_pos, rd_index}
  )));
  a_rd_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid |-> (int'(rd_pos) < C_CAP) && (int'(rd_index) < 2 * H_CAP));

  // Landing beats always find room in the output FIFO
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) landing_valid |-> out_room);

  // Cache reads: aligned, held, never empty
  a_dma_rd_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (dma_rd_valid && !dma_rd_ready) |=> (dma_rd_valid && $stable(
      {dma_rd_addr, dma_rd_words}
  )));
  a_dma_rd_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_rd_valid |-> (dma_rd_addr[1:0] == '0) && (dma_rd_words != '0));

  // Cache writes: aligned records, whole beats, data only after the request
  a_dma_wr_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (dma_wr_valid && !dma_wr_ready) |=> (dma_wr_valid && $stable(
      {dma_wr_addr, dma_wr_beats}
  )));
  a_dma_wr_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_wr_valid |-> (dma_wr_addr[3:0] == '0) && (dma_wr_beats == DMA_BEATS_W'(record_beats)));
  a_dma_wr_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) dma_wr_data_valid |-> (dma_wr_strb == '1));
  a_dma_wr_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_wr_data_valid |-> (spill_data && !dma_wr_valid));

  // Beats of each record, counted from its request
  int beats_left;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      beats_left <= 0;
    end else if (dma_wr_valid && dma_wr_ready) begin
      beats_left <= int'(dma_wr_beats);
    end else if (dma_wr_data_valid && dma_wr_data_ready) begin
      beats_left <= beats_left - 1;
    end
  end

  a_dma_wr_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dma_wr_data_valid && dma_wr_data_ready) |->
      (beats_left > 0) && (dma_wr_data_last == (beats_left == 1)));

  // A spill only writes the cache and a fill only reads it
  a_spill_traffic :
  assert property (@(posedge clk) disable iff (!rst_n) (dma_wr_valid || rd_valid) |-> !is_fill);
  a_fill_traffic :
  assert property (@(posedge clk) disable iff (!rst_n) dma_rd_valid |-> is_fill);

  // Sequence of the operation. Its bank slots run from seq C to seq C + C - 1
  // and its records from KV_seq + l C S to KV_seq + (l C + C) S.
  logic op_seq;
  logic [LAYER_W-1:0] op_layer;
  logic [POS_W-1:0] op_first;
  logic [BCOUNT_W-1:0] op_count;
  int seq_first;
  int dma_wr_record;
  int dma_rd_request;
  logic [ADDR_W-1:0] record_size;
  logic [ADDR_W-1:0] wr_record_addr;
  logic [ADDR_W-1:0] rd_record_addr;

  assign seq_first = op.seq ? int'(context_rows) : 0;

  always_ff @(posedge clk) begin
    if (op_valid && op_ready) begin
      op_seq <= op.seq;
      op_layer <= op.layer;
      op_first <= op.row;
      op_count <= op.count;
      dma_wr_record <= 0;
      dma_rd_request <= 0;
    end else begin
      if (dma_wr_valid && dma_wr_ready) begin
        dma_wr_record <= dma_wr_record + 1;
      end
      if (dma_rd_valid && dma_rd_ready) begin
        dma_rd_request <= dma_rd_request + 1;
      end
    end
  end

  function automatic logic [ADDR_W-1:0] record_addr(input int record);
    int position;
    position = int'(op_first) - (op_seq ? int'(context_rows) : 0) + record;
    return (op_seq ? kv_base1 : kv_base) +
        ADDR_W'(int'(op_layer) * int'(context_rows) + position) * record_size;
  endfunction

  assign record_size = ADDR_W'(((72 * int'(heads) + 15) >> 4) << 4);
  assign wr_record_addr = record_addr(dma_wr_record);
  assign rd_record_addr = record_addr(dma_rd_request >> 1);

  a_op_sequence :
  assert property (@(posedge clk) disable iff (!rst_n) (op_valid && op_ready) |->
      (int'(op.row) >= seq_first) &&
      (int'(op.row) + int'(op.count) <= seq_first + int'(context_rows)));

  a_rd_slot :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |->
      (int'(rd_pos) >= int'(op_first)) && (int'(rd_pos) < int'(op_first) + int'(op_count)));

  a_fill_slot :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |->
      (int'(wr_pos) >= int'(op_first)) && (int'(wr_pos) < int'(op_first) + int'(op_count)));

  a_dma_wr_record_addr :
  assert property (@(posedge clk) disable iff (!rst_n) dma_wr_valid |->
      (dma_wr_record < int'(op_count)) && (dma_wr_addr == wr_record_addr));

  a_dma_rd_record_addr :
  assert property (@(posedge clk) disable iff (!rst_n) dma_rd_valid |->
      (dma_rd_request < 2 * int'(op_count)) && (dma_rd_addr >= rd_record_addr) &&
      (dma_rd_addr + ADDR_W'({dma_rd_words, 2'b0}) <= rd_record_addr + record_size) &&
      (dma_rd_request[0] || (dma_rd_addr == rd_record_addr)));

  a_dma_wr_src :
  assert property (@(posedge clk) disable iff (!rst_n) dma_wr_valid |->
      (dma_wr_src == (op_seq ? SRC_SEQ1 : SRC_SEQ0)));

  a_dma_rd_src :
  assert property (@(posedge clk) disable iff (!rst_n) dma_rd_valid |->
      (dma_rd_src == (op_seq ? SRC_SEQ1 : SRC_SEQ0)));

  c_spill :
  cover property (@(posedge clk) disable iff (!rst_n || flush)
      op_valid && op_ready && (op.kind == OP_SPILL));

  c_fill :
  cover property (@(posedge clk) disable iff (!rst_n || flush)
      op_valid && op_ready && (op.kind == OP_FILL));

  c_spill_seq1 :
  cover property (@(posedge clk) disable iff (!rst_n || flush)
      op_valid && op_ready && (op.kind == OP_SPILL) && op.seq);

  c_fill_seq1 :
  cover property (@(posedge clk) disable iff (!rst_n || flush)
      op_valid && op_ready && (op.kind == OP_FILL) && op.seq);

endmodule

bind sn_spm_spill sn_spm_spill_chk #(
    .C_CAP(C_CAP),
    .H_CAP(H_CAP)
) u_sn_spm_spill_chk (
    .landing_valid(landing.valid),
    .*
);
