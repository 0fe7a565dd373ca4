// Signed round-half-even division by 127, three enabled stages. The divisor
// is odd, so there are no ties and R(n, 127) = sign(n) floor((|n| + 63) / 127).
// The floor comes from the series 1/127 = sum 2^-7(i+1), truncated and then
// corrected by at most one from the low bits of the remainder.
module sn_rnd_div127 #(
    parameter int IN_W  = 44,
    parameter int OUT_W = IN_W - 6
) (
    input  logic                    clk,
    input  logic                    en,
    input  logic signed [ IN_W-1:0] num,
    output logic signed [OUT_W-1:0] quo
);

  localparam int DIGIT = 7;
  localparam int TERMS = (IN_W + DIGIT - 1) / DIGIT;
  localparam int SUM_W = IN_W + 1;
  localparam int QUO_W = SUM_W - DIGIT;
  localparam int REM_W = 8;
  localparam int RES_W = QUO_W + 1;

  // Stage 1: biased magnitude, |n| + 63 as a single add
  logic [IN_W-1:0] biased;
  logic [IN_W-1:0] biased_q;
  logic negative_q1;

  assign biased = (num[IN_W-1] ? ~num : num) + (num[IN_W-1] ? IN_W'(64) : IN_W'(63));

  always_ff @(posedge clk) begin
    if (en) begin
      biased_q <= biased;
      negative_q1 <= num[IN_W-1];
    end
  end

  // Stage 2: truncated series in 1/128 units, low by less than TERMS/128
  logic [SUM_W-1:0] series;
  logic [QUO_W-1:0] trial_q;
  logic [REM_W-1:0] biased_low_q;
  logic negative_q2;

  always_comb begin
    series = '0;
    for (int i = 0; i < TERMS; i++) begin
      series = series + SUM_W'(biased_q >> (DIGIT * i));
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      trial_q <= series[SUM_W-1:DIGIT];
      biased_low_q <= biased_q[REM_W-1:0];
      negative_q2 <= negative_q1;
    end
  end

  // Stage 3: remainder in [0, 254) from low bits, one correction, sign
  logic [REM_W-1:0] remainder;
  logic step;
  logic [RES_W-1:0] plain;
  logic [RES_W-1:0] stepped;

  assign remainder = biased_low_q - {trial_q[0], 7'd0} + trial_q[REM_W-1:0];
  assign step = (remainder >= REM_W'(127));

  // Both candidates are formed while the correction is decided.
  assign plain = negative_q2 ? ~RES_W'(trial_q) + 1'b1 : RES_W'(trial_q);
  assign stepped = negative_q2 ? ~RES_W'(trial_q) : RES_W'(trial_q) + 1'b1;

  always_ff @(posedge clk) begin
    if (en) begin
      quo <= OUT_W'(signed'(step ? stepped : plain));
    end
  end

endmodule
