// Tile stream from the weight loader to the ternary array. A tile is
// TILE_ROWS x TILE_COLS trits sent as 16 beats of four rows. Trits use the
// image coding (0 zero, 1 plus one, 2 minus one); rows and columns that do
// not exist arrive as zero.
interface sn_tile_if;
  import sn_pkg::*;

  localparam int TILE_BEATS = 16;
  localparam int BEAT_ROWS = TILE_ROWS / TILE_BEATS;

  logic valid;
  logic ready;
  logic [BEAT_ROWS-1:0][TILE_COLS-1:0][1:0] trits;
  logic [3:0] beat;
  logic [SLICE_W-1:0] slice;
  logic tile_last;
  logic panel_last;
  matrix_e matrix;
  logic [FDIM_W-1:0] out_base;
  logic [BCOUNT_W-1:0] out_rows;

  modport loader(
      output valid,
      output trits,
      output beat,
      output slice,
      output tile_last,
      output panel_last,
      output matrix,
      output out_base,
      output out_rows,
      input ready
  );

  modport array(
      input valid,
      input trits,
      input beat,
      input slice,
      input tile_last,
      input panel_last,
      input matrix,
      input out_base,
      input out_rows,
      output ready
  );
endinterface
