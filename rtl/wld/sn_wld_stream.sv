// Tile stream for sn_wld. Panel buffers are taken in claim order. For each
// slice of a full buffer we read the four banks sixteen times (four rows of
// 32 trits each time), blank rows and columns that do not exist, and queue
// the beat for the array. A buffer is released with the read of its last
// tile, so the next fetch can start while that tile is still in flight.
module sn_wld_stream
  import sn_pkg::*;
#(
    parameter int LINE_AW = 4,
    localparam int BANKS = 4,
    localparam int LINE_W = 256,
    localparam int BANK_AW = 4 + LINE_AW,
    localparam int BEAT_ROWS = TILE_ROWS / 16
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Claim from the fetch
    input logic claim_valid,
    input logic claim_buf,
    input matrix_e claim_matrix,
    input logic claim_pair,
    input logic [FDIM_W-1:0] claim_out_base,
    input logic [BCOUNT_W-1:0] claim_out_rows,
    input logic [SLICE_W-1:0] claim_slices,
    input logic claim_half,
    input logic claim_last,

    // Panel landed
    input logic full_valid,
    input logic full_buf,

    output logic [1:0] buf_busy,
    output logic idle,

    // Panel buffer read port, both buffers share the address
    output logic [1:0] rd_en,
    output logic [BANK_AW-1:0] rd_addr,
    input logic [1:0][BANKS-1:0][LINE_W-1:0] rd_data,

    // Tile beats
    output logic tile_valid,
    input logic tile_ready,
    output logic [BEAT_ROWS-1:0][TILE_COLS-1:0][1:0] tile_trits,
    output logic [3:0] tile_beat,
    output logic [SLICE_W-1:0] tile_slice,
    output logic tile_last,
    output logic tile_panel_last,
    output matrix_e tile_matrix,
    output logic [FDIM_W-1:0] tile_out_base,
    output logic [BCOUNT_W-1:0] tile_out_rows,

    // Last beat of a matmul accepted
    output logic done
);

  localparam int SLICE_BITS = 2 * TILE_COLS;
  localparam int OUT_W = BEAT_ROWS * SLICE_BITS + 4 + SLICE_W + 2 + 3 + FDIM_W + BCOUNT_W;
  localparam int QUEUE = 4;

  // Buffer state and panel descriptions
  logic [1:0] busy;
  logic [1:0] full;
  matrix_e [1:0] panel_matrix;
  logic [1:0] panel_pair;
  logic [1:0][FDIM_W-1:0] panel_out_base;
  logic [1:0][BCOUNT_W-1:0] panel_out_rows;
  logic [1:0][SLICE_W-1:0] panel_slices;
  logic [1:0] panel_half;
  logic [1:0] panel_last;

  logic sel;
  logic [SLICE_W-1:0] slice;
  logic [3:0] beat;
  logic issue;
  logic issue_end;
  logic release_buf;

  // Read pipeline
  logic r_valid;
  logic r_buf;
  logic [3:0] r_beat;
  logic [SLICE_W-1:0] r_slice;
  logic r_tile_last;
  logic r_end;

  logic queue_in_valid;
  logic queue_in_ready;
  logic [OUT_W-1:0] queue_in;
  logic [OUT_W-1:0] queue_out;
  logic [$clog2(QUEUE+1)-1:0] queue_count;

  assign buf_busy = busy;
  assign idle = (busy == '0) && !r_valid && (queue_count == '0);

  always_ff @(posedge clk) begin
    for (int x = 0; x < 2; x++) begin
      if (claim_valid && claim_buf == 1'(x)) begin
        panel_matrix[x] <= claim_matrix;
        panel_pair[x] <= claim_pair;
        panel_out_base[x] <= claim_out_base;
        panel_out_rows[x] <= claim_out_rows;
        panel_slices[x] <= claim_slices;
        panel_half[x] <= claim_half;
        panel_last[x] <= claim_last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      busy <= '0;
      full <= '0;
    end else begin
      for (int x = 0; x < 2; x++) begin
        if (claim_valid && claim_buf == 1'(x)) begin
          busy[x] <= 1'b1;
        end else if (release_buf && r_buf == 1'(x)) begin
          busy[x] <= 1'b0;
        end
        if (full_valid && full_buf == 1'(x)) begin
          full[x] <= 1'b1;
        end else if (release_buf && r_buf == 1'(x)) begin
          full[x] <= 1'b0;
        end
      end
    end
  end

  // Read issue, one beat per cycle while the queue has room
  assign issue = full[sel] && (32'(queue_count) + 32'(r_valid) < QUEUE);
  assign issue_end = (beat == 4'd15) && (slice == panel_slices[sel] - 1'b1);
  assign rd_en = issue ? (sel ? 2'b10 : 2'b01) : 2'b00;
  assign rd_addr = {beat, LINE_AW'(slice >> 2)};

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      sel <= 1'b0;
      slice <= '0;
      beat <= '0;
      r_valid <= 1'b0;
    end else begin
      r_valid <= issue;
      if (issue) begin
        beat <= beat + 1'b1;
        if (beat == 4'd15) begin
          slice <= issue_end ? '0 : slice + 1'b1;
        end
        if (issue_end) begin
          sel <= !sel;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      r_buf <= sel;
      r_beat <= beat;
      r_slice <= slice;
      r_tile_last <= (slice == panel_slices[sel] - 1'b1);
      r_end <= issue_end;
    end
  end

  assign release_buf = r_valid && r_end;

  // Row and column blanking
  logic [BEAT_ROWS-1:0][SLICE_BITS-1:0] trits;
  logic [BCOUNT_W-1:0] out_rows;
  logic pair;
  logic half;

  assign out_rows = panel_out_rows[r_buf];
  assign pair = panel_pair[r_buf];
  assign half = panel_half[r_buf] && r_tile_last;

  always_comb begin
    for (int q = 0; q < BEAT_ROWS; q++) begin
      logic [5:0] row;
      logic live;
      row = {r_beat, 2'(q)};
      if (pair) begin
        live = (BCOUNT_W'(row[4:0]) < out_rows);
      end else begin
        live = (BCOUNT_W'(row) < out_rows);
      end
      trits[q] = rd_data[r_buf][q][SLICE_BITS*r_slice[1:0]+:SLICE_BITS];
      if (half) begin
        trits[q][SLICE_BITS-1:SLICE_BITS/2] = '0;
      end
      if (!live) begin
        trits[q] = '0;
      end
    end
  end

  assign queue_in_valid = r_valid;
  assign queue_in = {
    trits,
    r_beat,
    r_slice,
    r_tile_last,
    panel_last[r_buf],
    panel_matrix[r_buf],
    panel_out_base[r_buf],
    out_rows
  };

  sn_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(QUEUE)
  ) u_tile_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(queue_in_valid),
      .in_ready(queue_in_ready),
      .in_data(queue_in),
      .out_valid(tile_valid),
      .out_ready(tile_ready),
      .out_data(queue_out),
      .count(queue_count)
  );

  logic queue_tile_last;
  logic queue_panel_last;

  assign {tile_trits,
          tile_beat,
          tile_slice,
          queue_tile_last,
          queue_panel_last,
          tile_matrix,
          tile_out_base,
          tile_out_rows} = queue_out;

  // The queue entries have no reset, so the last flags are masked by valid to
  // be known from reset on
  assign tile_last = tile_valid && queue_tile_last;
  assign tile_panel_last = tile_valid && queue_panel_last;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      done <= 1'b0;
    end else begin
      done <= tile_valid && tile_ready && tile_last && tile_panel_last && (tile_beat == 4'd15);
    end
  end

endmodule
