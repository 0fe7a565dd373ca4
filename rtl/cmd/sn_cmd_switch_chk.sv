// Cover points of the session switch: boundary kinds, tables and aborts
module sn_cmd_switch_chk
  import sn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic run_sel,
    input logic [RINGS-1:0] fault,
    input logic [RINGS-1:0] aborted,
    input logic [RINGS-1:0] scoring,

    // Boundaries and starts
    input logic park,
    input logic job_bnd_req,
    input logic layer_bnd_req,
    input logic final_next,
    input logic resume_free,
    input logic start_swap,
    input logic table_take,

    // Switch steps
    input logic at_drain,
    input logic at_save,
    input logic at_save_wait,
    input logic at_save_end,
    input logic at_swap,
    input logic at_shape,
    input logic at_shape_wait,
    input logic at_tables,
    input logic at_tables_wait,
    input logic at_restore,
    input logic at_restore_wait,
    input logic at_resume,
    input logic at_back
);

  logic [RINGS-1:0] fault_q;
  logic [RINGS-1:0] abort_new;
  logic before_swap;
  logic abort_any;
  logic abort_running;

  always_ff @(posedge clk) begin
    if (!rst_n) fault_q <= '0;
    else fault_q <= fault;
  end

  // An ABORT reaches the scheduler in the cycle its collector's fault rises.
  // Up to the swap both rings take part in the switch. After it the
  // outgoing ring is parked, and its abort no longer touches the switch.
  assign abort_new = fault & ~fault_q & aborted;
  assign before_swap = at_drain || at_save || at_save_wait || at_save_end || at_swap;
  assign abort_any = abort_new != '0;
  assign abort_running = abort_new[run_sel];

  // Switch at each boundary kind
  c_switch_step_end :
  cover property (@(posedge clk) disable iff (!rst_n) park && job_bnd_req && !scoring[run_sel]);
  c_switch_window_end :
  cover property (@(posedge clk) disable iff (!rst_n) park && job_bnd_req && scoring[run_sel]);
  c_switch_layer_start :
  cover property (@(posedge clk) disable iff (!rst_n) park && layer_bnd_req && !final_next);
  c_switch_final_norm :
  cover property (@(posedge clk) disable iff (!rst_n) park && layer_bnd_req && final_next);
  c_resume_at_job_end :
  cover property (@(posedge clk) disable iff (!rst_n) resume_free);
  c_start_at_swap :
  cover property (@(posedge clk) disable iff (!rst_n) start_swap);

  // Table reload
  c_table_reload :
  cover property (@(posedge clk) disable iff (!rst_n) table_take);

  // Abort at each step
  c_abort_in_drain :
  cover property (@(posedge clk) disable iff (!rst_n) at_drain && abort_any);
  c_abort_in_save :
  cover property (@(posedge clk) disable iff (!rst_n) at_save && abort_any);
  c_abort_in_save_wait :
  cover property (@(posedge clk) disable iff (!rst_n) at_save_wait && abort_any);
  c_abort_in_save_end :
  cover property (@(posedge clk) disable iff (!rst_n) at_save_end && abort_any);
  c_abort_in_swap :
  cover property (@(posedge clk) disable iff (!rst_n) at_swap && abort_any);
  c_abort_in_shape :
  cover property (@(posedge clk) disable iff (!rst_n) at_shape && abort_running);
  c_abort_in_shape_wait :
  cover property (@(posedge clk) disable iff (!rst_n) at_shape_wait && abort_running);
  c_abort_in_tables :
  cover property (@(posedge clk) disable iff (!rst_n) at_tables && abort_running);
  c_abort_in_tables_wait :
  cover property (@(posedge clk) disable iff (!rst_n) at_tables_wait && abort_running);
  c_abort_in_restore :
  cover property (@(posedge clk) disable iff (!rst_n) at_restore && abort_running);
  c_abort_in_restore_wait :
  cover property (@(posedge clk) disable iff (!rst_n) at_restore_wait && abort_running);
  c_abort_in_resume :
  cover property (@(posedge clk) disable iff (!rst_n) at_resume && abort_running);
  c_abort_in_back :
  cover property (@(posedge clk) disable iff (!rst_n) at_back && abort_running);

  // The incoming ring aborted before the swap, so the outgoing one goes on
  c_incoming_gone :
  cover property (@(posedge clk) disable iff (!rst_n)
      before_swap && abort_new[!run_sel] && !abort_new[run_sel]);

endmodule

// The job loops and fault collectors sit beside the scheduler in sn_cmd, so
// their scoring flags and fault codes are reached through sn_cmd by name.
bind sn_cmd_sched sn_cmd_switch_chk u_sn_cmd_switch_chk (
    .clk(clk),
    .rst_n(rst_n),
    .run_sel(run_sel),
    .fault(fault),
    .aborted({sn_cmd.f_code[1] == CODE_ABORTED, sn_cmd.f_code[0] == CODE_ABORTED}),
    .scoring({sn_cmd.g_ses[1].u_job.scoring, sn_cmd.g_ses[0].u_job.scoring}),
    .park(park),
    .job_bnd_req(job_bnd_req),
    .layer_bnd_req(layer_bnd_req),
    .final_next(park_ctx[LAYER_W+2*COUNT_W+2]),
    .resume_free((sw == SW_IDLE) && free_any && !start_req[free_pick]),
    .start_swap((sw == SW_SWAP) && (start_gnt != '0)),
    .table_take(sw_wld_valid && wld_ready),
    .at_drain(sw == SW_DRAIN),
    .at_save(sw == SW_SAVE),
    .at_save_wait(sw == SW_SAVE_WAIT),
    .at_save_end(sw == SW_SAVE_END),
    .at_swap(sw == SW_SWAP),
    .at_shape(sw == SW_SHAPE),
    .at_shape_wait(sw == SW_SHAPE_WAIT),
    .at_tables(sw == SW_TBL),
    .at_tables_wait(sw == SW_TBL_WAIT),
    .at_restore(sw == SW_RESTORE),
    .at_restore_wait(sw == SW_RESTORE_WAIT),
    .at_resume(sw == SW_RESUME),
    .at_back(sw == SW_BACK)
);
