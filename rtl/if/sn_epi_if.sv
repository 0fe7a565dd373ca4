// Epilogue value stream, eight values of one row per beat
interface sn_epi_if;
  import sn_pkg::*;

  localparam int PAYLOAD_W = $bits(epi_beat_t);

  logic valid;
  logic ready;
  logic [LANES-1:0][ACT_W-1:0] value;
  logic [POS_W-1:0] row;
  logic [SLOT_W-1:0] slot;
  logic [FDIM_W-1:0] col;
  matrix_e matrix;
  logic [LAYER_W-1:0] layer;
  logic [AMAX_W-1:0] amax;
  logic last;

  // Beat contents as the package types, for the units and the bound checkers
  function automatic epi_tags_t tags();
    return
    '{row: row, slot: slot, col: col, matrix: matrix, layer: layer, amax: amax, last: last}
    ;
  endfunction

  function automatic epi_beat_t beat();
    return '{value: value, tags: tags()};
  endfunction

  function automatic logic [PAYLOAD_W-1:0] payload();
    return beat();
  endfunction

  modport source(
      output valid,
      output value,
      output row,
      output slot,
      output col,
      output matrix,
      output layer,
      output amax,
      output last,
      input ready,
      import tags,
      import beat,
      import payload
  );

  modport sink(
      input valid,
      input value,
      input row,
      input slot,
      input col,
      input matrix,
      input layer,
      input amax,
      input last,
      output ready,
      import tags,
      import beat,
      import payload
  );
endinterface
