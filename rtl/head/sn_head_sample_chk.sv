// Assertions for sn_head_sample, bound into every instance
module sn_head_sample_chk
  import sn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic start,
    input logic logit_valid,
    input logic [TOKEN_W-1:0] id,
    input logic row_done,
    input logic [31:0] rand_word,
    input logic [31:0] rand_word1,
    input logic pair_q,
    input logic walk_row,
    input logic choice_valid,
    input logic collecting,
    input logic busy,
    input logic [TOP_K-1:0] list_valid,
    input logic [TOP_K-1:0][LOGIT_W-1:0] list_logit,
    input logic [TOP_K-1:0][TOKEN_W-1:0] list_id,
    input logic [TOP_K-1:0] second_valid,
    input logic [TOP_K-1:0][LOGIT_W-1:0] second_logit,
    input logic [TOP_K-1:0][TOKEN_W-1:0] second_id,
    input logic [SAMPLE_TOTAL_W-1:0] total,
    input logic exp_write,
    input logic [TBL_INDEX_W-1:0] exp_write_index,
    input logic scan_miss
);

  localparam int TOTAL_MAX = TOP_K * 65536;

  logic row_open;
  logic any_logit;
  logic [TOKEN_W-1:0] last_id;
  logic row_active;
  logic [TOP_K-2:0] in_order;
  logic [TOP_K-2:0] second_in_order;

  assign row_active = collecting || busy;

  // Row tracking
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      row_open  <= 1'b0;
      any_logit <= 1'b0;
    end else begin
      if (start) begin
        any_logit <= 1'b0;
      end else if (logit_valid) begin
        any_logit <= 1'b1;
      end
      if (row_done) begin
        row_open <= 1'b1;
      end else if (choice_valid) begin
        row_open <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (logit_valid) begin
      last_id <= id;
    end
  end

  // Input protocol
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n || flush) start |-> !busy);

  a_logit_in_row :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      logit_valid |-> collecting && !start && !row_done);

  a_id_increasing :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (logit_valid && any_logit && !start) |-> (id > last_id));

  a_row_done_in_row :
  assert property (@(posedge clk) disable iff (!rst_n || flush) row_done |-> collecting);

  a_rand_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush) row_active |-> $stable(rand_word));

  // Second row
  a_rand1_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush) (row_active && pair_q) |-> $stable(
      rand_word1
  ));

  a_single_list :
  assert property (@(posedge clk) disable iff (!rst_n || flush) !pair_q |-> (second_valid == '0));

  // Table writes
  a_exp_write_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || flush) exp_write |-> !busy);

  a_exp_write_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      exp_write |-> (exp_write_index < TBL_INDEX_W'(TABLE_ENTRIES)));

  // List order
  for (genvar k = 0; k < TOP_K - 1; k++) begin : g_order
    a_valid_prefix :
    assert property (@(posedge clk) disable iff (!rst_n) list_valid[k+1] |-> list_valid[k]);

    logic signed [LOGIT_W-1:0] upper;
    logic signed [LOGIT_W-1:0] lower;

    assign upper = list_logit[k];
    assign lower = list_logit[k+1];
    assign in_order[k] = (upper > lower) || ((upper == lower) && (list_id[k] < list_id[k+1]));

    a_sorted :
    assert property (@(posedge clk) disable iff (!rst_n) list_valid[k+1] |-> in_order[k]);

    logic signed [LOGIT_W-1:0] second_upper;
    logic signed [LOGIT_W-1:0] second_lower;

    assign second_upper = second_logit[k];
    assign second_lower = second_logit[k+1];
    assign second_in_order[k] = (second_upper > second_lower) ||
        ((second_upper == second_lower) && (second_id[k] < second_id[k+1]));

    a_second_prefix :
    assert property (@(posedge clk) disable iff (!rst_n) second_valid[k+1] |-> second_valid[k]);

    a_second_sorted :
    assert property (@(posedge clk) disable iff (!rst_n) second_valid[k+1] |-> second_in_order[k]);
  end

  // A walk of the second row follows one of the first
  c_second_walk :
  cover property (@(posedge clk) disable iff (!rst_n || flush) choice_valid && walk_row);

  // Choice
  a_total_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy |-> (total <= SAMPLE_TOTAL_W'(TOTAL_MAX)));

  a_choice_after_row :
  assert property (@(posedge clk) disable iff (!rst_n || flush) choice_valid |-> row_open);

  a_choice_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || flush) choice_valid |=> !choice_valid);

  a_no_scan_miss :
  assert property (@(posedge clk) disable iff (!rst_n || flush) !scan_miss);

endmodule

bind sn_head_sample sn_head_sample_chk u_sn_head_sample_chk (.*);
