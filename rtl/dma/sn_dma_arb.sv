// Round-robin arbiter over a request vector
module sn_dma_arb #(
    parameter int N = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [N-1:0] request,
    input logic advance,
    output logic [N-1:0] grant
);

  logic [N-1:0] mask_q;
  logic [N-1:0] masked;
  logic [N-1:0] grant_masked;
  logic [N-1:0] grant_any;

  // Lowest set bit at or above the pointer, else the lowest overall
  assign masked = request & mask_q;
  assign grant_masked = masked & (~masked + N'(1));
  assign grant_any = request & (~request + N'(1));
  assign grant = (masked != '0) ? grant_masked : grant_any;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (advance && (grant != '0)) begin
      mask_q <= ~((grant << 1) - N'(1));
    end
  end

endmodule
