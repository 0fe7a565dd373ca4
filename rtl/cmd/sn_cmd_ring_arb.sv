// Ring bus arbiter: the two walkers share the ring read and write clients of
// sn_dma, one transfer at a time. A walker that wants the bus gets the grant
// at once when the other holds none, ring 0 first, and keeps it until its
// transfer is over (the last descriptor beat or the status write response),
// so beats and responses always belong to the holder.
module sn_cmd_ring_arb
  import sn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Walkers
    input logic [RINGS-1:0] want,
    output logic [RINGS-1:0] gnt,
    input logic [RINGS-1:0] rd_valid,
    input logic [RINGS-1:0][ADDR_W-1:0] rd_addr,
    input logic [RINGS-1:0][DMA_WORDS_W-1:0] rd_words,
    input logic [RINGS-1:0] wr_valid,
    input logic [RINGS-1:0][ADDR_W-1:0] wr_addr,
    input logic [RINGS-1:0][DMA_BEATS_W-1:0] wr_beats,
    input logic [RINGS-1:0] wr_data_valid,
    input logic [RINGS-1:0][BEAT_W-1:0] wr_data,
    input logic [RINGS-1:0][BEAT_BYTES-1:0] wr_strb,
    input logic [RINGS-1:0] wr_last,

    // Ring clients of sn_dma
    sn_dma_rd_if.client dma_rd,
    sn_dma_wr_if.client dma_wr
);

  logic lock;
  logic lock_id;
  logic sel;

  always_comb begin
    gnt = '0;
    if (lock && want[lock_id]) begin
      gnt[lock_id] = 1'b1;
    end else if (want[0]) begin
      gnt[0] = 1'b1;
    end else if (want[1]) begin
      gnt[1] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lock <= 1'b0;
      lock_id <= 1'b0;
    end else begin
      lock <= gnt != '0;
      lock_id <= gnt[1];
    end
  end

  // Every valid of a walker is gated by its grant
  assign sel = gnt[1];
  assign dma_rd.req_valid = rd_valid != '0;
  assign dma_rd.req_addr = rd_addr[sel];
  assign dma_rd.req_src = SRC_SHARED;
  assign dma_rd.req_words = rd_words[sel];
  assign dma_wr.req_valid = wr_valid != '0;
  assign dma_wr.req_addr = wr_addr[sel];
  assign dma_wr.req_src = SRC_SHARED;
  assign dma_wr.req_beats = wr_beats[sel];
  assign dma_wr.data_valid = wr_data_valid[sel] && gnt[sel];
  assign dma_wr.data = wr_data[sel];
  assign dma_wr.strb = wr_strb[sel];
  assign dma_wr.data_last = wr_last[sel];

endmodule
