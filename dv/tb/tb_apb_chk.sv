// APB4 slave checks at the engine port

module tb_apb_chk (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pready,

    output int unsigned errors
);

  int unsigned reset_cycles = 0;

  initial errors = 0;

  function automatic void flag(string message);
    errors++;
    if (errors <= 20) $display("[apb_chk] %0t: %s", $time, message);
  endfunction

  access_in_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> pready)
  else flag("PREADY low in the first access cycle");

  always @(posedge clk) begin
    if (!rst_n) begin
      if (reset_cycles != 0 && pready) flag("PREADY high during reset");
      reset_cycles++;
    end else begin
      reset_cycles = 0;
    end
  end

endmodule
