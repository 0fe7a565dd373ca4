// Rows of a batched run for the layer sequencer. The run of a step lists the
// rows of sequence 0, then those of sequence 1, and the sequencer walks that
// list by index as it walks window rows in 1.0. We keep each sequence's run
// shape from the run request or a parked context and map a list index to its
// X row, its sequence and its position, and a block of the list to at most
// two slot ranges. Sequence s owns X rows s*C to s*C + C - 1.
module sn_cmd_rows
  import sn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Run shape, taken with load
    input logic load,
    input logic [COUNT_W-1:0] window,
    input logic [SEQS-1:0] live_in,
    input logic [SEQS-1:0] decode_in,
    input logic [SEQS-1:0] spill_in,
    input logic [SEQS-1:0][COUNT_W-1:0] rows_in,

    // Run shape as held
    output logic [SEQS-1:0] live,
    output logic [SEQS-1:0] decode,
    output logic [SEQS-1:0] spill,
    output logic [SEQS-1:0][COUNT_W-1:0] rows,
    output logic [COUNT_W-1:0] total,
    output logic [COUNT_W-1:0] last,
    output logic [COUNT_W-1:0] first_rows,
    output logic [POS_W-1:0] base1,
    output logic any_decode,

    // One row of the list
    input logic [COUNT_W-1:0] index,
    output logic [POS_W-1:0] index_row,
    output logic index_seq,
    output logic [POS_W-1:0] index_pos,

    // One block of the list
    input logic [COUNT_W-1:0] block_first,
    input logic [BCOUNT_W-1:0] block_rows,
    output logic [POS_W-1:0] block_row,
    output logic block_seq,
    output logic [BCOUNT_W-1:0] block_split,
    output logic [POS_W-1:0] block_row1
);

  logic [SEQS-1:0][COUNT_W-1:0] length_in;
  logic [SEQS-1:0][COUNT_W-1:0] start_in;
  logic [COUNT_W-1:0] start0;
  logic [POS_W-1:0] start1;
  logic [COUNT_W-1:0] offset1;
  logic [COUNT_W-1:0] position1;
  logic [COUNT_W-1:0] block_end;

  // Rows of each sequence in the list: its whole window in a prefill, the
  // last row alone in a cached decode, none once it has dropped out
  for (genvar s = 0; s < SEQS; s++) begin : g_length
    assign length_in[s] = !live_in[s] ? '0 : (decode_in[s] ? COUNT_W'(1) : rows_in[s]);
    assign start_in[s]  = decode_in[s] ? rows_in[s] - 1'b1 : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= '0;
      decode <= '0;
      spill <= '0;
      any_decode <= 1'b0;
    end else if (load) begin
      live <= live_in;
      decode <= decode_in & live_in;
      spill <= spill_in & live_in;
      any_decode <= (decode_in & live_in) != '0;
    end
  end

  // Positions and X rows of each range. Sequence 1 starts at X row C, and an
  // index past sequence 0's rows is offset by both.
  always_ff @(posedge clk) begin
    if (load) begin
      rows <= rows_in;
      total <= length_in[0] + length_in[1];
      last <= length_in[0] + length_in[1] - 1'b1;
      first_rows <= length_in[0];
      base1 <= POS_W'(window);
      start0 <= start_in[0];
      start1 <= POS_W'(window + start_in[1]);
      offset1 <= window + start_in[1] - length_in[0];
      position1 <= start_in[1] - length_in[0];
    end
  end

  // One row
  assign index_seq = (index >= first_rows);
  assign index_row = POS_W'(index_seq ? offset1 + index : start0 + index);
  assign index_pos = POS_W'(index_seq ? position1 + index : start0 + index);

  // One block: a second range when it runs past sequence 0's rows
  assign block_end = block_first + COUNT_W'(block_rows);
  assign block_seq = (block_first >= first_rows);
  assign block_row = POS_W'(block_seq ? offset1 + block_first : start0 + block_first);
  assign block_split = (!block_seq && block_end > first_rows) ?
      BCOUNT_W'(first_rows - block_first) : '0;
  assign block_row1 = start1;

endmodule
