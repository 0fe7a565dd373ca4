// Code buffer: A8 codes of 64 slots over four 64-bit banks, with the slot
// maxima in flops. An 8-code write lands in one bank and a 32-code slice
// read takes one word from every bank.
module sn_spm_code #(
    parameter int H_CAP = sn_pkg::H_MAX,
    // Banks of a slice that are built, fewer only in the layout build
    parameter int SLICE_BANKS = (sn_pkg::TILE_COLS / sn_pkg::LANES),
    // Slots whose maxima are built, fewer only in the layout build
    parameter int AMAX_SLOTS = sn_pkg::BLOCK_MAX,
    localparam int SLICE_BITS = sn_pkg::TILE_COLS * sn_pkg::CODE_W,
    localparam int WORD_BITS = sn_pkg::LANES * sn_pkg::CODE_W
) (
    input logic clk,
    input logic rst_n,

    input  logic                       rd_req,
    input  logic [ sn_pkg::SLOT_W-1:0] rd_slot,
    input  logic [sn_pkg::SLICE_W-1:0] rd_slice,
    output logic [     SLICE_BITS-1:0] rd_code,
    output logic [ sn_pkg::AMAX_W-1:0] rd_amax,

    input logic                       wr_req,
    input logic [ sn_pkg::SLOT_W-1:0] wr_slot,
    input logic [sn_pkg::VWORD_W-1:0] wr_word,
    input logic [      WORD_BITS-1:0] wr_code,
    input logic                       wr_amax_valid,
    input logic [ sn_pkg::AMAX_W-1:0] wr_amax,

    output logic room
);
  import sn_pkg::*;

  localparam int SLOTS = BLOCK_MAX;
  localparam int BANKS = SLICE_BITS / WORD_BITS;
  localparam int BANK_DEPTH = SLOTS * H_CAP;
  localparam int AW = $clog2(BANK_DEPTH);
  localparam int BANK_SEL_W = $clog2(BANKS);

  // Request stage
  logic rd_valid_q;
  logic [SLOT_W-1:0] rd_slot_q;
  logic [SLICE_W-1:0] rd_slice_q;
  logic wr_valid_q;
  logic [SLOT_W-1:0] wr_slot_q;
  logic [VWORD_W-1:0] wr_word_q;
  logic [WORD_BITS-1:0] wr_code_q;
  logic wr_amax_valid_q;
  logic [AMAX_W-1:0] wr_amax_q;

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
      rd_slot_q  <= rd_slot;
      rd_slice_q <= rd_slice;
    end
    if (wr_req) begin
      wr_slot_q <= wr_slot;
      wr_word_q <= wr_word;
      wr_code_q <= wr_code;
      wr_amax_valid_q <= wr_amax_valid;
      wr_amax_q <= wr_amax;
    end
  end

  // Bank addresses
  logic [AW-1:0] rd_addr;
  logic [AW-1:0] wr_addr;
  logic [BANK_SEL_W-1:0] wr_bank;

  assign rd_addr = AW'(rd_slot_q * H_CAP + rd_slice_q);
  assign wr_addr = AW'(wr_slot_q * H_CAP + wr_word_q[VWORD_W-1:BANK_SEL_W]);
  assign wr_bank = wr_word_q[BANK_SEL_W-1:0];

  // Code banks
  logic [SLICE_BANKS-1:0] bank_room;

  for (genvar bank = SLICE_BANKS; bank < BANKS; bank++) begin : g_no_bank
    assign rd_code[bank*WORD_BITS+:WORD_BITS] = '0;
  end

  for (genvar bank = 0; bank < SLICE_BANKS; bank++) begin : g_bank
    sn_spm_bank #(
        .WIDTH(WORD_BITS),
        .DEPTH(BANK_DEPTH),
        .FULL_DEPTH(SLOTS * H_MAX)
    ) u_bank (
        .clk(clk),
        .rst_n(rst_n),
        .rd_en(rd_valid_q),
        .rd_addr(rd_addr),
        .rd_data(rd_code[bank*WORD_BITS+:WORD_BITS]),
        .wr_en(wr_valid_q && (wr_bank == BANK_SEL_W'(bank))),
        .wr_addr(wr_addr),
        .wr_data(wr_code_q),
        .room(bank_room[bank])
    );
  end

  assign room = &bank_room;

  // Slot maxima
  if (AMAX_SLOTS < SLOTS) begin : g_few_amax
    // A slot past the built ones ignores its writes and reads as zero
    localparam int AMAX_AW = (AMAX_SLOTS > 1) ? $clog2(AMAX_SLOTS) : 1;
    logic rd_built_q;
    logic [AMAX_W-1:0] amax_rdata;

    always_ff @(posedge clk) begin
      if (rd_valid_q) begin
        rd_built_q <= (int'(rd_slot_q) < AMAX_SLOTS);
      end
    end

    sn_ram_tp #(
        .WIDTH(AMAX_W),
        .DEPTH(AMAX_SLOTS)
    ) u_amax (
        .clk(clk),
        .re(rd_valid_q),
        .raddr(AMAX_AW'(rd_slot_q)),
        .rdata(amax_rdata),
        .we(wr_valid_q && wr_amax_valid_q && (int'(wr_slot_q) < AMAX_SLOTS)),
        .waddr(AMAX_AW'(wr_slot_q)),
        .wdata(wr_amax_q)
    );

    assign rd_amax = rd_built_q ? amax_rdata : '0;
  end else begin : g_amax
    sn_ram_tp #(
        .WIDTH(AMAX_W),
        .DEPTH(SLOTS)
    ) u_amax (
        .clk(clk),
        .re(rd_valid_q),
        .raddr(rd_slot_q),
        .rdata(rd_amax),
        .we(wr_valid_q && wr_amax_valid_q),
        .waddr(wr_slot_q),
        .wdata(wr_amax_q)
    );
  end

endmodule
