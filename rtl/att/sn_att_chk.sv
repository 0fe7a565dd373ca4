// Assertions for sn_att: lockstep heads, weight queue flow, divider handshake
module sn_att_chk #(
    parameter int C_CAP = sn_pkg::C_MAX,
    localparam int HEADS = sn_pkg::ATT_HEADS,
    localparam int LINE_COUNT_W = sn_pkg::POS_W + 1,
    localparam int OUT_DEPTH = 2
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
    input logic [$clog2(OUT_DEPTH+1)-1:0] out_count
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

endmodule

bind sn_att sn_att_chk #(.C_CAP(C_CAP)) u_sn_att_chk (.*);
