// Assertions for the sequences of a batched job: every operation stays in the
// rows of the sequences it names, a sequence that has dropped out is named by
// no operation, and a step with both sequences live takes both tokens from
// one head operation. The job loop counts tokens by write issue order, and
// sn_dma's response source must agree with it where it names a sequence.
module sn_cmd_seq_chk
  import sn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic batched,
    input logic [COUNT_W-1:0] window,
    input logic [SEQS-1:0] live,
    input logic sw_bus,

    // Operations offered to the units
    input logic wld_valid,
    input op_t  wld_op,
    input logic tmx_valid,
    input op_t  tmx_op,
    input logic nrm_valid,
    input op_t  nrm_op,
    input logic att_valid,
    input op_t  att_op,
    input logic head_valid,
    input logic head_ready,
    input op_t  head_op,
    input logic spm_valid,
    input op_t  spm_op,

    // Runs of the layer sequencer
    input logic run_start,
    input logic run_done,
    input logic run_batched,
    input logic run_sel,
    input logic [SEQS-1:0] run_decode,

    // Token write responses
    input logic resp_token,
    input src_e resp_src,
    input logic resp_seq
);

  // Rows row to row + count - 1 lie in sequence seq's X rows
  function automatic logic owns(input logic seq, input logic [POS_W-1:0] row,
                                input logic [BCOUNT_W-1:0] count);
    logic [COUNT_W:0] first;
    logic [COUNT_W:0] row_end;
    first   = seq ? (COUNT_W + 1)'(window) : '0;
    row_end = (COUNT_W + 1)'(row) + (COUNT_W + 1)'(count);
    return (count != '0) && ((COUNT_W + 1)'(row) >= first) &&
        (row_end <= first + (COUNT_W + 1)'(window));
  endfunction

  // The ranges of a matmul: split rows of sequence 0 from row, then the rest
  // of sequence 1 from row1, or one range of sequence seq
  function automatic logic matmul_owns(input op_t op);
    if (op.split == '0) return owns(op.seq, op.row, op.count);
    return !op.seq && (op.split < op.count) && owns(
        1'b0, op.row, op.split
    ) && owns(
        1'b1, op.row1, op.count - op.split
    );
  endfunction

  // Sequences an operation names
  function automatic logic [SEQS-1:0] named(input op_t op);
    logic [SEQS-1:0] seqs;
    seqs = '0;
    case (op.kind)
      OP_EMBED, OP_NORM, OP_ATTEND, OP_SPILL, OP_FILL, OP_SAVE, OP_RESTORE: seqs[op.seq] = 1'b1;
      OP_MATMUL: begin
        seqs[op.seq] = 1'b1;
        if (op.split != '0) seqs[1] = 1'b1;
      end
      OP_HEAD: begin
        if (op.count == BCOUNT_W'(2)) seqs = 2'b11;
        else seqs[op.seq] = 1'b1;
      end
      default: ;
    endcase
    return seqs;
  endfunction

  logic spm_rows;
  logic head_take;
  logic [RINGS-1:0][1:0] heads;

  assign spm_rows = (spm_op.kind == OP_SPILL) || (spm_op.kind == OP_FILL) ||
      (spm_op.kind == OP_SAVE) || (spm_op.kind == OP_RESTORE);
  assign head_take = head_valid && head_ready && (head_op.kind == OP_HEAD);

  // Own rows, every operation kind that names X rows
  a_embed_own :
  assert property (@(posedge clk) disable iff (!rst_n)
      (head_valid && head_op.kind == OP_EMBED) |-> owns(
      head_op.seq, head_op.row, BCOUNT_W'(1)
  ));
  a_norm_own :
  assert property (@(posedge clk) disable iff (!rst_n)
      (nrm_valid && nrm_op.kind == OP_NORM) |-> owns(
      nrm_op.seq, nrm_op.row, nrm_op.count
  ));
  a_matmul_own :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tmx_valid && tmx_op.kind == OP_MATMUL) |-> matmul_owns(
      tmx_op
  ));
  a_loader_matmul_own :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wld_valid && !sw_bus && wld_op.kind == OP_MATMUL) |-> matmul_owns(
      wld_op
  ));
  a_attend_own :
  assert property (@(posedge clk) disable iff (!rst_n)
      (att_valid && att_op.kind == OP_ATTEND) |-> owns(
      att_op.seq, att_op.row, BCOUNT_W'(1)
  ));
  a_spm_own :
  assert property (@(posedge clk) disable iff (!rst_n) (spm_valid && spm_rows) |-> owns(
      spm_op.seq, spm_op.row, spm_op.count
  ));

  // A sequence that has dropped out is named by nothing
  a_live_loader :
  assert property (@(posedge clk) disable iff (!rst_n) (wld_valid && !sw_bus) |-> ((named(
      wld_op
  ) & ~live) == '0));
  a_live_tmx :
  assert property (@(posedge clk) disable iff (!rst_n) tmx_valid |-> ((named(
      tmx_op
  ) & ~live) == '0));
  a_live_nrm :
  assert property (@(posedge clk) disable iff (!rst_n) nrm_valid |-> ((named(
      nrm_op
  ) & ~live) == '0));
  a_live_att :
  assert property (@(posedge clk) disable iff (!rst_n) att_valid |-> ((named(
      att_op
  ) & ~live) == '0));
  a_live_head :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> ((named(
      head_op
  ) & ~live) == '0));
  a_live_spm :
  assert property (@(posedge clk) disable iff (!rst_n) spm_valid |-> ((named(
      spm_op
  ) & ~live) == '0));

  // Jobs of one sequence name sequence 0 alone
  a_single_tmx :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tmx_valid && !batched) |-> (!tmx_op.seq && tmx_op.split == '0));
  a_single_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      (head_valid && !batched) |-> (!head_op.seq && head_op.count != BCOUNT_W'(2)));
  a_single_spm :
  assert property (@(posedge clk) disable iff (!rst_n) (spm_valid && !batched) |-> !spm_op.seq);

  // Head operations of each session's current batched run
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      heads <= '0;
    end else begin
      if (run_start) heads[run_sel] <= '0;
      if (head_take && heads[run_sel] != '1) heads[run_sel] <= heads[run_sel] + 1'b1;
    end
  end

  // One head operation per batched run, for both rows when both are live
  a_head_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      (head_take && batched) |-> (heads[run_sel] == '0));
  a_head_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      (head_take && batched && live == 2'b11) |-> (head_op.count == BCOUNT_W'(2)));
  a_head_ran :
  assert property (@(posedge clk) disable iff (!rst_n)
      (run_done && run_batched) |-> (heads[run_sel] == 2'd1));

  // Token responses of the sequence the job loop counts them for
  a_resp_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      (resp_token && resp_src != SRC_SHARED) |-> (resp_src == (resp_seq ? SRC_SEQ1 : SRC_SEQ0)));

  // Both sequences in a cached decode share the head pass
  c_pair_decode_head :
  cover property (@(posedge clk) disable iff (!rst_n)
      head_take && batched && run_decode == 2'b11 && head_op.count == BCOUNT_W'(2));
  c_decode_beside_prefill :
  cover property (@(posedge clk) disable iff (!rst_n)
      head_take && batched && live == 2'b11 && ^run_decode);
  c_one_left :
  cover property (@(posedge clk) disable iff (!rst_n) head_take && batched && live != 2'b11);

endmodule

bind sn_cmd sn_cmd_seq_chk u_sn_cmd_seq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .batched(shape.batched),
    .window(shape.c),
    .live(run_sel ? g_ses[1].u_job.live : g_ses[0].u_job.live),
    .sw_bus(sw_bus),
    .wld_valid(op_wld.valid),
    .wld_op(op_wld.op),
    .tmx_valid(op_tmx.valid),
    .tmx_op(op_tmx.op),
    .nrm_valid(op_nrm.valid),
    .nrm_op(op_nrm.op),
    .att_valid(op_att.valid),
    .att_op(op_att.op),
    .head_valid(op_head.valid),
    .head_ready(op_head.ready),
    .head_op(op_head.op),
    .spm_valid(op_spm.valid),
    .spm_op(op_spm.op),
    .run_start(u_layer.rows_load && !layer_resume),
    .run_done(run_done),
    .run_batched(u_layer.batched),
    .run_sel(run_sel),
    .run_decode(u_layer.seq_decode),
    .resp_token(dma_ctl.resp_token),
    .resp_src(dma_ctl.resp_src),
    .resp_seq(run_sel ? g_ses[1].u_job.resp_seq : g_ses[0].u_job.resp_seq)
);
