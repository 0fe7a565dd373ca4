// Assertions for sn_tmx_acc, bound into every instance
module sn_tmx_acc_chk (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic s2_valid,
    input logic s2_acc,
    input logic [5:0] s2_row,
    input logic rd2,
    input logic s3_valid,
    input logic s3_acc,
    input logic [5:0] s3_row,
    input logic drain_rd,
    input logic drain_sel,
    input logic [5:0] drain_row,
    input logic [1:0][1:0] state,
    input logic claim_valid,
    input logic claim_acc,
    input logic [sn_pkg::BCOUNT_W-1:0] claim_count,
    input logic queue_ready,
    input logic push,
    input logic [1:0] queue_count,
    input logic epi_valid,
    input logic epi_ready,
    input sn_pkg::epi_beat_t epi_beat
);

  localparam logic [1:0] FREE = 2'd0;
  localparam logic [1:0] BUSY = 2'd1;
  localparam logic [1:0] FULL = 2'd2;

  // Every update lands in its RAM: a stage 2 read never meets the stage 3
  // write of the same RAM, and the drain never meets either
  a_rmw_port :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (rd2 && s3_valid && s2_acc == s3_acc) |-> (s2_row[0] != s3_row[0]));

  a_rmw_buffer :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      s3_valid |-> (state[s3_acc] == BUSY));

  a_read_buffer :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      s2_valid |-> (state[s2_acc] == BUSY));

  a_drain_buffer :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      drain_rd |-> (state[drain_sel] == FULL));

  a_claim_free :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      claim_valid |-> (state[claim_acc] == FREE));

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n || flush) push |-> queue_ready);

  a_epi_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (epi_valid && !epi_ready) |=> (epi_valid && $stable(
      epi_beat.tags.last
  ) && $stable(
      epi_beat.tags.row
  )));

  c_odd_block :
  cover property (@(posedge clk) disable iff (!rst_n || flush) claim_valid && claim_count[0]);

endmodule

bind sn_tmx_acc sn_tmx_acc_chk u_sn_tmx_acc_chk (.*);
