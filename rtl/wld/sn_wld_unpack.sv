// Trit unpacking for sn_wld. Each read beat carries four 16-trit words of the
// panel in row-major order. We place every word by its row and column word,
// gather the words of a row into 256-bit lines (bank = row mod 4, eight
// words per line) and write a line once it is complete, so the panel RAMs
// need no write mask. Every word is also checked for code 3.
module sn_wld_unpack
  import sn_pkg::*;
#(
    parameter int LINE_AW = 4,
    parameter int BUILT_SLOTS = 8,
    localparam int SEG_WORDS_W = 13,
    localparam int ROW_WORDS_W = 7,
    localparam int BANKS = 4,
    localparam int LINE_W = 256,
    localparam int BANK_AW = 4 + LINE_AW
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Segment queue head
    input logic seg_valid,
    output logic seg_pop,
    input logic seg_buf,
    input logic seg_upper,
    input logic [SEG_WORDS_W-1:0] seg_words,
    input logic [ROW_WORDS_W-1:0] seg_row_words,
    input logic seg_last,
    input matrix_e seg_matrix,
    input logic [FDIM_W-1:0] seg_row_base,
    input logic [LAYER_W-1:0] seg_layer,

    // Read data
    input logic data_valid,
    input logic [BEAT_W-1:0] data,
    input logic data_err,

    // Line writes, one port per bank
    output logic [BANKS-1:0] wr_en,
    output logic [BANKS-1:0] wr_buf,
    output logic [BANKS-1:0][BANK_AW-1:0] wr_addr,
    output logic [BANKS-1:0][LINE_W-1:0] wr_data,

    // Panel complete in its buffer
    output logic full_valid,
    output logic full_buf,

    // First code 3 of a beat
    output logic bad_valid,
    output logic [31:0] bad_detail
);

  localparam int WORDS = 4;
  localparam int WORD_W = 32;
  localparam int SLOTS = LINE_W / WORD_W;
  localparam int ROW_W = 6;
  localparam logic [LINE_W-1:0] BUILT_BITS = LINE_W'({(WORD_W * BUILT_SLOTS) {1'b1}});

  // Word placement
  logic [ROW_W-1:0] cur_row;
  logic [ROW_WORDS_W-1:0] cur_col;
  logic [SEG_WORDS_W-1:0] taken;
  logic [SEG_WORDS_W-1:0] left;
  logic [WORDS:0][ROW_W-1:0] lane_row;
  logic [WORDS:0][ROW_WORDS_W-1:0] lane_col;
  logic beat;
  logic seg_end;

  assign beat = data_valid && seg_valid;
  assign left = seg_words - taken;
  assign seg_end = (left <= SEG_WORDS_W'(WORDS));
  assign seg_pop = beat && seg_end;

  always_comb begin
    logic [ROW_W-1:0] row;
    logic [ROW_WORDS_W-1:0] col;
    row = cur_row;
    col = cur_col;
    for (int i = 0; i <= WORDS; i++) begin
      lane_row[i] = row;
      lane_col[i] = col;
      if (col == seg_row_words - 1'b1) begin
        col = '0;
        row = row + 1'b1;
      end else begin
        col = col + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      cur_row <= '0;
      cur_col <= '0;
      taken   <= '0;
    end else if (beat) begin
      if (seg_end) begin
        cur_row <= '0;
        cur_col <= '0;
        taken   <= '0;
      end else begin
        cur_row <= lane_row[WORDS];
        cur_col <= lane_col[WORDS];
        taken   <= taken + SEG_WORDS_W'(WORDS);
      end
    end
  end

  // Placed beat
  logic placed_valid;
  logic [WORDS-1:0][WORD_W-1:0] placed_word;
  logic [WORDS-1:0] placed_live;
  logic [WORDS-1:0][ROW_W-1:0] placed_row;
  logic [WORDS-1:0][ROW_W-1:0] placed_seg_row;
  logic [WORDS-1:0][ROW_WORDS_W-1:0] placed_col;
  logic [WORDS-1:0] placed_row_end;
  logic placed_err;
  logic placed_buf;
  logic placed_full;
  matrix_e placed_matrix;
  logic [FDIM_W-1:0] placed_row_base;
  logic [LAYER_W-1:0] placed_layer;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      placed_valid <= 1'b0;
    end else begin
      placed_valid <= beat;
    end
  end

  always_ff @(posedge clk) begin
    if (beat) begin
      placed_word <= data;
      placed_err <= data_err;
      placed_buf <= seg_buf;
      placed_full <= seg_end && seg_last;
      placed_matrix <= seg_matrix;
      placed_row_base <= seg_row_base;
      placed_layer <= seg_layer;
      for (int i = 0; i < WORDS; i++) begin
        placed_live[i] <= (left > SEG_WORDS_W'(i));
        placed_row[i] <= {seg_upper || lane_row[i][ROW_W-1], lane_row[i][ROW_W-2:0]};
        placed_seg_row[i] <= lane_row[i];
        placed_col[i] <= lane_col[i];
        placed_row_end[i] <= (lane_col[i] == seg_row_words - 1'b1);
      end
    end
  end

  // Line assembly and writes. Two lines of one bank can close in one beat
  // only when a row ends one to three words into a new line. The second
  // write then waits a cycle in pend, which is safe because the next word
  // for that bank is at least three rows away.
  logic [BANKS-1:0][SLOTS-1:0][WORD_W-1:0] line;
  logic [BANKS-1:0] pend;
  logic [BANKS-1:0] pend_buf;
  logic [BANKS-1:0][BANK_AW-1:0] pend_addr;
  logic [BANKS-1:0][WORDS-1:0] hit;
  logic [BANKS-1:0][WORDS-1:0] close;
  logic [BANKS-1:0] close_any;
  logic [BANKS-1:0] close_two;
  logic [BANKS-1:0][1:0] first_lane;
  logic [BANKS-1:0][1:0] second_lane;
  logic [BANKS-1:0][SLOTS-1:0][WORD_W-1:0] first_data;
  logic [BANKS-1:0][SLOTS-1:0][WORD_W-1:0] line_next;

  function automatic logic [BANK_AW-1:0] line_addr(input logic [ROW_W-3:0] group,
                                                   input logic [ROW_WORDS_W-1:0] col);
    return {group, LINE_AW'(col >> 3)};
  endfunction

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      close_any[b]   = 1'b0;
      close_two[b]   = 1'b0;
      first_lane[b]  = '0;
      second_lane[b] = '0;
      for (int i = 0; i < WORDS; i++) begin
        hit[b][i]   = placed_valid && placed_live[i] && (placed_row[i][1:0] == 2'(b));
        close[b][i] = hit[b][i] && ((placed_col[i][2:0] == 3'd7) || placed_row_end[i]);
      end
      for (int i = WORDS - 1; i >= 0; i--) begin
        if (close[b][i]) begin
          second_lane[b] = first_lane[b];
          first_lane[b]  = 2'(i);
          close_two[b]   = close_any[b];
          close_any[b]   = 1'b1;
        end
      end
      first_data[b] = line[b];
      line_next[b]  = line[b];
      for (int i = 0; i < WORDS; i++) begin
        if (hit[b][i]) begin
          line_next[b][placed_col[i][2:0]] = placed_word[i];
          if (2'(i) <= first_lane[b]) begin
            first_data[b][placed_col[i][2:0]] = placed_word[i];
          end
        end
      end

      // Slots past BUILT_SLOTS stay zero
      first_data[b] = first_data[b] & BUILT_BITS;
      line_next[b]  = line_next[b] & BUILT_BITS;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      pend <= '0;
    end else begin
      pend <= close_two;
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < BANKS; b++) begin
      line[b] <= line_next[b];
      if (close_two[b]) begin
        pend_buf[b] <= placed_buf;
        pend_addr[b] <= line_addr(
            placed_row[second_lane[b]][ROW_W-1:2], placed_col[second_lane[b]]
        );
      end
    end
  end

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      wr_en[b] = pend[b] || close_any[b];
      wr_buf[b] = pend[b] ? pend_buf[b] : placed_buf;
      wr_addr[b] = pend[b] ? pend_addr[b] :
          line_addr(placed_row[first_lane[b]][ROW_W-1:2], placed_col[first_lane[b]]);
      wr_data[b] = pend[b] ? line[b] : first_data[b];
    end
  end

  // Buffer complete one cycle after its last beat, behind any pending line
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      full_valid <= 1'b0;
    end else begin
      full_valid <= placed_valid && placed_full;
    end
  end

  always_ff @(posedge clk) begin
    full_buf <= placed_buf;
  end

  // Code 3 check
  logic [WORDS-1:0] bad;
  logic [1:0] bad_lane;

  always_comb begin
    bad_lane = '0;
    for (int i = 0; i < WORDS; i++) begin
      bad[i] = 1'b0;
      for (int t = 0; t < WORD_W / 2; t++) begin
        bad[i] = bad[i] || (placed_word[i][2*t] && placed_word[i][2*t+1]);
      end
      bad[i] = bad[i] && placed_valid && placed_live[i] && !placed_err;
    end
    for (int i = WORDS - 1; i >= 0; i--) begin
      if (bad[i]) begin
        bad_lane = 2'(i);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      bad_valid <= 1'b0;
    end else begin
      bad_valid <= |bad;
    end
  end

  always_ff @(posedge clk) begin
    bad_detail <= {
      4'd0,
      placed_layer,
      5'd0,
      placed_matrix,
      16'(placed_row_base + FDIM_W'(placed_seg_row[bad_lane]))
    };
  end

endmodule
