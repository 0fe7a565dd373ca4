// Assertions for sn_att: bank slots read, lockstep heads, weight queue flow,
// divider handshake
module sn_att_chk #(
    parameter int C_CAP = sn_pkg::C_MAX,
    localparam int HEADS = sn_pkg::ATT_HEADS,
    localparam int LINE_COUNT_W = sn_pkg::POS_W + 1,
    localparam int OUT_DEPTH = 2,
    localparam int HEAD_DIM = sn_pkg::HEAD_DIM,
    localparam int QUO_W = 22
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic [HEADS-1:0] score_valid,
    input logic [HEADS-1:0] weight_valid,
    input logic [HEADS-1:0] acc_valid,
    input logic weight_room,
    input logic weight_ready,
    input logic weight_pop,
    input logic send_busy,
    input logic send_fire,
    input logic [1:0] send_head,
    input logic [1:0] send_beat,
    input logic clear,
    input logic [LINE_COUNT_W-1:0] positions,
    input logic [LINE_COUNT_W-1:0] scores_written,
    input logic [LINE_COUNT_W-1:0] lines_done,
    input logic [$clog2(OUT_DEPTH+1)-1:0] out_count,
    input logic [HEADS-1:0] exp_last,
    input logic [HEADS-1:0] exp_beyond,
    input logic [HEADS-1:0] dequant_valid,
    input logic signed [QUO_W-1:0] quotient[HEADS][HEAD_DIM],
    input logic attend_take,
    input logic attend_seq,
    input logic [sn_pkg::POS_W-1:0] attend_row,
    input logic [sn_pkg::COUNT_W-1:0] job_c,
    input logic kv_valid,
    input logic [sn_pkg::POS_W-1:0] kv_slot
);

  // Bank slots of the query's own sequence, up to the query row
  logic query_seq;
  logic [sn_pkg::POS_W-1:0] query_row;
  logic [sn_pkg::COUNT_W-1:0] seq_first;
  logic [sn_pkg::COUNT_W-1:0] seq_end;

  always_ff @(posedge clk) begin
    if (attend_take) begin
      query_seq <= attend_seq;
      query_row <= attend_row;
    end
  end

  assign seq_first = query_seq ? job_c : '0;
  assign seq_end   = query_seq ? sn_pkg::COUNT_W'(2 * job_c) : job_c;

  a_query_in_seq :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      attend_take |->
      ((attend_seq ? job_c : '0) <= sn_pkg::COUNT_W'(attend_row)) &&
      (sn_pkg::COUNT_W'(attend_row) < (attend_seq ? 2 * job_c : job_c)));

  a_kv_in_seq :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      kv_valid |-> (seq_first <= sn_pkg::COUNT_W'(kv_slot)) &&
      (sn_pkg::COUNT_W'(kv_slot) < seq_end));

  a_kv_causal :
  assert property (@(posedge clk) disable iff (!rst_n || flush) kv_valid |-> (kv_slot <= query_row));

  c_seq1_first :
  cover property (@(posedge clk) disable iff (!rst_n || flush)
      attend_take && attend_seq && (sn_pkg::COUNT_W'(attend_row) == job_c));

  // The four head pipelines run in lockstep
  a_scores_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) (score_valid == '0) || (&score_valid));

  a_weights_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) (weight_valid == '0) || (&weight_valid));

  a_lines_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) (acc_valid == '0) || (&acc_valid));

  // A weight is queued before its V line returns, and the queue never overflows
  a_weight_room :
  assert property (@(posedge clk) disable iff (!rst_n || flush) weight_valid[0] |-> weight_room);

  a_weight_ready :
  assert property (@(posedge clk) disable iff (!rst_n || flush) weight_pop |-> weight_ready);

  // Divider request held until taken
  a_send_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (send_busy && !send_fire) |=> (send_busy && $stable(
      send_head
  ) && $stable(
      send_beat
  )));

  // Numerators are cleared only after the divider has taken them
  a_clear_after_send :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> !send_busy);

  a_scores_bound :
  assert property (@(posedge clk) disable iff (!rst_n) scores_written <= positions);

  a_lines_bound :
  assert property (@(posedge clk) disable iff (!rst_n) lines_done <= positions);

  a_out_bound :
  assert property (@(posedge clk) disable iff (!rst_n) out_count <= 2'(OUT_DEPTH));

  // EXP index j of 1024 taken from the register, and j past 1024 zeroed
  c_exp_last :
  cover property (@(posedge clk) disable iff (!rst_n || flush) exp_last != '0);

  c_exp_beyond :
  cover property (@(posedge clk) disable iff (!rst_n || flush) exp_beyond != '0);

  // Dequantized K or V value clamped. Stage 5 of each head holds the
  // quotients that stage 6 clamps.
  logic dequant_clamp;

  always_comb begin
    dequant_clamp = 1'b0;
    for (int head = 0; head < HEADS; head++) begin
      for (int lane = 0; lane < HEAD_DIM; lane++) begin
        if (dequant_valid[head] && ((quotient[head][lane] > QUO_W'(sn_pkg::ACT_MAX)) ||
                                    (quotient[head][lane] < QUO_W'(sn_pkg::ACT_MIN)))) begin
          dequant_clamp = 1'b1;
        end
      end
    end
  end

  c_dequant_clamp :
  cover property (@(posedge clk) disable iff (!rst_n || flush) dequant_clamp);

endmodule

bind sn_att sn_att_chk #(
    .C_CAP(C_CAP)
) u_sn_att_chk (
    .exp_last({
      g_head[3].u_weight.out_valid && g_head[3].u_weight.last_q2,
      g_head[2].u_weight.out_valid && g_head[2].u_weight.last_q2,
      g_head[1].u_weight.out_valid && g_head[1].u_weight.last_q2,
      g_head[0].u_weight.out_valid && g_head[0].u_weight.last_q2
    }),
    .exp_beyond({
      g_head[3].u_weight.out_valid && g_head[3].u_weight.beyond_q2,
      g_head[2].u_weight.out_valid && g_head[2].u_weight.beyond_q2,
      g_head[1].u_weight.out_valid && g_head[1].u_weight.beyond_q2,
      g_head[0].u_weight.out_valid && g_head[0].u_weight.beyond_q2
    }),
    .dequant_valid({
      g_head[3].u_head.valid_q[5],
      g_head[2].u_head.valid_q[5],
      g_head[1].u_head.valid_q[5],
      g_head[0].u_head.valid_q[5]
    }),
    .quotient(
    '{
        g_head[0].u_head.quotient,
        g_head[1].u_head.quotient,
        g_head[2].u_head.quotient,
        g_head[3].u_head.quotient
    }
    ),
    .attend_take(start),
    .attend_seq(op.op.seq),
    .attend_row(op.op.row),
    .job_c(job.job.c),
    .kv_valid(kv_rd.req_valid),
    .kv_slot(kv_rd.req_pos),
    .*
);

