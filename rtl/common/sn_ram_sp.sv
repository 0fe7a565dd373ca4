// Single-port RAM wrapper with one cycle of read latency and no write mask.
// Arrays up to SMALL_BITS are flops. Larger ones are tiled from the ASAP7
// fakeram macros: narrow deep arrays from the 2048x39 macro, narrow shallow
// ones from 256x32, and wide ones from 64x256 or 256x256.
module sn_ram_sp #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64,
    // Shape of this array in the full build. A reduced build keeps the macros
    // of the full one, else its shrunken arrays turn into large flop arrays.
    parameter int FULL_WIDTH = WIDTH,
    parameter int FULL_DEPTH = DEPTH,
    localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic en,
    input logic we,
    input logic [AW-1:0] addr,
    input logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

  localparam int SMALL_BITS = 4096;

  // Macro kinds
  localparam int KIND_DEEP_NARROW = 0;
  localparam int KIND_NARROW = 1;
  localparam int KIND_SHALLOW_WIDE = 2;
  localparam int KIND_WIDE = 3;

  if (FULL_WIDTH * FULL_DEPTH <= SMALL_BITS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end
  end else begin : g_macros
    localparam int KIND = (WIDTH <= 39 && DEPTH > 256) ? KIND_DEEP_NARROW :
        (WIDTH <= 32) ? KIND_NARROW : (DEPTH <= 64) ? KIND_SHALLOW_WIDE : KIND_WIDE;
    localparam int MACRO_W = (KIND == KIND_DEEP_NARROW) ? 39 : (KIND == KIND_NARROW) ? 32 : 256;
    localparam int MACRO_D = (KIND == KIND_DEEP_NARROW) ? 2048 :
        (KIND == KIND_SHALLOW_WIDE) ? 64 : 256;
    localparam int MACRO_AW = $clog2(MACRO_D);
    localparam int COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
    localparam int ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
    localparam int SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [COLS*MACRO_W-1:0] wide_wdata;
    logic [ROWS-1:0][COLS*MACRO_W-1:0] bank_rdata;
    logic [SEL_W-1:0] sel;
    logic [SEL_W-1:0] sel_q;
    logic [MACRO_AW-1:0] macro_addr;

    assign wide_wdata = {{(COLS * MACRO_W - WIDTH) {1'b0}}, wdata};
    assign macro_addr = MACRO_AW'(addr);

    if (ROWS > 1) begin : g_sel
      assign sel = SEL_W'(addr >> MACRO_AW);
    end else begin : g_nosel
      assign sel = '0;
    end

    always_ff @(posedge clk) begin
      if (en && !we) begin
        sel_q <= sel;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_ce;
      assign row_ce = en && (sel == SEL_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (KIND == KIND_DEEP_NARROW) begin : g_deep_narrow
          fakeram7_2048x39 u_macro (
              .clk(clk),
              .ce_in(row_ce),
              .we_in(we),
              .addr_in(macro_addr),
              .wd_in(wide_wdata[col*MACRO_W+:MACRO_W]),
              .rd_out(bank_rdata[row][col*MACRO_W+:MACRO_W])
          );
        end else if (KIND == KIND_NARROW) begin : g_narrow
          fakeram7_256x32 u_macro (
              .clk(clk),
              .ce_in(row_ce),
              .we_in(we),
              .addr_in(macro_addr),
              .wd_in(wide_wdata[col*MACRO_W+:MACRO_W]),
              .rd_out(bank_rdata[row][col*MACRO_W+:MACRO_W])
          );
        end else if (KIND == KIND_SHALLOW_WIDE) begin : g_shallow
          fakeram7_64x256 u_macro (
              .clk(clk),
              .ce_in(row_ce),
              .we_in(we),
              .addr_in(macro_addr),
              .wd_in(wide_wdata[col*MACRO_W+:MACRO_W]),
              .rd_out(bank_rdata[row][col*MACRO_W+:MACRO_W])
          );
        end else begin : g_wide
          fakeram7_256x256 u_macro (
              .clk(clk),
              .ce_in(row_ce),
              .we_in(we),
              .addr_in(macro_addr),
              .wd_in(wide_wdata[col*MACRO_W+:MACRO_W]),
              .rd_out(bank_rdata[row][col*MACRO_W+:MACRO_W])
          );
        end
      end
    end

    assign rdata = bank_rdata[sel_q][WIDTH-1:0];
  end

endmodule
