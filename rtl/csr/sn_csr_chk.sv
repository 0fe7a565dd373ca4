// Assertions for sn_csr
module sn_csr_chk
  import sn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic access,
    input logic pready,
    input logic pslverr,
    input logic [RINGS-1:0] abort_q,
    input logic [RINGS-1:0] enable_q,
    input logic [RINGS-1:0] layer_switch_q,
    input logic [RINGS-1:0] ring_busy,
    input logic [RINGS-1:0] ring_complete,
    input code_e ring_complete_code[RINGS],
    input logic [31:0] ring_complete_detail[RINGS],
    input logic [RINGS-1:0] ring_complete_ring_err,
    input logic [RINGS-1:0] ctrl_write,
    input logic [RINGS-1:0] base_write,
    input logic [RINGS-1:0] size_write,
    input logic [RINGS-1:0] tail_write,
    input logic [RINGS-1:0] ring_reset,
    input logic [RINGS-1:0][15:0] head_q,
    input logic [RINGS-1:0][15:0] tail_q,
    input logic [RINGS-1:0][15:0] size_q,
    input logic irq,
    input logic [2*RINGS-1:0] irq_status_q,
    input logic [2*RINGS-1:0] irq_enable_q,
    input logic log_clear,
    input logic err_valid_q,
    input logic err_ring_err_q,
    input logic err_ring_q,
    input code_e err_code_q,
    input logic [31:0] err_detail_q,
    input logic [15:0] err_slot_q,
    input logic counter_clear
);

  // Completions as the rings report them
  logic [RINGS-1:0] succeeded;
  logic [RINGS-1:0] failed;
  logic [RINGS-1:0][15:0] head_after;
  logic log_open;

  // Codes and details are copied into packed arrays because the simulator
  // cannot take $past of an element of an unpacked array port.
  logic [RINGS-1:0][7:0] code;
  logic [RINGS-1:0][31:0] detail;

  for (genvar r = 0; r < RINGS; r++) begin : g_event
    assign succeeded[r] = ring_complete[r] && (ring_complete_code[r] == CODE_OK);
    assign failed[r] = ring_complete[r] &&
        ((ring_complete_code[r] != CODE_OK) || ring_complete_ring_err[r]);
    assign head_after[r] = (head_q[r] == size_q[r] - 16'd1) ? 16'd0 : head_q[r] + 16'd1;
    assign code[r] = ring_complete_code[r];
    assign detail[r] = ring_complete_detail[r];
  end

  assign log_open = !err_valid_q || log_clear;

  a_pready_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);

  a_pready_run :
  assert property (@(posedge clk) rst_n |-> pready);

  a_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> access);

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      irq == ((irq_status_q & irq_enable_q) != '0));

  a_counter_clear_ring0 :
  assert property (@(posedge clk) disable iff (!rst_n) counter_clear |-> ctrl_write[0]);

  for (genvar r = 0; r < RINGS; r++) begin : g_ring

    // Control
    a_abort_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) abort_q[r] |=> !abort_q[r]);

    a_abort_disables :
    assert property (@(posedge clk) disable iff (!rst_n) abort_q[r] |-> !enable_q[r]);

    a_abort_from_own_ctrl :
    assert property (@(posedge clk) disable iff (!rst_n) abort_q[r] |-> $past(ctrl_write[r]));

    a_layer_switch_hold :
    assert property (@(posedge clk) disable iff (!rst_n) !ctrl_write[r] |=> $stable(
        layer_switch_q[r]
    ));

    // Configuration and pointers
    a_config_closed :
    assert property (@(posedge clk) disable iff (!rst_n) (base_write[r] || size_write[r]) |->
        (!enable_q[r] && !ring_busy[r]));

    a_ring_reset :
    assert property (@(posedge clk) disable iff (!rst_n) ring_reset[r] |=>
        (head_q[r] == '0) && (tail_q[r] == '0));

    a_head_in_ring :
    assert property (@(posedge clk) disable iff (!rst_n) (size_q[r] != '0) |->
        (head_q[r] < size_q[r]));

    a_head_own_complete :
    assert property (@(posedge clk) disable iff (!rst_n) (!ring_complete[r] && !ring_reset[r]) |=>
        $stable(
        head_q[r]
    ));

    a_head_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        (ring_complete[r] && !ring_reset[r] && (size_q[r] != '0)) |=> (head_q[r] == $past(
        head_after[r]
    )));

    a_tail_own_write :
    assert property (@(posedge clk) disable iff (!rst_n) (!tail_write[r] && !ring_reset[r]) |=>
        $stable(
        tail_q[r]
    ));

    // Interrupt bits of this ring
    a_done_sets :
    assert property (@(posedge clk) disable iff (!rst_n) succeeded[r] |=> irq_status_q[2*r]);

    a_error_sets :
    assert property (@(posedge clk) disable iff (!rst_n) failed[r] |=> irq_status_q[2*r+1]);

    a_done_cause :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        irq_status_q[2*r]
    ) |-> $past(
        succeeded[r]
    ));

    a_error_cause :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        irq_status_q[2*r+1]
    ) |-> $past(
        failed[r]
    ));
  end

  // Error log, ring 0 first on a tie
  a_log_ring0 :
  assert property (@(posedge clk) disable iff (!rst_n) (failed[0] && log_open) |=>
      (err_valid_q && !err_ring_q && (err_slot_q == $past(
      head_q[0]
  )) && (err_code_q == $past(
      code[0]
  )) && (err_detail_q == $past(
      detail[0]
  ))));

  a_log_ring1 :
  assert property (@(posedge clk) disable iff (!rst_n) (failed[1] && !failed[0] && log_open) |=>
      (err_valid_q && err_ring_q && (err_slot_q == $past(
      head_q[1]
  )) && (err_code_q == $past(
      code[1]
  )) && (err_detail_q == $past(
      detail[1]
  ))));

  a_log_keeps_first :
  assert property (@(posedge clk) disable iff (!rst_n) (err_valid_q && !log_clear) |=>
      (err_valid_q && $stable(
      {err_ring_q, err_ring_err_q, err_code_q, err_detail_q, err_slot_q}
  )));

  a_log_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) (log_clear && (failed == '0)) |=>
      (!err_valid_q && !err_ring_q && (err_slot_q == '0)));

endmodule

bind sn_csr sn_csr_chk u_sn_csr_chk (.*);
