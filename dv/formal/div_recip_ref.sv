// Divisor reciprocal floor(2^(W + e) / den), with e the index of the top set bit of den
module div_recip_ref #(
    parameter int DEN_W = 12,
    parameter int W = 24,
    parameter int E_W = $clog2(DEN_W)
) (
    input  logic [DEN_W-1:0] den,
    output logic [      W:0] recip,
    output logic [  E_W-1:0] shift
);

  localparam int DIVIDEND_W = W + DEN_W;

  logic [DIVIDEND_W-1:0] dividend;
  logic [DIVIDEND_W-1:0] quotient;
  logic [DEN_W:0] remainder;

  always_comb begin
    shift = '0;
    for (int position = 0; position < DEN_W; position++) begin
      if (den[position]) begin
        shift = E_W'(position);
      end
    end
  end

  assign dividend = DIVIDEND_W'(1) << (W + int'(shift));

  always_comb begin
    remainder = '0;
    quotient  = '0;
    for (int position = DIVIDEND_W - 1; position >= 0; position--) begin
      remainder = {remainder[DEN_W-1:0], dividend[position]};
      if (remainder >= {1'b0, den}) begin
        remainder = remainder - {1'b0, den};
        quotient[position] = 1'b1;
      end
    end
  end

  assign recip = quotient[W:0];

endmodule
