// Vector region of 20-bit values (X prefix, H buffer or A buffer). Words
// alternate between two banks by word parity, so a residual stream that
// reads one word and writes another every cycle keeps both banks busy
// without stalls. Requests are registered once, read data follows one
// cycle after that.
module sn_spm_vec #(
    parameter int ROWS = 32,
    parameter int WORDS = 64,
    parameter int FULL_ROWS = ROWS,
    parameter int FULL_WORDS = WORDS,
    // Lanes that are stored, fewer only in the layout build
    parameter int STORED_LANES = sn_pkg::LANES,
    localparam int DATA_W = sn_pkg::LANES * sn_pkg::ACT_W,
    localparam int STORED_W = STORED_LANES * sn_pkg::ACT_W,
    localparam int BANK_DEPTH = ROWS * WORDS / 2,
    localparam int AW = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1
) (
    input logic clk,
    input logic rst_n,

    input  logic                       rd_req,
    input  logic [  sn_pkg::POS_W-1:0] rd_row,
    input  logic [sn_pkg::VWORD_W-1:0] rd_word,
    output logic [         DATA_W-1:0] rd_data,

    input logic                       wr_req,
    input logic [  sn_pkg::POS_W-1:0] wr_row,
    input logic [sn_pkg::VWORD_W-1:0] wr_word,
    input logic [         DATA_W-1:0] wr_data,

    output logic room
);
  import sn_pkg::*;

  localparam int BANKS = 2;
  localparam int ROW_WORDS = WORDS / BANKS;

  if ((WORDS % BANKS) != 0) begin : g_bad_words
    $error("sn_spm_vec needs an even number of words per row");
  end

  // Request stage
  logic rd_valid_q;
  logic [POS_W-1:0] rd_row_q;
  logic [VWORD_W-1:0] rd_word_q;
  logic wr_valid_q;
  logic [POS_W-1:0] wr_row_q;
  logic [VWORD_W-1:0] wr_word_q;
  logic [STORED_W-1:0] wr_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
      wr_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= rd_req;
      wr_valid_q <= wr_req;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_req) begin
      rd_row_q  <= rd_row;
      rd_word_q <= rd_word;
    end
    if (wr_req) begin
      wr_row_q  <= wr_row;
      wr_word_q <= wr_word;
      wr_data_q <= wr_data[STORED_W-1:0];
    end
  end

  // Bank addresses
  logic [AW-1:0] rd_addr;
  logic [AW-1:0] wr_addr;

  assign rd_addr = AW'(rd_row_q * ROW_WORDS + rd_word_q[VWORD_W-1:1]);
  assign wr_addr = AW'(wr_row_q * ROW_WORDS + wr_word_q[VWORD_W-1:1]);

  // Banks
  logic [BANKS-1:0][STORED_W-1:0] bank_data;
  logic [BANKS-1:0] bank_room;
  logic rd_bank_q;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    sn_spm_bank #(
        .WIDTH(STORED_W),
        .DEPTH(BANK_DEPTH),
        .FULL_WIDTH(DATA_W),
        .FULL_DEPTH(FULL_ROWS * FULL_WORDS / BANKS)
    ) u_bank (
        .clk(clk),
        .rst_n(rst_n),
        .rd_en(rd_valid_q && (rd_word_q[0] == 1'(bank))),
        .rd_addr(rd_addr),
        .rd_data(bank_data[bank]),
        .wr_en(wr_valid_q && (wr_word_q[0] == 1'(bank))),
        .wr_addr(wr_addr),
        .wr_data(wr_data_q),
        .room(bank_room[bank])
    );
  end

  always_ff @(posedge clk) begin
    if (rd_valid_q) begin
      rd_bank_q <= rd_word_q[0];
    end
  end

  assign rd_data = DATA_W'(bank_data[rd_bank_q]);
  assign room = &bank_room;

endmodule
