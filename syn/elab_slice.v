// Techmap rules of make elab that cut wide muxes into 64-bit slices

(* techmap_celltype = "$mux" *)
module elab_slice_mux (
    A,
    B,
    S,
    Y
);
  parameter WIDTH = 1;
  localparam SLICE = 64;

  input [WIDTH-1:0] A, B;
  input S;
  output [WIDTH-1:0] Y;

  // The slices are mapped again, so narrow cells must be left alone
  wire _TECHMAP_FAIL_ = WIDTH <= SLICE;

  genvar i;
  generate
    for (i = 0; i < WIDTH; i = i + SLICE) begin : g_slice
      localparam W = WIDTH - i < SLICE ? WIDTH - i : SLICE;
      \$mux #(
          .WIDTH(W)
      ) m (
          .A(A[i+W-1:i]),
          .B(B[i+W-1:i]),
          .S(S),
          .Y(Y[i+W-1:i])
      );
    end
  endgenerate
endmodule

(* techmap_celltype = "$bwmux" *)
module elab_slice_bwmux (
    A,
    B,
    S,
    Y
);
  parameter WIDTH = 1;
  localparam SLICE = 64;

  input [WIDTH-1:0] A, B, S;
  output [WIDTH-1:0] Y;

  // The slices are mapped again, so narrow cells must be left alone
  wire _TECHMAP_FAIL_ = WIDTH <= SLICE;

  genvar i;
  generate
    for (i = 0; i < WIDTH; i = i + SLICE) begin : g_slice
      localparam W = WIDTH - i < SLICE ? WIDTH - i : SLICE;
      \$bwmux #(
          .WIDTH(W)
      ) m (
          .A(A[i+W-1:i]),
          .B(B[i+W-1:i]),
          .S(S[i+W-1:i]),
          .Y(Y[i+W-1:i])
      );
    end
  endgenerate
endmodule
