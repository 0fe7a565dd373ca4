// RMS sum u = R(8 S, H) + 4295 of a row from its exact sum of squares S. We
// multiply S by a reciprocal of H from a constant table and keep the product
// from bit 45 up, so the trial quotient is at most two below floor(8 S / H).
// Six bits of the remainder then give the correction and the rounding step,
// and 4295 goes on in the last of six stages.
module sn_nrm_scale
  import sn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic [HEAD_W:0] heads,
    input logic in_valid,
    input logic [SUMSQ_W-1:0] in_sum,
    output logic out_valid,
    output logic [RMS_SUM_W-1:0] out_rms
);

  localparam int RECIP_W = 50;
  localparam int SCALE = RECIP_W - 3;
  localparam int DIGIT_W = 16;
  localparam int SUM_DIGITS = SUMSQ_W / DIGIT_W;
  localparam int RECIP_DIGITS = (RECIP_W + DIGIT_W - 1) / DIGIT_W;
  localparam int PART_W = 2 * DIGIT_W;
  localparam int ROW_W = SUMSQ_W + DIGIT_W;
  localparam int SHIFTED_W = ROW_W + (RECIP_DIGITS - 1) * DIGIT_W;
  localparam int DROP = 45;
  localparam int QUO_W = RMS_SUM_W;
  localparam int KEEP_W = QUO_W + SCALE - DROP;
  localparam int LOW_W = 3;
  localparam int REM_W = LOW_W + 3;
  localparam int ADDEND_W = 13;
  localparam int STAGES = 6;
  localparam logic [ADDEND_W-1:0] EPSILON = ADDEND_W'(4295);

  // floor((2^50 - 1) / h), entry 0 unused
  function automatic logic [H_MAX:0][RECIP_W-1:0] reciprocals();
    logic [H_MAX:0][RECIP_W-1:0] entries;
    entries[0] = '0;
    for (int h = 1; h <= H_MAX; h++) begin
      entries[h] = RECIP_W'(((64'd1 << RECIP_W) - 64'd1) / 64'(h));
    end
    return entries;
  endfunction

  localparam logic [H_MAX:0][RECIP_W-1:0] RECIPROCALS = reciprocals();

  logic [STAGES-1:0] valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
    end
  end

  assign out_valid = valid_q[STAGES-1];

  // Job constants
  logic [RECIP_W-1:0] recip;
  logic [RECIP_W-1:0] recip_q;
  logic [  REM_W-1:0] divisor_q;

  always_comb begin
    recip = '0;
    for (int h = 1; h <= H_MAX; h++) begin
      if (heads == (HEAD_W + 1)'(h)) begin
        recip = RECIPROCALS[h];
      end
    end
  end

  always_ff @(posedge clk) begin
    recip_q   <= recip;
    divisor_q <= REM_W'(heads);
  end

  // Digit products
  logic [RECIP_DIGITS*DIGIT_W-1:0] recip_digits;
  logic [SUM_DIGITS-1:0][RECIP_DIGITS-1:0][PART_W-1:0] part_q;
  logic [3:0][LOW_W-1:0] low_q;

  assign recip_digits = (RECIP_DIGITS * DIGIT_W)'(recip_q);

  always_ff @(posedge clk) begin
    for (int i = 0; i < SUM_DIGITS; i++) begin
      for (int j = 0; j < RECIP_DIGITS; j++) begin
        part_q[i][j] <= PART_W'(in_sum[DIGIT_W*i+:DIGIT_W]) *
            PART_W'(recip_digits[DIGIT_W*j+:DIGIT_W]);
      end
    end
    low_q <= {low_q[2:0], in_sum[LOW_W-1:0]};
  end

  // Rows S y_j, where the products of S digits 0 and 2 do not overlap
  logic [RECIP_DIGITS-1:0][ROW_W-1:0] row_q;

  always_ff @(posedge clk) begin
    for (int j = 0; j < RECIP_DIGITS; j++) begin
      row_q[j] <= {part_q[2][j], part_q[0][j]} + ROW_W'({part_q[1][j], DIGIT_W'(0)});
    end
  end

  // Rows at their weights, each cut below bit DROP
  function automatic logic [KEEP_W-1:0] kept(input logic [ROW_W-1:0] row, input int weight);
    logic [SHIFTED_W-1:0] shifted;
    shifted = SHIFTED_W'(row) << weight;
    return KEEP_W'(shifted >> DROP);
  endfunction

  logic [1:0][KEEP_W-1:0] pair_q;

  always_ff @(posedge clk) begin
    pair_q[0] <= kept(row_q[0], 0) + kept(row_q[1], DIGIT_W);
    pair_q[1] <= kept(row_q[2], 2 * DIGIT_W) + kept(row_q[3], 3 * DIGIT_W);
  end

  // Trial quotient
  logic [QUO_W-1:0] trial_q;

  always_ff @(posedge clk) begin
    trial_q <= QUO_W'((pair_q[0] + pair_q[1]) >> (KEEP_W - QUO_W));
  end

  // Correction and rounding. The remainder 8 S - trial H is below 3 H <= 48,
  // so six bits of it are exact.
  logic [REM_W-1:0] trial_times;
  logic [REM_W-1:0] remainder;
  logic [REM_W-1:0] rest;
  logic [1:0] fix;
  logic odd;
  logic round_up;
  logic [QUO_W-1:0] quotient_q;
  logic [ADDEND_W-1:0] addend_q;

  assign trial_times = REM_W'(trial_q) * divisor_q;
  assign remainder   = {low_q[3], 3'b000} - trial_times;

  always_comb begin
    if (remainder >= {divisor_q[REM_W-2:0], 1'b0}) begin
      fix  = 2'd2;
      rest = remainder - {divisor_q[REM_W-2:0], 1'b0};
    end else if (remainder >= divisor_q) begin
      fix  = 2'd1;
      rest = remainder - divisor_q;
    end else begin
      fix  = 2'd0;
      rest = remainder;
    end
  end

  assign odd = trial_q[0] ^ fix[0];
  assign round_up = ({rest, 1'b0} > {1'b0, divisor_q}) ||
      (({rest, 1'b0} == {1'b0, divisor_q}) && odd);

  always_ff @(posedge clk) begin
    quotient_q <= trial_q;
    addend_q   <= EPSILON + ADDEND_W'(fix) + ADDEND_W'(round_up);
  end

  // u
  always_ff @(posedge clk) begin
    out_rms <= quotient_q + RMS_SUM_W'(addend_q);
  end

endmodule
