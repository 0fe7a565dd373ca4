// Small RAM with one read and one write port, built from flops. The read
// returns the old word when both ports meet on one address.
module sn_ram_tp #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64,
    localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic re,
    input logic [AW-1:0] raddr,
    output logic [WIDTH-1:0] rdata,
    input logic we,
    input logic [AW-1:0] waddr,
    input logic [WIDTH-1:0] wdata
);

  localparam int SMALL_BITS = 4096;

  if (WIDTH * DEPTH > SMALL_BITS) begin : g_too_big
    $error("sn_ram_tp holds at most 4096 bits; bank the array over sn_ram_sp");
  end

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (we) begin
      mem[waddr] <= wdata;
    end
    if (re) begin
      rdata <= mem[raddr];
    end
  end

endmodule
