// K/V bank with the F store laid over its code arrays. Codes live in 32
// banks of 32-bit words, read as one 1024-bit line of a position's head
// group, and the four head maxima of a group sit in four more banks at the
// same address. During the FFN phase the code banks hold the F store,
// where each 8-value word is packed into five consecutive 32-bit words and
// its A8 codes are written back over the start of the same slot. Spill and
// fill move one 16-code beat of a position per request, and a fill writes the
// four maxima of a head group at once.
module sn_spm_kv #(
    parameter int C_CAP = sn_pkg::C_MAX,
    parameter int H_CAP = sn_pkg::H_MAX,
    parameter int F_CAP = sn_pkg::F_MAX,
    parameter int F_ROWS = sn_pkg::ffn_block_rows(C_CAP, sn_pkg::HEAD_DIM * H_CAP, F_CAP),
    // Codes of a K/V line that are built, fewer only in the layout build
    parameter int LINE_LANES = sn_pkg::ATT_LANES,
    localparam int LINE_BITS = sn_pkg::ATT_LANES * sn_pkg::CODE_W,
    localparam int VEC_BITS = sn_pkg::LANES * sn_pkg::ACT_W,
    localparam int CODE_BITS = sn_pkg::LANES * sn_pkg::CODE_W,
    localparam int AMAX_BITS = sn_pkg::ATT_HEADS * sn_pkg::AMAX_W
) (
    input logic clk,
    input logic rst_n,

    // Reads: kv line, spill beat, F code slice, or F values word
    input  logic                       rd_req,
    input  logic                       rd_kv,
    input  logic                       rd_beat,
    input  logic                       rd_code,
    input  logic                       rd_is_v,
    input  logic [  sn_pkg::POS_W-1:0] rd_row,
    input  logic [sn_pkg::VWORD_W-1:0] rd_index,
    output logic [      LINE_BITS-1:0] rd_data,
    output logic [      AMAX_BITS-1:0] rd_amax,

    // Writes: kv beat, fill beat, fill maxima, F code word, or F values word
    input logic                       wr_req,
    input logic                       wr_kv,
    input logic                       wr_beat,
    input logic                       wr_max,
    input logic                       wr_code,
    input logic                       wr_is_v,
    input logic [  sn_pkg::POS_W-1:0] wr_row,
    input logic [sn_pkg::VWORD_W-1:0] wr_index,
    input logic [       VEC_BITS-1:0] wr_data,
    input logic                       wr_amax_valid,
    input logic [ sn_pkg::AMAX_W-1:0] wr_amax,

    output logic room
);
  import sn_pkg::*;

  localparam int D_CAP = HEAD_DIM * H_CAP;
  localparam int BANK_W = 32;
  localparam int LINE_WORDS = LINE_BITS / BANK_W;
  localparam int BANKS = LINE_LANES * CODE_W / BANK_W;
  localparam int MAX_BANKS = LINE_LANES / HEAD_DIM;
  localparam int LO_W = $clog2(BANKS);
  localparam int CODES_PER_WORD = BANK_W / CODE_W;
  localparam int POS_WORDS = D_CAP / CODES_PER_WORD;
  localparam int TOTAL_WORDS = 2 * C_CAP * POS_WORDS;
  localparam int BANK_DEPTH = TOTAL_WORDS / BANKS;
  localparam int FULL_DEPTH = 2 * C_MAX * (D_MAX / CODES_PER_WORD) / BANKS;
  localparam int AW = $clog2(BANK_DEPTH);
  localparam int LIN_W = $clog2(TOTAL_WORDS) + 2;
  localparam int VEC_WORDS = VEC_BITS / BANK_W;
  localparam int CODE_WORDS = CODE_BITS / BANK_W;
  localparam int BEAT_WORDS = sn_pkg::BEAT_W / BANK_W;
  localparam int SLICE_WORDS = TILE_COLS / CODES_PER_WORD;
  localparam int SLOT_WORDS = VEC_WORDS * F_CAP / LANES;
  localparam int SPAN_W = LO_W + 1;
  localparam int ROTATED = SLICE_WORDS;
  localparam int F_SEL_W = (F_ROWS > 1) ? $clog2(F_ROWS) : 1;

  // Mapping checks
  if ((BANKS < TILE_COLS / CODES_PER_WORD) || (BANKS > LINE_WORDS) || (MAX_BANKS < 1)) begin : g_bad_lanes
    $error("a K/V line needs between 32 and %0d codes built", ATT_LANES);
  end
  if ((H_CAP % ATT_HEADS) != 0) begin : g_bad_heads
    $error("K/V lines need H_CAP to be a multiple of four heads");
  end
  if ((F_CAP % (2 * LANES)) != 0) begin : g_bad_f
    $error("the F store needs F_CAP to be a multiple of 16");
  end
  if (F_ROWS * SLOT_WORDS > TOTAL_WORDS) begin : g_f_overflow
    $error(
        "F store of %0d slots x %0d words overflows the %0d-word K/V code arrays",
        F_ROWS,
        SLOT_WORDS,
        TOTAL_WORDS
    );
  end
  if (((F_CAP + TILE_COLS - 1) / TILE_COLS) * SLICE_WORDS > SLOT_WORDS) begin : g_f_slice
    $error("the last F code slice runs past its slot");
  end

  // Request stage
  logic rd_valid_q;
  logic rd_kv_q;
  logic rd_beat_q;
  logic rd_code_q;
  logic rd_is_v_q;
  logic [POS_W-1:0] rd_row_q;
  logic [VWORD_W-1:0] rd_index_q;
  logic wr_valid_q;
  logic wr_kv_q;
  logic wr_beat_q;
  logic wr_max_q;
  logic wr_code_q;
  logic wr_is_v_q;
  logic [POS_W-1:0] wr_row_q;
  logic [VWORD_W-1:0] wr_index_q;
  logic [VEC_BITS-1:0] wr_data_q;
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
      rd_kv_q <= rd_kv;
      rd_beat_q <= rd_beat;
      rd_code_q <= rd_code;
      rd_is_v_q <= rd_is_v;
      rd_row_q <= rd_row;
      rd_index_q <= rd_index;
    end
    if (wr_req) begin
      wr_kv_q <= wr_kv;
      wr_beat_q <= wr_beat;
      wr_max_q <= wr_max;
      wr_code_q <= wr_code;
      wr_is_v_q <= wr_is_v;
      wr_row_q <= wr_row;
      wr_index_q <= wr_index;
      wr_data_q <= wr_data;
      wr_amax_valid_q <= wr_amax_valid;
      wr_amax_q <= wr_amax;
    end
  end

  // First linear word and word count of each request
  logic [ LIN_W-1:0] rd_first;
  logic [ LIN_W-1:0] wr_first;
  logic [SPAN_W-1:0] rd_span;
  logic [SPAN_W-1:0] wr_span;

  function automatic logic [LIN_W-1:0] kv_base(input logic is_v, input logic [POS_W-1:0] pos);
    return LIN_W'(((is_v ? C_CAP : 0) + int'(pos)) * POS_WORDS);
  endfunction

  function automatic logic [LIN_W-1:0] slot_base(input logic [POS_W-1:0] slot);
    return LIN_W'(int'(slot) * SLOT_WORDS);
  endfunction

  always_comb begin
    if (rd_kv_q) begin
      rd_first = kv_base(rd_is_v_q, rd_row_q) + LIN_W'(rd_index_q) * LIN_W'(LINE_WORDS);
      rd_span  = SPAN_W'(BANKS);
    end else if (rd_beat_q) begin
      rd_first = kv_base(rd_is_v_q, rd_row_q) + LIN_W'(rd_index_q) * LIN_W'(BEAT_WORDS);
      rd_span  = SPAN_W'(BEAT_WORDS);
    end else if (rd_code_q) begin
      rd_first = slot_base(rd_row_q) + LIN_W'(rd_index_q) * LIN_W'(SLICE_WORDS);
      rd_span  = SPAN_W'(SLICE_WORDS);
    end else begin
      rd_first = slot_base(rd_row_q) + LIN_W'(rd_index_q) * LIN_W'(VEC_WORDS);
      rd_span  = SPAN_W'(VEC_WORDS);
    end
  end

  always_comb begin
    if (wr_kv_q) begin
      wr_first = kv_base(wr_is_v_q, wr_row_q) + LIN_W'(wr_index_q) * LIN_W'(CODE_WORDS);
      wr_span  = SPAN_W'(CODE_WORDS);
    end else if (wr_beat_q) begin
      wr_first = kv_base(wr_is_v_q, wr_row_q) + LIN_W'(wr_index_q) * LIN_W'(BEAT_WORDS);
      wr_span  = SPAN_W'(BEAT_WORDS);
    end else if (wr_max_q) begin
      wr_first = kv_base(wr_is_v_q, wr_row_q) + LIN_W'(wr_index_q) * LIN_W'(LINE_WORDS);
      wr_span  = '0;
    end else if (wr_code_q) begin
      wr_first = slot_base(wr_row_q) + LIN_W'(wr_index_q) * LIN_W'(CODE_WORDS);
      wr_span  = SPAN_W'(CODE_WORDS);
    end else begin
      wr_first = slot_base(wr_row_q) + LIN_W'(wr_index_q) * LIN_W'(VEC_WORDS);
      wr_span  = SPAN_W'(VEC_WORDS);
    end
  end

  logic [LO_W-1:0] rd_lo;
  logic [  AW-1:0] rd_hi;
  logic [LO_W-1:0] wr_lo;
  logic [  AW-1:0] wr_hi;

  assign rd_lo = rd_first[LO_W-1:0];
  assign rd_hi = AW'(rd_first >> LO_W);
  assign wr_lo = wr_first[LO_W-1:0];
  assign wr_hi = AW'(wr_first >> LO_W);

  // Code banks. A request covers words first to first + span - 1, so bank
  // b holds word (b - lo) mod 32 of it, one address higher where it wrapped.
  logic [BANKS-1:0][BANK_W-1:0] bank_data;
  logic [BANKS-1:0] bank_room;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic [LO_W-1:0] rd_offset;
    logic [LO_W-1:0] wr_offset;
    logic rd_hit;
    logic wr_hit;
    logic [SPAN_W-1:0] rd_wrap;
    logic [SPAN_W-1:0] wr_wrap;
    logic [AW-1:0] rd_addr;
    logic [AW-1:0] wr_addr;
    logic [BANK_W-1:0] wr_word;

    assign rd_offset = LO_W'(bank) - rd_lo;
    assign wr_offset = LO_W'(bank) - wr_lo;
    assign rd_hit = ({1'b0, rd_offset} < rd_span);
    assign wr_hit = ({1'b0, wr_offset} < wr_span);
    assign rd_wrap = SPAN_W'(bank) - {1'b0, rd_lo};
    assign wr_wrap = SPAN_W'(bank) - {1'b0, wr_lo};
    assign rd_addr = rd_hi + AW'(rd_wrap[LO_W]);
    assign wr_addr = wr_hi + AW'(wr_wrap[LO_W]);

    always_comb begin
      wr_word = '0;
      for (int i = 0; i < VEC_WORDS; i++) begin
        if (wr_offset == LO_W'(i)) begin
          wr_word = wr_data_q[i*BANK_W+:BANK_W];
        end
      end
    end

    sn_spm_bank #(
        .WIDTH(BANK_W),
        .DEPTH(BANK_DEPTH),
        .FULL_DEPTH(FULL_DEPTH)
    ) u_bank (
        .clk(clk),
        .rst_n(rst_n),
        .rd_en(rd_valid_q && rd_hit),
        .rd_addr(rd_addr),
        .rd_data(bank_data[bank]),
        .wr_en(wr_valid_q && wr_hit),
        .wr_addr(wr_addr),
        .wr_data(wr_word),
        .room(bank_room[bank])
    );
  end

  // Head maxima, one bank per head of a group
  logic [ATT_HEADS-1:0][AMAX_W-1:0] max_data;
  logic [MAX_BANKS-1:0] max_room;
  logic [1:0] wr_head;

  assign wr_head = wr_index_q[3:2];

  for (genvar head = 0; head < MAX_BANKS; head++) begin : g_max
    logic max_write;
    logic [AMAX_W-1:0] max_word;

    assign max_write = wr_valid_q &&
        ((wr_kv_q && wr_amax_valid_q && (wr_head == 2'(head))) || wr_max_q);
    assign max_word = wr_max_q ? wr_data_q[head*AMAX_W+:AMAX_W] : wr_amax_q;

    sn_spm_bank #(
        .WIDTH(AMAX_W),
        .DEPTH(BANK_DEPTH),
        .FULL_DEPTH(FULL_DEPTH)
    ) u_bank (
        .clk(clk),
        .rst_n(rst_n),
        .rd_en(rd_valid_q && (rd_kv_q || rd_beat_q)),
        .rd_addr(rd_hi),
        .rd_data(max_data[head]),
        .wr_en(max_write),
        .wr_addr(wr_hi),
        .wr_data(max_word),
        .room(max_room[head])
    );
  end

  for (genvar head = MAX_BANKS; head < ATT_HEADS; head++) begin : g_no_max
    assign max_data[head] = '0;
  end

  assign room = (&bank_room) && (&max_room);

  // F slot maxima
  logic [AMAX_W-1:0] f_max;

  sn_ram_tp #(
      .WIDTH(AMAX_W),
      .DEPTH(F_ROWS)
  ) u_f_max (
      .clk(clk),
      .re(rd_valid_q && rd_code_q),
      .raddr(F_SEL_W'(rd_row_q)),
      .rdata(f_max),
      .we(wr_valid_q && wr_code_q && wr_amax_valid_q),
      .waddr(F_SEL_W'(wr_row_q)),
      .wdata(wr_amax_q)
  );

  // Read data, rotated so that word 0 is the first word asked for
  logic rd_kv_q2;
  logic rd_group_q2;
  logic [LO_W-1:0] rd_lo_q2;

  always_ff @(posedge clk) begin
    if (rd_valid_q) begin
      rd_kv_q2 <= rd_kv_q;
      rd_group_q2 <= rd_kv_q || rd_beat_q;
      rd_lo_q2 <= rd_lo;
    end
  end

  always_comb begin
    rd_data = '0;
    for (int i = 0; i < BANKS; i++) begin
      if ((i < ROTATED) && !rd_kv_q2) begin
        rd_data[i*BANK_W+:BANK_W] = bank_data[LO_W'(i)+rd_lo_q2];
      end else begin
        rd_data[i*BANK_W+:BANK_W] = bank_data[i];
      end
    end
  end

  assign rd_amax = rd_group_q2 ? max_data : AMAX_BITS'(f_max);

endmodule
