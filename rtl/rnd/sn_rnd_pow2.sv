// Signed round-half-even division by a power of two
module sn_rnd_pow2 #(
    parameter int IN_W  = 40,
    parameter int SHIFT = 12,
    parameter int OUT_W = IN_W - SHIFT + 1
) (
    input  logic signed [ IN_W-1:0] num,
    output logic signed [OUT_W-1:0] quo
);

  localparam int FLOOR_W = IN_W - SHIFT;

  // Ties to even are symmetric about zero, so rounding the floor quotient
  // of the two's complement value gives the same result as rounding the
  // magnitude and restoring the sign.
  logic signed [FLOOR_W-1:0] floor_quo;
  logic half;
  logic sticky;
  logic round_up;

  assign floor_quo = num[IN_W-1:SHIFT];
  assign half = num[SHIFT-1];

  if (SHIFT > 1) begin : g_sticky
    assign sticky = |num[SHIFT-2:0];
  end else begin : g_no_sticky
    assign sticky = 1'b0;
  end

  assign round_up = half && (sticky || floor_quo[0]);
  assign quo = OUT_W'(floor_quo) + OUT_W'({1'b0, round_up});

endmodule
