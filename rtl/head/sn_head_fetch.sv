// Embedding and scale streams for sn_head. E8 bytes land in a 4 KiB buffer
// of two single-port banks, 32 bytes to a word, and leave as 16-byte beats.
// Scales land in a small beat queue. Requests go out in chunks whenever
// there is room for the whole chunk, so the data never waits on us.
module sn_head_fetch
  import sn_pkg::*;
#(
    // A scale queue of one request chunk for the layout build only
    parameter  int SCALE_DEPTH = 16,
    localparam int E8_WORDS_W  = 21
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic start,
    input src_e src,
    input logic [ADDR_W-1:0] e8_addr,
    input logic [E8_WORDS_W-1:0] e8_words,
    input logic [ADDR_W-1:0] g_addr,
    input logic [VOCAB_W-1:0] g_words,
    sn_dma_rd_if.client dma_rd,
    output logic beat_valid,
    output logic [BEAT_W-1:0] beat_data,
    input logic beat_take,
    output logic scale_valid,
    output logic [GSCALE_W-1:0] scale_data,
    input logic scale_take
);

  localparam int PAIR_W = 2 * BEAT_W;
  localparam int LAND_PAIRS = 128;
  localparam int LAND_BEATS = 2 * LAND_PAIRS;
  localparam int BANK_DEPTH = LAND_PAIRS / 2;
  localparam int BANK_AW = $clog2(BANK_DEPTH);
  localparam int PAIR_AW = $clog2(LAND_PAIRS);
  localparam int ROOM_W = $clog2(LAND_BEATS + 1);
  localparam int E8_CHUNK_WORDS = 128;
  localparam int SCALE_ROOM_W = $clog2(SCALE_DEPTH + 1);
  localparam int G_CHUNK_WORDS = 32;
  localparam int KIND_DEPTH = 16;
  localparam int WORDS_PER_BEAT = BEAT_W / 32;

  // Requests
  logic [ADDR_W-1:0] e8_next;
  logic [E8_WORDS_W-1:0] e8_left;
  logic [ADDR_W-1:0] g_next;
  logic [VOCAB_W-1:0] g_left;
  logic [E8_WORDS_W-1:0] e8_chunk;
  logic [VOCAB_W-1:0] g_chunk;
  logic [ROOM_W-1:0] e8_chunk_beats;
  logic [SCALE_ROOM_W-1:0] g_chunk_beats;
  logic [ROOM_W-1:0] land_reserved;
  logic [SCALE_ROOM_W-1:0] scale_reserved;
  logic req_valid;
  logic req_free;
  logic kind_ready;
  logic kind_valid;
  logic kind_scale;
  logic [$clog2(KIND_DEPTH+1)-1:0] kind_count;
  logic ask_scale;
  logic ask_e8;
  logic pair_read;
  logic scale_pop;

  assign e8_chunk = (e8_left > E8_WORDS_W'(E8_CHUNK_WORDS)) ? E8_WORDS_W'(E8_CHUNK_WORDS) : e8_left;
  assign g_chunk = (g_left > VOCAB_W'(G_CHUNK_WORDS)) ? VOCAB_W'(G_CHUNK_WORDS) : g_left;
  assign e8_chunk_beats = ROOM_W'((e8_chunk + E8_WORDS_W'(WORDS_PER_BEAT - 1)) >> 2);
  assign g_chunk_beats = SCALE_ROOM_W'((g_chunk + VOCAB_W'(WORDS_PER_BEAT - 1)) >> 2);

  assign req_free = !req_valid || dma_rd.req_ready;
  assign ask_scale = req_free && kind_ready && (g_left != '0) &&
      (SCALE_ROOM_W'(SCALE_DEPTH) - scale_reserved >= g_chunk_beats);
  assign ask_e8 = req_free && kind_ready && !ask_scale && (e8_left != '0) &&
      (ROOM_W'(LAND_BEATS) - land_reserved >= e8_chunk_beats);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      req_valid <= 1'b0;
      e8_left <= '0;
      g_left <= '0;
    end else if (start) begin
      req_valid <= 1'b0;
      e8_left <= e8_words;
      g_left <= g_words;
    end else begin
      if (ask_scale || ask_e8) begin
        req_valid <= 1'b1;
      end else if (dma_rd.req_ready) begin
        req_valid <= 1'b0;
      end
      if (ask_scale) begin
        g_left <= g_left - g_chunk;
      end
      if (ask_e8) begin
        e8_left <= e8_left - e8_chunk;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      e8_next <= e8_addr;
      g_next  <= g_addr;
    end else if (ask_scale) begin
      dma_rd.req_addr <= g_next;
      dma_rd.req_words <= DMA_WORDS_W'(g_chunk);
      g_next <= g_next + ADDR_W'({g_chunk, 2'b00});
    end else if (ask_e8) begin
      dma_rd.req_addr <= e8_next;
      dma_rd.req_words <= DMA_WORDS_W'(e8_chunk);
      e8_next <= e8_next + ADDR_W'({e8_chunk, 2'b00});
    end
  end

  // Every request of a stream carries the tag given at its start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dma_rd.req_src <= SRC_SHARED;
    end else if (start) begin
      dma_rd.req_src <= src;
    end
  end

  assign dma_rd.req_valid = req_valid;

  // Kind of each request, popped on its last beat
  sn_fifo #(
      .WIDTH(1),
      .DEPTH(KIND_DEPTH)
  ) u_kinds (
      .clk(clk),
      .rst_n(rst_n),
      .flush(clear || start),
      .in_valid(ask_scale || ask_e8),
      .in_ready(kind_ready),
      .in_data(ask_scale),
      .out_valid(kind_valid),
      .out_ready(dma_rd.data_valid && dma_rd.data_last),
      .out_data(kind_scale),
      .count(kind_count)
  );

  // Room is held from the request until the data leaves the buffer
  always_ff @(posedge clk) begin
    if (!rst_n || clear || start) begin
      land_reserved  <= '0;
      scale_reserved <= '0;
    end else begin
      land_reserved <= land_reserved + (ask_e8 ? e8_chunk_beats : '0) -
          (pair_read ? ROOM_W'(2) : '0);
      scale_reserved <= scale_reserved + (ask_scale ? g_chunk_beats : '0) -
          SCALE_ROOM_W'(scale_pop);
    end
  end

  // Landing buffer writes, one pair of beats per word
  logic e8_beat;
  logic wr_half;
  logic [BEAT_W-1:0] wr_low;
  logic wr_pending;
  logic [PAIR_AW-1:0] wr_pair;
  logic [PAIR_W-1:0] wr_data;
  logic [PAIR_AW-1:0] rd_pair;
  logic [PAIR_AW:0] landed;
  logic rd_inflight;
  logic rd_bank_q;
  logic [1:0][PAIR_W-1:0] bank_rdata;
  logic pair_valid;
  logic pair_ready;
  logic [PAIR_W-1:0] pair_data;
  logic [1:0] pair_count;
  logic out_half;

  assign e8_beat = dma_rd.data_valid && kind_valid && !kind_scale;

  always_ff @(posedge clk) begin
    if (!rst_n || clear || start) begin
      wr_half <= 1'b0;
      wr_pending <= 1'b0;
      wr_pair <= '0;
    end else begin
      if (e8_beat) begin
        wr_half <= !wr_half;
      end
      wr_pending <= e8_beat && wr_half;
      if (wr_pending) begin
        wr_pair <= wr_pair + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (e8_beat && !wr_half) begin
      wr_low <= dma_rd.data;
    end
    if (e8_beat && wr_half) begin
      wr_data <= {dma_rd.data, wr_low};
    end
  end

  // A write never waits. A read gives way when both want the same bank.
  assign pair_read = (landed != '0) && (2'(pair_count) + 2'(rd_inflight) < 2'd2) &&
      !(wr_pending && (wr_pair[0] == rd_pair[0]));

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic write_here;
    logic read_here;

    assign write_here = wr_pending && (wr_pair[0] == 1'(bank));
    assign read_here  = pair_read && (rd_pair[0] == 1'(bank));

    sn_ram_sp #(
        .WIDTH(PAIR_W),
        .DEPTH(BANK_DEPTH)
    ) u_land (
        .clk(clk),
        .en(write_here || read_here),
        .we(write_here),
        .addr(write_here ? BANK_AW'(wr_pair >> 1) : BANK_AW'(rd_pair >> 1)),
        .wdata(wr_data),
        .rdata(bank_rdata[bank])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear || start) begin
      rd_pair <= '0;
      landed <= '0;
      rd_inflight <= 1'b0;
    end else begin
      if (pair_read) begin
        rd_pair <= rd_pair + 1'b1;
      end
      landed <= landed + (PAIR_AW + 1)'(wr_pending) - (PAIR_AW + 1)'(pair_read);
      rd_inflight <= pair_read;
    end
  end

  always_ff @(posedge clk) begin
    if (pair_read) begin
      rd_bank_q <= rd_pair[0];
    end
  end

  sn_fifo #(
      .WIDTH(PAIR_W),
      .DEPTH(2)
  ) u_pairs (
      .clk(clk),
      .rst_n(rst_n),
      .flush(clear || start),
      .in_valid(rd_inflight),
      .in_ready(pair_ready),
      .in_data(bank_rdata[rd_bank_q]),
      .out_valid(pair_valid),
      .out_ready(beat_take && out_half),
      .out_data(pair_data),
      .count(pair_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || clear || start) begin
      out_half <= 1'b0;
    end else if (beat_take) begin
      out_half <= !out_half;
    end
  end

  assign beat_valid = pair_valid;
  assign beat_data  = out_half ? pair_data[PAIR_W-1:BEAT_W] : pair_data[BEAT_W-1:0];

  // Scales
  logic scale_beat;
  logic scale_ready;
  logic scale_head_valid;
  logic [BEAT_W-1:0] scale_head;
  logic [SCALE_ROOM_W-1:0] scale_count;
  logic [1:0] scale_index;

  assign scale_beat = dma_rd.data_valid && kind_valid && kind_scale;
  assign scale_pop  = scale_take && (scale_index == 2'd3);

  sn_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(SCALE_DEPTH)
  ) u_scales (
      .clk(clk),
      .rst_n(rst_n),
      .flush(clear || start),
      .in_valid(scale_beat),
      .in_ready(scale_ready),
      .in_data(dma_rd.data),
      .out_valid(scale_head_valid),
      .out_ready(scale_pop),
      .out_data(scale_head),
      .count(scale_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || clear || start) begin
      scale_index <= '0;
    end else if (scale_take) begin
      scale_index <= scale_index + 1'b1;
    end
  end

  assign scale_valid = scale_head_valid;
  assign scale_data  = scale_head[32*scale_index+:GSCALE_W];

endmodule
