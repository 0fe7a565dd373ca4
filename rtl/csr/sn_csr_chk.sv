// Assertions for sn_csr
module sn_csr_chk (
    input logic clk,
    input logic rst_n,
    input logic access,
    input logic pready,
    input logic pslverr,
    input logic abort_q,
    input logic enable_q,
    input logic ring_reset,
    input logic [15:0] head_q,
    input logic [15:0] tail_q,
    input logic [15:0] size_q,
    input logic irq,
    input logic [1:0] irq_status_q,
    input logic [1:0] irq_enable_q
);

  a_pready_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);

  a_pready_run :
  assert property (@(posedge clk) rst_n |-> pready);

  a_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> access);

  a_abort_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) abort_q |=> !abort_q);

  a_abort_disables :
  assert property (@(posedge clk) disable iff (!rst_n) abort_q |-> !enable_q);

  a_ring_reset :
  assert property (@(posedge clk) disable iff (!rst_n) ring_reset |=>
      (head_q == '0) && (tail_q == '0));

  a_head_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n) (size_q != '0) |-> (head_q < size_q));

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      irq == ((irq_status_q & irq_enable_q) != '0));

endmodule

bind sn_csr sn_csr_chk u_sn_csr_chk (.*);
