// Vector divider core: S(R(n, d)) on LANES numerators over one divisor per
// vector. The first beat of a vector waits while the reciprocal
// Y = floor(2^(W + e) / d) is formed by a radix-8 restoring loop, then every
// beat runs a fixed pipeline with no stalls: trial quotient from Y, remainder,
// up to two corrections, ties to even, sign and saturation. The caller must
// have room for every beat it hands in, because out_valid cannot be held.
module sn_rnd_vdiv_core #(
    parameter int NUM_W  = 44,
    parameter int DEN_W  = 25,
    parameter int OUT_W  = 20,
    parameter int LANES  = 8,
    parameter int SIDE_W = 1
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic in_valid,
    output logic in_ready,
    input logic in_first,
    input logic [LANES-1:0][NUM_W-1:0] in_num,
    input logic [DEN_W-1:0] in_den,
    input logic [SIDE_W-1:0] in_side,

    output logic out_valid,
    output logic [LANES-1:0][OUT_W-1:0] out_quo,
    output logic [SIDE_W-1:0] out_side
);

  // Quotients at or past 2^(OUT_W+1) saturate, so only the top NN_W bits of
  // |n| / 2^e matter. With W = NN_W + 2 bits in Y the trial quotient is low
  // by at most two, and the remainder stays below 3 d.
  localparam int NN_W = OUT_W + 2;
  localparam int W = NN_W + 2;
  localparam int Y_W = W + 1;
  localparam int E_W = $clog2(DEN_W);
  localparam int RADIX_BITS = 3;
  localparam int MULTIPLES = (1 << RADIX_BITS) - 1;
  localparam int ITERATIONS = (W + RADIX_BITS - 1) / RADIX_BITS;
  localparam int RAW_W = ITERATIONS * RADIX_BITS;
  localparam int WIDE_W = DEN_W + RADIX_BITS;
  localparam int ITER_W = $clog2(ITERATIONS + 1);
  localparam int QUO_W = NN_W + 2;
  localparam int REM_W = DEN_W + 2;
  localparam int Y_SPLIT = Y_W / 2;
  localparam int D_SPLIT = DEN_W / 2;
  localparam int LATENCY = 9;

  typedef struct packed {
    logic [Y_W-1:0]   recip;
    logic [E_W-1:0]   shift;
    logic [DEN_W-1:0] den;
  } params_t;

  // Reciprocal loop
  typedef enum logic [1:0] {
    RECIP_IDLE,
    RECIP_SETUP,
    RECIP_LOOP,
    RECIP_DONE
  } recip_state_e;

  recip_state_e recip_state;
  logic [DEN_W-1:0] norm_den;
  logic [E_W-1:0] msb_index;
  logic [DEN_W-1:0] scaled_den;
  logic [MULTIPLES:1][WIDE_W-1:0] multiple;
  logic [DEN_W-1:0] partial;
  logic [RAW_W-1:0] raw_recip;
  logic [ITER_W-1:0] iteration;
  params_t next_params;
  params_t current;
  logic accept;
  logic [WIDE_W-1:0] shifted_partial;
  logic [RADIX_BITS-1:0] digit;
  logic [WIDE_W-1:0] digit_multiple;

  always_comb begin
    msb_index = '0;
    for (int position = 0; position < DEN_W; position++) begin
      if (in_den[position]) begin
        msb_index = E_W'(position);
      end
    end
  end

  assign shifted_partial = {partial, RADIX_BITS'(0)};

  always_comb begin
    digit = '0;
    for (int k = 1; k <= MULTIPLES; k++) begin
      if (shifted_partial >= multiple[k]) begin
        digit = RADIX_BITS'(k);
      end
    end
  end

  assign digit_multiple = (digit == '0) ? '0 : multiple[digit];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      recip_state <= RECIP_IDLE;
      iteration   <= '0;
    end else begin
      case (recip_state)
        RECIP_IDLE: begin
          if (in_valid && in_first) begin
            recip_state <= RECIP_SETUP;
          end
        end
        RECIP_SETUP: begin
          recip_state <= RECIP_LOOP;
          iteration   <= '0;
        end
        RECIP_LOOP: begin
          iteration <= iteration + 1'b1;
          if (iteration == ITER_W'(ITERATIONS - 1)) begin
            recip_state <= RECIP_DONE;
          end
        end
        RECIP_DONE: begin
          if (accept) begin
            recip_state <= RECIP_IDLE;
          end
        end
        default: recip_state <= RECIP_IDLE;
      endcase
    end
  end

  // The divisor is scaled to [2^(DEN_W-1), 2^DEN_W) and the loop divides
  // 2^(RAW_W + DEN_W - 1) by it, starting from the partial remainder
  // 2^(DEN_W-1). A scaled divisor of exactly 2^(DEN_W-1) would need one
  // more quotient bit, so powers of two take Y = 2^W directly.
  always_ff @(posedge clk) begin
    case (recip_state)
      RECIP_IDLE: begin
        norm_den <= in_den;
        next_params.shift <= msb_index;
        scaled_den <= in_den << (E_W'(DEN_W - 1) - msb_index);
      end
      RECIP_SETUP: begin
        for (int k = 1; k <= MULTIPLES; k++) begin
          multiple[k] <= WIDE_W'(scaled_den) * WIDE_W'(k);
        end
        partial   <= DEN_W'(1) << (DEN_W - 1);
        raw_recip <= '0;
      end
      RECIP_LOOP: begin
        partial   <= DEN_W'(shifted_partial - digit_multiple);
        raw_recip <= {raw_recip[RAW_W-RADIX_BITS-1:0], digit};
      end
      default: begin
      end
    endcase
  end

  always_comb begin
    next_params.den = norm_den;
    if (scaled_den == (DEN_W'(1) << (DEN_W - 1))) begin
      next_params.recip = Y_W'(1) << W;
    end else begin
      next_params.recip = Y_W'(raw_recip >> (RAW_W - W));
    end
  end

  assign in_ready = in_first ? (recip_state == RECIP_DONE) : (recip_state == RECIP_IDLE);
  assign accept   = in_valid && in_ready;

  always_ff @(posedge clk) begin
    if (accept && in_first) begin
      current <= next_params;
    end
  end

  // Pipeline control and the per-beat divisor
  logic [LATENCY:1] stage_valid;
  params_t params_q[1:LATENCY];
  logic [SIDE_W-1:0] side_q[1:LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[LATENCY-1:1], accept};
    end
  end

  always_ff @(posedge clk) begin
    params_q[1] <= in_first ? next_params : current;
    side_q[1]   <= in_side;
    for (int stage = 2; stage <= LATENCY; stage++) begin
      params_q[stage] <= params_q[stage-1];
      side_q[stage]   <= side_q[stage-1];
    end
  end

  // Stage 1: numerators
  logic [LANES-1:0][NUM_W-1:0] num_q1;
  logic [LANES-1:0] negative_q[2:LATENCY];

  always_ff @(posedge clk) begin
    num_q1 <= in_num;
    for (int stage = 3; stage <= LATENCY; stage++) begin
      negative_q[stage] <= negative_q[stage-1];
    end
  end

  // Stage 2: magnitude and sign
  logic [LANES-1:0][NUM_W-1:0] mag_q2;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      negative_q[2][lane] <= num_q1[lane][NUM_W-1];
      mag_q2[lane] <= num_q1[lane][NUM_W-1] ? -num_q1[lane] : num_q1[lane];
    end
  end

  // Stage 3: |n| / 2^e, with anything too large flagged for saturation
  logic [LANES-1:0][NN_W-1:0] top_q3;
  logic [LANES-1:0] big_q[3:LATENCY];
  logic [LANES-1:0][REM_W-1:0] mag_low_q[3:6];

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [NUM_W-1:0] shifted;
      shifted = mag_q2[lane] >> params_q[2].shift;
      top_q3[lane] <= NN_W'(shifted);
      big_q[3][lane] <= (NUM_W > NN_W) && ((shifted >> NN_W) != '0);
      mag_low_q[3][lane] <= REM_W'(mag_q2[lane]);
    end
    for (int stage = 4; stage <= LATENCY; stage++) begin
      big_q[stage] <= big_q[stage-1];
    end
    for (int stage = 4; stage <= 6; stage++) begin
      mag_low_q[stage] <= mag_low_q[stage-1];
    end
  end

  // Stage 4: trial product halves
  logic [LANES-1:0][NN_W+Y_SPLIT-1:0] recip_low_q4;
  logic [LANES-1:0][NN_W+Y_W-Y_SPLIT-1:0] recip_high_q4;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      recip_low_q4[lane] <= (NN_W + Y_SPLIT)'(top_q3[lane]) *
          (NN_W + Y_SPLIT)'(params_q[3].recip[Y_SPLIT-1:0]);
      recip_high_q4[lane] <= (NN_W + Y_W - Y_SPLIT)'(top_q3[lane]) *
          (NN_W + Y_W - Y_SPLIT)'(params_q[3].recip[Y_W-1:Y_SPLIT]);
    end
  end

  // Stage 5: trial quotient
  logic [LANES-1:0][QUO_W-1:0] trial_q[5:7];

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [NN_W+Y_W-1:0] product;
      product = (NN_W + Y_W)'(recip_low_q4[lane]) + ((NN_W + Y_W)'(recip_high_q4[lane]) << Y_SPLIT);
      trial_q[5][lane] <= QUO_W'(product >> W);
    end
    trial_q[6] <= trial_q[5];
    trial_q[7] <= trial_q[6];
  end

  // Stage 6: low bits of trial times divisor, in two halves
  logic [LANES-1:0][REM_W-1:0] back_low_q6;
  logic [LANES-1:0][REM_W-1:0] back_high_q6;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      back_low_q6[lane] <= REM_W'(REM_W'(trial_q[5][lane]) * REM_W'(params_q[5].den[D_SPLIT-1:0]));
      back_high_q6[lane] <= REM_W'(REM_W'(trial_q[5][lane]) *
          REM_W'(params_q[5].den[DEN_W-1:D_SPLIT]));
    end
  end

  // Stage 7: remainder |n| - t d, exact modulo 2^REM_W since it is below 3 d
  logic [LANES-1:0][REM_W-1:0] remainder_q7;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      remainder_q7[lane] <= mag_low_q[6][lane] - back_low_q6[lane] - (back_high_q6[lane] << D_SPLIT);
    end
  end

  // Stage 8: quotient and remainder corrected into [0, d)
  logic [LANES-1:0][QUO_W-1:0] quotient_q8;
  logic [LANES-1:0][DEN_W-1:0] remainder_q8;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [REM_W:0] less_one;
      logic [REM_W:0] less_two;
      less_one = {1'b0, remainder_q7[lane]} - (REM_W + 1)'(params_q[7].den);
      less_two = {1'b0, remainder_q7[lane]} - ((REM_W + 1)'(params_q[7].den) << 1);
      if (!less_two[REM_W]) begin
        quotient_q8[lane]  <= trial_q[7][lane] + QUO_W'(2);
        remainder_q8[lane] <= DEN_W'(less_two);
      end else if (!less_one[REM_W]) begin
        quotient_q8[lane]  <= trial_q[7][lane] + QUO_W'(1);
        remainder_q8[lane] <= DEN_W'(less_one);
      end else begin
        quotient_q8[lane]  <= trial_q[7][lane];
        remainder_q8[lane] <= DEN_W'(remainder_q7[lane]);
      end
    end
  end

  // Stage 9: ties to even
  logic [LANES-1:0][QUO_W-1:0] quotient_q9;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [DEN_W:0] twice;
      logic round_up;
      twice = {remainder_q8[lane], 1'b0};
      round_up = (twice > (DEN_W + 1)'(params_q[8].den)) ||
          ((twice == (DEN_W + 1)'(params_q[8].den)) && quotient_q8[lane][0]);
      quotient_q9[lane] <= quotient_q8[lane] + QUO_W'(round_up);
    end
  end

  // Saturation and sign
  assign out_valid = stage_valid[LATENCY];
  assign out_side  = side_q[LATENCY];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (big_q[LATENCY][lane] || (quotient_q9[lane] >> (OUT_W - 1)) != '0) begin
        out_quo[lane] = negative_q[LATENCY][lane] ? {1'b1, {(OUT_W - 1) {1'b0}}} :
            {1'b0, {(OUT_W - 1) {1'b1}}};
      end else begin
        out_quo[lane] = negative_q[LATENCY][lane] ? -OUT_W'(quotient_q9[lane]) :
            OUT_W'(quotient_q9[lane]);
      end
    end
  end

endmodule
