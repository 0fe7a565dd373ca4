// Assertions for sn_att: lockstep heads, weight queue flow, divider handshake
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
    input logic signed [QUO_W-1:0] quotient[HEADS][HEAD_DIM]
);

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
    .*
);

