// Ternary dot stage of sn_tmx: one 32-code slice against a 64x32 tile per
// cycle, giving 64 partial sums three cycles after the code response. A
// minus-one trit selects the inverted code and the tile's count of minus-one
// trits per row is added back at the end, which keeps the negation out of
// the first adder level.
module sn_tmx_dot
  import sn_pkg::*;
#(
    // Fewer tile rows only in the layout build
    parameter int BUILT_ROWS = TILE_ROWS,
    localparam int TAG_ROW_W = 6,
    localparam int PART_W = 11,
    localparam int SUM_W = 13,
    localparam int MINUS_W = 6
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Code response with its request tag
    input logic rsp_valid,
    input logic [TILE_COLS-1:0][CODE_W-1:0] rsp_code,
    input logic [AMAX_W-1:0] rsp_amax,
    input logic tag_sel,
    input logic [TAG_ROW_W-1:0] tag_row,
    input logic tag_acc,
    input logic tag_init,
    input logic tag_tile_end,
    input logic tag_panel_end,

    // Tile registers
    input logic [1:0][BUILT_ROWS-1:0][TILE_COLS-1:0][1:0] tiles,
    input logic [1:0][BUILT_ROWS-1:0][MINUS_W-1:0] minus,
    input logic [1:0] mask_low,
    input logic [1:0] mask_high,

    // Tile register done with
    output logic free_valid,
    output logic free_sel,

    // Stage 2 access, one cycle ahead of the sums
    output logic s2_valid,
    output logic [TAG_ROW_W-1:0] s2_row,
    output logic s2_acc,
    output logic s2_init,

    // Stage 3 sums
    output logic s3_valid,
    output logic [TAG_ROW_W-1:0] s3_row,
    output logic s3_acc,
    output logic s3_init,
    output logic s3_panel_end,
    output logic [AMAX_W-1:0] s3_amax,
    output logic [BUILT_ROWS-1:0][SUM_W-1:0] s3_sum,

    output logic busy
);

  localparam int GROUPS = 4;
  localparam int GROUP_COLS = TILE_COLS / GROUPS;
  localparam int HALF = TILE_COLS / 2;

  // Stage 1, masked codes
  logic s1_valid;
  logic [TILE_COLS-1:0][CODE_W-1:0] s1_code;
  logic s1_sel;
  logic [TAG_ROW_W-1:0] s1_row;
  logic s1_acc;
  logic s1_init;
  logic s1_tile_end;
  logic s1_panel_end;
  logic [AMAX_W-1:0] s1_amax;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
    end else begin
      s1_valid <= rsp_valid;
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_valid) begin
      for (int c = 0; c < TILE_COLS; c++) begin
        if ((c < HALF) ? mask_low[tag_sel] : mask_high[tag_sel]) begin
          s1_code[c] <= '0;
        end else begin
          s1_code[c] <= rsp_code[c];
        end
      end
      s1_sel <= tag_sel;
      s1_row <= tag_row;
      s1_acc <= tag_acc;
      s1_init <= tag_init;
      s1_tile_end <= tag_tile_end;
      s1_panel_end <= tag_panel_end;
      s1_amax <= rsp_amax;
    end
  end

  assign busy = s1_valid;
  assign free_valid = s1_valid && s1_tile_end;
  assign free_sel = s1_sel;

  // Stage 2, sums of eight terms
  logic [BUILT_ROWS-1:0][GROUPS-1:0][PART_W-1:0] part;
  logic [BUILT_ROWS-1:0][GROUPS-1:0][PART_W-1:0] s2_part;
  logic [BUILT_ROWS-1:0][MINUS_W-1:0] s2_minus;
  logic s2_panel_end;
  logic [AMAX_W-1:0] s2_amax;

  always_comb begin
    for (int o = 0; o < BUILT_ROWS; o++) begin
      for (int g = 0; g < GROUPS; g++) begin
        logic [PART_W-1:0] acc;
        acc = '0;
        for (int c = g * GROUP_COLS; c < (g + 1) * GROUP_COLS; c++) begin
          case (tiles[s1_sel][o][c])
            2'd1: acc = acc + PART_W'($signed(s1_code[c]));
            2'd2: acc = acc + PART_W'($signed(~s1_code[c]));
            default: ;
          endcase
        end
        part[o][g] = acc;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_part <= part;
      s2_minus <= minus[s1_sel];
      s2_row <= s1_row;
      s2_acc <= s1_acc;
      s2_init <= s1_init;
      s2_panel_end <= s1_panel_end;
      s2_amax <= s1_amax;
    end
  end

  // Stage 3, row sums
  always_ff @(posedge clk) begin
    if (s2_valid) begin
      for (int o = 0; o < BUILT_ROWS; o++) begin
        s3_sum[o] <= SUM_W'($signed(s2_part[o][0])) + SUM_W'($signed(s2_part[o][1])) +
            SUM_W'($signed(s2_part[o][2])) + SUM_W'($signed(s2_part[o][3])) + SUM_W'(s2_minus[o]);
      end
      s3_row <= s2_row;
      s3_acc <= s2_acc;
      s3_init <= s2_init;
      s3_panel_end <= s2_panel_end;
      s3_amax <= s2_amax;
    end
  end

endmodule
