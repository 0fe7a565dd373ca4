// Assertions for sn_spm_spill: operation and bus handshakes, record framing
module sn_spm_spill_chk
  import sn_pkg::*;
#(
    parameter int C_CAP = C_MAX,
    parameter int H_CAP = H_MAX
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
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
    input logic landing_valid,
    input logic out_room,
    input logic spill_data,
    input logic dma_rd_valid,
    input logic dma_rd_ready,
    input logic [ADDR_W-1:0] dma_rd_addr,
    input logic [DMA_WORDS_W-1:0] dma_rd_words,
    input logic dma_wr_valid,
    input logic dma_wr_ready,
    input logic [ADDR_W-1:0] dma_wr_addr,
    input logic [DMA_BEATS_W-1:0] dma_wr_beats,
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

  c_spill :
  cover property (@(posedge clk) disable iff (!rst_n || flush)
      op_valid && op_ready && (op.kind == OP_SPILL));

  c_fill :
  cover property (@(posedge clk) disable iff (!rst_n || flush)
      op_valid && op_ready && (op.kind == OP_FILL));

endmodule

bind sn_spm_spill sn_spm_spill_chk #(
    .C_CAP(C_CAP),
    .H_CAP(H_CAP)
) u_sn_spm_spill_chk (
    .landing_valid(landing.valid),
    .*
);
