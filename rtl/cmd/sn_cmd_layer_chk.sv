// Assertions for sn_cmd_layer: issue handshakes, completion waits and the
// ordering of spills and fills against the bank's other writers
module sn_cmd_layer_chk
  import sn_pkg::*;
#(
    parameter  int FFN_ROWS   = BLOCK_MAX,
    localparam int PEND_W     = COUNT_W + 1,
    localparam int SPAN_W     = 8,
    localparam int LONG_SPILL = 64
) (
    input logic clk,
    input logic rst_n,
    input logic halt,
    input op_t op,
    input logic wld_valid,
    input logic wld_ready,
    input logic wld_done,
    input logic tmx_valid,
    input logic tmx_ready,
    input logic tmx_done,
    input logic nrm_valid,
    input logic nrm_ready,
    input logic nrm_done,
    input logic att_valid,
    input logic att_ready,
    input logic att_done,
    input logic head_valid,
    input logic head_ready,
    input logic head_op_done,
    input logic spm_valid,
    input logic spm_ready,
    input logic spm_done,
    input logic bus_wr_idle,
    input logic spill_idle,
    input logic sink_kv_done,
    input logic sink_ffn_done,
    input logic all_idle,
    input logic [PEND_W-1:0] pend_wld,
    input logic [PEND_W-1:0] pend_tmx,
    input logic [PEND_W-1:0] pend_nrm,
    input logic [PEND_W-1:0] pend_att,
    input logic [PEND_W-1:0] pend_head,
    input logic [PEND_W-1:0] pend_kv,
    input logic [PEND_W-1:0] pend_ffn,
    input logic [PEND_W-1:0] pend_fill,
    input logic [PEND_W-1:0] pend_spill
);

  // Valid held with a stable op until taken
  a_wld_held :
  assert property (@(posedge clk) disable iff (!rst_n || halt)
      (wld_valid && !wld_ready) |=> (wld_valid && $stable(
      op
  )));
  a_tmx_held :
  assert property (@(posedge clk) disable iff (!rst_n || halt)
      (tmx_valid && !tmx_ready) |=> (tmx_valid && $stable(
      op
  )));
  a_nrm_held :
  assert property (@(posedge clk) disable iff (!rst_n || halt)
      (nrm_valid && !nrm_ready) |=> (nrm_valid && $stable(
      op
  )));
  a_att_held :
  assert property (@(posedge clk) disable iff (!rst_n || halt)
      (att_valid && !att_ready) |=> (att_valid && $stable(
      op
  )));
  a_head_held :
  assert property (@(posedge clk) disable iff (!rst_n || halt)
      (head_valid && !head_ready) |=> (head_valid && $stable(
      op
  )));
  a_spm_held :
  assert property (@(posedge clk) disable iff (!rst_n || halt)
      (spm_valid && !spm_ready) |=> (spm_valid && $stable(
      op
  )));

  // Nothing issued while a fault is handled
  a_quiet_in_fault :
  assert property (@(posedge clk) disable iff (!rst_n)
      halt |-> !(wld_valid || tmx_valid || nrm_valid || att_valid || head_valid || spm_valid));

  // One operation in flight on the op bus
  a_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {tmx_valid, nrm_valid, att_valid, head_valid, spm_valid}
  ));
  a_tmx_matmul :
  assert property (@(posedge clk) disable iff (!rst_n) tmx_valid |-> (op.kind == OP_MATMUL));

  // Reads of earlier results wait for their completion
  a_nrm_waits :
  assert property (@(posedge clk) disable iff (!rst_n) nrm_valid |-> all_idle);
  a_head_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      (head_valid && op.kind == OP_HEAD) |-> all_idle);
  a_tmx_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      tmx_valid |-> (pend_nrm == '0 && pend_att == '0 && pend_head == '0));
  a_spm_kinds :
  assert property (@(posedge clk) disable iff (!rst_n)
      spm_valid |-> (op.kind == OP_SPILL || op.kind == OP_FILL) && all_idle);

  // A fill reads records only after every spill is out of the bank and
  // written, the F store waits for the spills, and sn_spm holds one
  // operation at a time. The write path is seen idle one cycle before the
  // fill, with no spill open in that cycle.
  a_fill_after_spill :
  assert property (@(posedge clk) disable iff (!rst_n)
      (spm_valid && op.kind == OP_FILL) |-> (spill_idle && $past(
      bus_wr_idle && spill_idle
  )));
  a_ffn_after_spill :
  assert property (@(posedge clk) disable iff (!rst_n)
      (nrm_valid && op.kind == OP_NORM && op.wsel) |-> spill_idle);
  a_spm_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      spm_valid |-> (pend_spill == '0) && (pend_fill == '0));
  a_spill_fill_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(pend_fill != '0 && pend_spill != '0));

  a_table_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wld_valid && op.kind == OP_TBL_JOB) |-> all_idle);

  // Every completion matches an issued operation
  a_done_known :
  assert property (@(posedge clk) disable iff (!rst_n || halt)
      !((wld_done && pend_wld == '0) || (tmx_done && pend_tmx == '0) ||
        (nrm_done && pend_nrm == '0) || (att_done && pend_att == '0) ||
        (head_op_done && pend_head == '0) || (sink_kv_done && pend_kv == '0) ||
        (spm_done && pend_fill == '0 && pend_spill == '0) ||
        (sink_ffn_done && pend_ffn == '0)));

  // Open spill and its rows, tracked from the spm handshake
  logic spill_take;
  logic spill_closing;
  logic spill_open;
  logic [POS_W-1:0] spill_row;
  logic [BCOUNT_W-1:0] spill_count;
  logic [COUNT_W:0] spill_end;
  logic f_store_issue;
  logic kv_issue;
  logic kv_in_spill;
  logic [SPAN_W-1:0] spill_span;
  logic spill_closed;
  logic long_closed;
  logic f_store_released;
  logic f_store_long;

  sn_cmd_spill_track_chk u_spill (
      .clk(clk),
      .rst_n(rst_n),
      .halt(halt),
      .op(op),
      .tmx_valid(tmx_valid),
      .nrm_valid(nrm_valid),
      .spm_valid(spm_valid),
      .spm_ready(spm_ready),
      .spm_done(spm_done),
      .spill_take(spill_take),
      .spill_closing(spill_closing),
      .spill_open(spill_open),
      .spill_row(spill_row),
      .spill_count(spill_count),
      .spill_end(spill_end),
      .f_store_issue(f_store_issue),
      .kv_issue(kv_issue),
      .kv_in_spill(kv_in_spill)
  );

  // Spill length and its close
  always_ff @(posedge clk) begin
    if (!rst_n || halt) begin
      spill_span   <= '0;
      spill_closed <= 1'b0;
      long_closed  <= 1'b0;
    end else begin
      if (spill_take) begin
        spill_span <= '0;
      end else if (spill_open && !spill_closing && spill_span != '1) begin
        spill_span <= spill_span + 1'b1;
      end
      spill_closed <= spill_closing;
      long_closed  <= spill_closing && (spill_span >= SPAN_W'(LONG_SPILL));
    end
  end

  // Operations of the norm unit and the two sinks that have not completed
  logic [PEND_W-1:0] open_nrm;
  logic [PEND_W-1:0] open_kv;
  logic [PEND_W-1:0] open_ffn;
  logic tmx_kv_take;

  assign tmx_kv_take = tmx_valid && tmx_ready && (op.matrix == MAT_K || op.matrix == MAT_V);

  always_ff @(posedge clk) begin
    if (!rst_n || halt) begin
      open_nrm <= '0;
      open_kv  <= '0;
      open_ffn <= '0;
    end else begin
      open_nrm <= open_nrm + PEND_W'(nrm_valid && nrm_ready) - PEND_W'(nrm_done);
      open_kv <= open_kv + PEND_W'(tmx_kv_take) - PEND_W'(sink_kv_done);
      open_ffn <= open_ffn + PEND_W'(tmx_valid && tmx_ready && !tmx_kv_take) -
          PEND_W'(sink_ffn_done);
    end
  end

  // Spill rules that sn_spm relies on. The F store and the F codes lie over
  // the K/V bank, so nothing may write them while a spill reads it.
  a_f_store_outside_spill :
  assert property (@(posedge clk) disable iff (!rst_n || halt) !(spill_open && f_store_issue));
  a_kv_store_outside_spill :
  assert property (@(posedge clk) disable iff (!rst_n || halt)
      !(spill_open && kv_issue && kv_in_spill));
  a_spill_take_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || halt)
      spill_take |-> (open_nrm == '0 && open_kv == '0 && open_ffn == '0));

  // Nearest F store after a long spill: the FFN norm offered in the first
  // cycle after the done, then the first F store operation behind it
  always_ff @(posedge clk) begin
    if (!rst_n || halt || spill_take) begin
      f_store_released <= 1'b0;
      f_store_long <= 1'b0;
    end else if (nrm_valid && op.kind == OP_NORM && op.wsel && spill_closed) begin
      f_store_released <= 1'b1;
      f_store_long <= long_closed;
    end else if (f_store_issue) begin
      f_store_released <= 1'b0;
    end
  end

  c_f_store_after_long_spill :
  cover property (@(posedge clk) disable iff (!rst_n || halt)
      f_store_issue && f_store_released && f_store_long);

endmodule

bind sn_cmd_layer sn_cmd_layer_chk #(.FFN_ROWS(FFN_ROWS)) u_sn_cmd_layer_chk (.*);
