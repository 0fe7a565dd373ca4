// Assertions for sn_cmd_fault: one flush per fault, fault held until cleared,
// and only the owner of the units flushes
module sn_cmd_fault_chk
  import sn_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input logic  clear,
    input logic  owner,
    input logic  fault,
    input code_e fault_code,
    input logic  flush,
    input logic  flush_pending,
    input logic  code_open,
    input logic  ring_err
);

  a_flush_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> !flush);
  a_flush_with_fault :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> (fault && !flush_pending));
  a_fault_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fault && !clear && !(code_open && ring_err)) |=> (fault && $stable(
      fault_code
  )));

  // The one late update fills in the bus code of a descriptor fault
  a_code_once :
  assert property (@(posedge clk) disable iff (!rst_n) (fault && code_open && ring_err) |=> !code_open);

  // A flush is raised only by a collector that took its fault as the owner
  a_pending_owner :
  assert property (@(posedge clk) disable iff (!rst_n) ($rose(
      flush_pending
  ) && !$past(
      clear
  )) |-> $past(
      owner
  ));

endmodule

bind sn_cmd_fault sn_cmd_fault_chk u_sn_cmd_fault_chk (.*);
