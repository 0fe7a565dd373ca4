// Round-robin arbiter over a request vector, with optional urgent requests
// that win over the round robin and leave its pointer where it was
module sn_dma_arb #(
    parameter int N = 4,
    parameter logic [N-1:0] URGENT = '0
) (
    input logic clk,
    input logic rst_n,
    input logic [N-1:0] request,
    input logic advance,
    output logic [N-1:0] grant
);

  logic [N-1:0] mask_q;
  logic [N-1:0] shared;
  logic [N-1:0] urgent;
  logic [N-1:0] masked;
  logic [N-1:0] grant_masked;
  logic [N-1:0] grant_any;
  logic [N-1:0] grant_urgent;
  logic [N-1:0] grant_shared;

  assign shared = request & ~URGENT;
  assign urgent = request & URGENT;

  // Lowest set bit at or above the pointer, else the lowest overall
  assign masked = shared & mask_q;
  assign grant_masked = masked & (~masked + N'(1));
  assign grant_any = shared & (~shared + N'(1));
  assign grant_shared = (masked != '0) ? grant_masked : grant_any;

  assign grant_urgent = urgent & (~urgent + N'(1));
  assign grant = (urgent != '0) ? grant_urgent : grant_shared;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (advance && (urgent == '0) && (grant_shared != '0)) begin
      mask_q <= ~((grant_shared << 1) - N'(1));
    end
  end

endmodule
