// Cycle watchdog that make unit binds into every unit testbench
module sn_tb_watchdog (
    input logic clk
);

  longint limit;
  longint cycles;

  initial begin
    if (!$value$plusargs("max_cycles=%d", limit)) begin
      limit = 50000000;
    end
    cycles = 0;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles >= limit) begin
      $fatal(1, "watchdog: %0d cycles without an end of test", limit);
    end
  end

  final $display("watchdog: end of test after %0d cycles", cycles);

endmodule
