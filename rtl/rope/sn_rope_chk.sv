// Assertions for sn_rope
module sn_rope_chk #(
    parameter int DEPTH = 8,
    parameter int OCC_W = 4,
    parameter int EPI_W
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic in_valid,
    input logic in_ready,
    input logic [EPI_W-1:0] in_data,
    input logic in_rotated,
    input logic [1:0] in_word,
    input logic out_valid,
    input logic out_ready,
    input logic [EPI_W-1:0] out_data,
    input logic out_rotated,
    input logic [1:0] out_word,
    input logic [OCC_W-1:0] occupancy,
    input logic out_push,
    input logic out_in_ready,
    input logic [OCC_W-1:0] out_count,
    input logic table_read,
    input logic table_write,
    input logic [sn_pkg::COUNT_W-1:0] job_c,
    input logic job_batched,
    input logic in_seq,
    input logic [sn_pkg::POS_W-1:0] in_row,
    input logic head_seq,
    input logic [sn_pkg::POS_W-1:0] head_row,
    input logic [sn_pkg::POS_W-1:0] head_pos
);

  a_in_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (in_valid && !in_ready) |=> (in_valid && $stable(
      in_data
  )));

  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (out_valid && !out_ready) |=> (out_valid && $stable(
      out_data
  )));

  a_occupancy_bound :
  assert property (@(posedge clk) disable iff (!rst_n || flush) occupancy <= OCC_W'(DEPTH));

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n || flush) out_push |-> out_in_ready);

  a_out_within_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n || flush) out_count <= occupancy);

  a_table_port :
  assert property (@(posedge clk) disable iff (!rst_n || flush) !(table_read && table_write));

  // Q and K heads are four beats, words 0 to 3, on both sides
  logic [1:0] in_expected;
  logic [1:0] out_expected;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      in_expected  <= '0;
      out_expected <= '0;
    end else begin
      if (in_valid && in_ready && in_rotated) begin
        in_expected <= in_expected + 1'b1;
      end
      if (out_valid && out_ready && out_rotated) begin
        out_expected <= out_expected + 1'b1;
      end
    end
  end

  a_in_grouping :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (in_valid && in_rotated) |-> (in_word == in_expected));

  a_out_grouping :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (out_valid && out_rotated) |-> (out_word == out_expected));

  // Rows of a batched job stay inside their own sequence, so every
  // position is below C
  a_in_seq_batched :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (in_valid && in_seq) |-> job_batched);

  a_in_seq_rows :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (in_valid && job_batched) |->
      ((in_seq ? job_c : '0) <= sn_pkg::COUNT_W'(in_row)) &&
      (sn_pkg::COUNT_W'(in_row) < (in_seq ? 2 * job_c : job_c)));

  // The table is read at the position of the beat at the head of the buffer
  a_table_position :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      table_read |-> (head_pos == head_row - (head_seq ? sn_pkg::POS_W'(job_c) : '0)));

  c_seq1_rotated :
  cover property (@(posedge clk) disable iff (!rst_n || flush)
      table_read && head_seq && (head_pos != head_row));

endmodule

bind sn_rope sn_rope_chk #(
    .DEPTH(DEPTH),
    .OCC_W(OCC_W),
    .EPI_W($bits(sn_pkg::epi_beat_t))
) u_sn_rope_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .in_valid(epi_in.valid),
    .in_ready(epi_in.ready),
    .in_data(epi_in.beat),
    .in_rotated(epi_in.beat.tags.matrix inside {sn_pkg::MAT_Q, sn_pkg::MAT_K}),
    .in_word(epi_in.beat.tags.col[4:3]),
    .out_valid(epi_out.valid),
    .out_ready(epi_out.ready),
    .out_data(epi_out.beat),
    .out_rotated(epi_out.beat.tags.matrix inside {sn_pkg::MAT_Q, sn_pkg::MAT_K}),
    .out_word(epi_out.beat.tags.col[4:3]),
    .occupancy(occupancy),
    .out_push(out_push),
    .out_in_ready(out_in_ready),
    .out_count(out_count),
    .table_read(table_read),
    .table_write(cos_we || sin_we),
    .job_c(job.job.c),
    .job_batched(job.job.batched),
    .in_seq(epi_in.beat.tags.seq),
    .in_row(epi_in.beat.tags.row),
    .head_seq(head.tags.seq),
    .head_row(head.tags.row),
    .head_pos(buffer_pos[read_ptr])
);
