// Simulation model of the ASAP7 fakeram7_256x32 macro: one port, no mask,
// read data registered and held until the next read
module fakeram7_256x32 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [8-1:0] addr_in,
    input logic [32-1:0] wd_in,
    output logic [32-1:0] rd_out
);

  logic [32-1:0] mem[256];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
