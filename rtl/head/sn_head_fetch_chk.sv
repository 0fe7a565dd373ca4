// Assertions for sn_head_fetch, bound into every instance
module sn_head_fetch_chk
  import sn_pkg::*;
#(
    parameter int LAND_BEATS  = 256,
    parameter int LAND_PAIRS  = 128,
    parameter int SCALE_DEPTH = 16,
    parameter int KIND_DEPTH  = 16
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic start,
    input logic req_valid,
    input logic req_ready,
    input logic [ADDR_W-1:0] req_addr,
    input logic [DMA_WORDS_W-1:0] req_words,
    input logic data_valid,
    input logic data_last,
    input logic kind_valid,
    input logic [$clog2(KIND_DEPTH+1)-1:0] kind_count,
    input logic [$clog2(LAND_BEATS+1)-1:0] land_reserved,
    input logic [$clog2(LAND_PAIRS):0] landed,
    input logic [$clog2(SCALE_DEPTH+1)-1:0] scale_reserved,
    input logic [$clog2(SCALE_DEPTH+1)-1:0] scale_count,
    input logic scale_beat,
    input logic scale_ready,
    input logic rd_inflight,
    input logic pair_ready,
    input logic wr_pending,
    input logic pair_read,
    input logic beat_valid,
    input logic beat_take,
    input logic scale_valid,
    input logic scale_take
);

  // Requests
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n || clear || start)
      (req_valid && !req_ready) |=> req_valid && $stable(
      req_addr
  ) && $stable(
      req_words
  ));

  a_req_words :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> (req_words != '0));

  a_data_expected :
  assert property (@(posedge clk) disable iff (!rst_n || clear) data_valid |-> kind_valid);

  a_kind_bound :
  assert property (@(posedge clk) disable iff (!rst_n) kind_count <= ($bits(
      kind_count
  ))'(KIND_DEPTH));

  // Landing buffer and scale queue never overflow
  a_land_room :
  assert property (@(posedge clk) disable iff (!rst_n) land_reserved <= ($bits(
      land_reserved
  ))'(LAND_BEATS));

  a_land_landed :
  assert property (@(posedge clk) disable iff (!rst_n) (landed <= ($bits(
      landed
  ))'(LAND_PAIRS)) && ({landed, 1'b0} <= ($bits(
      landed
  ) + 1)'(land_reserved)));

  a_land_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pair_read |-> (landed != '0));

  a_pair_room :
  assert property (@(posedge clk) disable iff (!rst_n || clear) rd_inflight |-> pair_ready);

  a_scale_room :
  assert property (@(posedge clk) disable iff (!rst_n || clear) scale_beat |-> scale_ready);

  a_scale_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) (scale_reserved <= ($bits(
      scale_reserved
  ))'(SCALE_DEPTH)) && (scale_count <= scale_reserved));

  // Consumers only take what is there
  a_beat_take :
  assert property (@(posedge clk) disable iff (!rst_n) beat_take |-> beat_valid);

  a_scale_take :
  assert property (@(posedge clk) disable iff (!rst_n) scale_take |-> scale_valid);

  a_write_alone :
  assert property (@(posedge clk) disable iff (!rst_n) wr_pending |=> !wr_pending);

endmodule

bind sn_head_fetch sn_head_fetch_chk #(
    .LAND_BEATS (LAND_BEATS),
    .LAND_PAIRS (LAND_PAIRS),
    .SCALE_DEPTH(SCALE_DEPTH),
    .KIND_DEPTH (KIND_DEPTH)
) u_sn_head_fetch_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .start(start),
    .req_valid(dma_rd.req_valid),
    .req_ready(dma_rd.req_ready),
    .req_addr(dma_rd.req_addr),
    .req_words(dma_rd.req_words),
    .data_valid(dma_rd.data_valid),
    .data_last(dma_rd.data_last),
    .kind_valid(kind_valid),
    .kind_count(kind_count),
    .land_reserved(land_reserved),
    .landed(landed),
    .scale_reserved(scale_reserved),
    .scale_count(scale_count),
    .scale_beat(scale_beat),
    .scale_ready(scale_ready),
    .rd_inflight(rd_inflight),
    .pair_ready(pair_ready),
    .wr_pending(wr_pending),
    .pair_read(pair_read),
    .beat_valid(beat_valid),
    .beat_take(beat_take),
    .scale_valid(scale_valid),
    .scale_take(scale_take)
);
