// ASAP7 DFFHQx4 model for the gate-level top test
module DFFHQx4_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);

  // The library model is a sequential UDP, which Verilator 5.052 updates
  // with a blocking assignment, so an RTL flop next to the netlist can read
  // the new value in the same edge. Here Q is a plain nonblocking flop.
  always_ff @(posedge CLK) begin
    Q <= D;
  end

endmodule
