// Assertions for sn_cmd_fault: one flush per fault, fault held until cleared
module sn_cmd_fault_chk
  import sn_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input logic  clear,
    input logic  fault,
    input code_e fault_code,
    input logic  flush,
    input logic  flush_pending,
    input logic  code_open,
    input logic  dma_err
);

  a_flush_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> !flush);
  a_flush_with_fault :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> (fault && !flush_pending));
  a_fault_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fault && !clear && !(code_open && dma_err)) |=> (fault && $stable(
      fault_code
  )));

  // The one late update fills in the bus code of a descriptor fault
  a_code_once :
  assert property (@(posedge clk) disable iff (!rst_n) (fault && code_open && dma_err) |=> !code_open);

endmodule

bind sn_cmd_fault sn_cmd_fault_chk u_sn_cmd_fault_chk (.*);
