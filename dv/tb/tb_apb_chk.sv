// APB4 slave checks at the engine port

module tb_apb_chk (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pready,

    output int unsigned errors
);

  initial errors = 0;

  function automatic void flag(string message);
    errors++;
    if (errors <= 20) $display("[apb_chk] %0t: %s", $time, message);
  endfunction

  access_in_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> pready)
  else flag("PREADY low in the first access cycle");

  // PREADY is gated by rst_n itself, so it is low from the first reset cycle on.
  always @(posedge clk) begin
    if (!rst_n && pready)
      flag($sformatf("PREADY high during reset, psel=%0b penable=%0b", psel, penable));
  end

endmodule
