// Assertions for sn_ffn
module sn_ffn_chk
  import sn_pkg::*;
#(
    parameter int DEPTH = 16,
    parameter int OCC_W = 5,
    parameter int EPI_W,
    parameter int RD_W  = 2 + POS_W + VWORD_W,
    parameter int WR_W  = 2 + POS_W + VWORD_W + LANES * ACT_W
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic in_valid,
    input logic in_ready,
    input logic [EPI_W-1:0] in_data,
    input logic gate_in,
    input logic up_in,
    input logic rd_valid,
    input logic rd_ready,
    input logic [RD_W-1:0] rd_data,
    input logic wr_valid,
    input logic wr_ready,
    input logic [WR_W-1:0] wr_data,
    input logic wr_last,
    input logic last_done,
    input logic [OCC_W-1:0] occupancy,
    input logic accept,
    input logic pending_in_ready,
    input logic [OCC_W-1:0] pending_count,
    input logic rsp_valid,
    input logic old_in_ready,
    input logic [OCC_W-1:0] old_count,
    input logic write_push,
    input logic write_in_ready,
    input logic [OCC_W-1:0] write_count,
    input logic table_we,
    input logic table_read,
    input logic residual_issue,
    input logic [LANES-1:0][ACT_W-1:0] residual_new,
    input logic [LANES-1:0][ACT_W-1:0] residual_old
);

  // Held streams
  a_in_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (in_valid && !in_ready) |=> (in_valid && $stable(
      in_data
  )));

  a_rd_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (rd_valid && !rd_ready) |=> (rd_valid && $stable(
      rd_data
  )));

  a_wr_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (wr_valid && !wr_ready) |=> (wr_valid && $stable(
      wr_data
  )));

  // FIFO room comes from the occupancy count
  a_occupancy_bound :
  assert property (@(posedge clk) disable iff (!rst_n || flush) occupancy <= OCC_W'(DEPTH));

  a_pending_room :
  assert property (@(posedge clk) disable iff (!rst_n || flush) accept |-> pending_in_ready);

  a_old_room :
  assert property (@(posedge clk) disable iff (!rst_n || flush) rsp_valid |-> old_in_ready);

  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n || flush) write_push |-> write_in_ready);

  a_counts :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (pending_count <= occupancy) && (write_count <= occupancy) && (old_count <= pending_count));

  // Table loads never meet a drain
  a_table_port :
  assert property (@(posedge clk) disable iff (!rst_n || flush) !(table_we && table_read));

  // Gate and up beats alternate
  logic after_gate;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      after_gate <= 1'b0;
    end else if (in_valid && in_ready) begin
      after_gate <= gate_in;
    end
  end

  a_gate_up_pairs :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      in_valid |-> (after_gate ? up_in : !up_in));

  a_last_done :
  assert property (@(posedge clk) disable iff (!rst_n || flush) last_done |-> $past(
      wr_valid && wr_ready && wr_last
  ));

  // Residual sums beyond the activation range
  function automatic logic signed [ACT_W:0] residual_sum(input logic [ACT_W-1:0] a,
                                                         input logic [ACT_W-1:0] b);
    return $signed({a[ACT_W-1], a}) + $signed({b[ACT_W-1], b});
  endfunction

  logic residual_high;
  logic residual_low;

  always_comb begin
    residual_high = 1'b0;
    residual_low  = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (residual_sum(residual_new[lane], residual_old[lane]) > (ACT_W + 1)'(ACT_MAX)) begin
        residual_high = 1'b1;
      end
      if (residual_sum(residual_new[lane], residual_old[lane]) < (ACT_W + 1)'(ACT_MIN)) begin
        residual_low = 1'b1;
      end
    end
  end

  c_residual_max :
  cover property (@(posedge clk) disable iff (!rst_n || flush) residual_issue && residual_high);

  c_residual_min :
  cover property (@(posedge clk) disable iff (!rst_n || flush) residual_issue && residual_low);

endmodule

bind sn_ffn sn_ffn_chk #(
    .DEPTH(DEPTH),
    .OCC_W(OCC_W),
    .EPI_W($bits(sn_pkg::epi_beat_t))
) u_sn_ffn_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .in_valid(epi_in.valid),
    .in_ready(epi_in.ready),
    .in_data(epi_in.beat),
    .gate_in(epi_in.beat.tags.matrix == sn_pkg::MAT_GATE),
    .up_in(epi_in.beat.tags.matrix == sn_pkg::MAT_UP),
    .rd_valid(vec_rd.req_valid),
    .rd_ready(vec_rd.req_ready),
    .rd_data({vec_rd.req_region, vec_rd.req_row, vec_rd.req_word}),
    .wr_valid(vec_wr.valid),
    .wr_ready(vec_wr.ready),
    .wr_data({vec_wr.region, vec_wr.row, vec_wr.word, vec_wr.data}),
    .wr_last(write_head.last),
    .last_done(sink.last_done),
    .occupancy(occupancy),
    .accept(accept),
    .pending_in_ready(pending_in_ready),
    .pending_count(pending_count),
    .rsp_valid(vec_rd.rsp_valid),
    .old_in_ready(old_in_ready),
    .old_count(old_count),
    .write_push(write_push),
    .write_in_ready(write_in_ready),
    .write_count(write_count),
    .table_we(table_we),
    .table_read(table_read),
    .residual_issue(issue && is_residual(pending.matrix)),
    .residual_new(pending.value),
    .residual_old(old_value)
);
