// S(R(num, den)) by restoring division, per the INT-C16 integer contract v1.1,
// section Representation and exact arithmetic
module div_restoring_ref #(
    parameter int NUM_W = 12,
    parameter int DEN_W = 12,
    parameter int OUT_W = 20
) (
    input  logic [NUM_W-1:0] num,
    input  logic [DEN_W-1:0] den,
    output logic [OUT_W-1:0] quo
);

  // Limits are compared on a width that holds both |num| + 1 and 2^(OUT_W-1)
  localparam int CMP_W = (NUM_W + 2 > OUT_W + 1) ? NUM_W + 2 : OUT_W + 1;
  localparam logic [CMP_W-1:0] POS_LIMIT = (CMP_W'(1) << (OUT_W - 1)) - CMP_W'(1);
  localparam logic [CMP_W-1:0] NEG_LIMIT = CMP_W'(1) << (OUT_W - 1);

  logic negative;
  logic [NUM_W-1:0] magnitude;
  logic [NUM_W-1:0] quotient;
  logic [DEN_W:0] remainder;
  logic [DEN_W:0] twice;
  logic round_up;
  logic [CMP_W-1:0] rounded;

  assign negative  = num[NUM_W-1];
  assign magnitude = negative ? -num : num;

  // One quotient bit per numerator bit, most significant first
  always_comb begin
    remainder = '0;
    quotient  = '0;
    for (int position = NUM_W - 1; position >= 0; position--) begin
      remainder = {remainder[DEN_W-1:0], magnitude[position]};
      if (remainder >= {1'b0, den}) begin
        remainder = remainder - {1'b0, den};
        quotient[position] = 1'b1;
      end
    end
  end

  // Ties to even
  assign twice = {remainder[DEN_W-1:0], 1'b0};
  assign round_up = (twice > {1'b0, den}) || ((twice == {1'b0, den}) && quotient[0]);
  assign rounded = CMP_W'(quotient) + CMP_W'(round_up);

  // Sign and saturation
  always_comb begin
    if (negative) begin
      quo = (rounded > NEG_LIMIT) ? OUT_W'(NEG_LIMIT) : OUT_W'(-rounded);
    end else begin
      quo = (rounded > POS_LIMIT) ? OUT_W'(POS_LIMIT) : OUT_W'(rounded);
    end
  end

endmodule
