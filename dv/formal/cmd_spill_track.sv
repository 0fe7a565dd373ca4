// Unit rules, spill rules and induction invariants for the sequencer proof
module cmd_spill_track
  import sn_pkg::*;
#(
    localparam int PEND_W = COUNT_W + 1,
    localparam int GAP_W  = 4
) (
    input logic clk,
    input logic rst_n,
    input logic halt,
    input logic run_valid,
    input logic [COUNT_W-1:0] run_rows,
    input logic [COUNT_W-1:0] run_head_first,
    input logic [LAYER_W:0] layers,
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
    input logic sink_kv_done,
    input logic sink_ffn_done,

    input logic [4:0] state,
    input logic [1:0] phase,
    input logic [COUNT_W-1:0] rows,
    input logic [COUNT_W-1:0] last_row,
    input logic [COUNT_W-1:0] block_first,
    input logic [BCOUNT_W-1:0] block_rows,
    input logic [COUNT_W-1:0] remaining,
    input logic last_block,
    input logic decode,
    input logic spill_en,
    input logic wld_taken,
    input logic tmx_taken,
    input logic [PEND_W-1:0] pend_wld,
    input logic [PEND_W-1:0] pend_tmx,
    input logic [PEND_W-1:0] pend_nrm,
    input logic [PEND_W-1:0] pend_att,
    input logic [PEND_W-1:0] pend_head,
    input logic [PEND_W-1:0] pend_kv,
    input logic [PEND_W-1:0] pend_ffn,
    input logic [PEND_W-1:0] pend_fill,
    input logic [PEND_W-1:0] pend_spill,
    input logic all_idle,
    input logic vector_idle,
    input logic spill_idle,
    input logic batched,
    input logic second
);

  // Job shape within the descriptor's limits, static while the job runs
  logic shape_seen = 1'b0;
  logic [LAYER_W:0] layers_q;

  always_ff @(posedge clk) begin
    shape_seen <= 1'b1;
    layers_q   <= layers;
  end

  assume property (@(posedge clk) (layers != '0) && (layers <= (LAYER_W + 1)'(L_MAX)));
  assume property (@(posedge clk) !shape_seen || layers == layers_q);
  assume property (@(posedge clk)
      !run_valid || ((run_rows != '0) && (run_rows <= COUNT_W'(C_MAX)) &&
                     (run_head_first < run_rows)));

  // Handshakes
  logic wld_take;
  logic tmx_take;
  logic nrm_take;
  logic att_take;
  logic head_take;
  logic spm_take;
  logic kv_take;
  logic ffn_take;

  assign wld_take  = wld_valid && wld_ready;
  assign tmx_take  = tmx_valid && tmx_ready;
  assign nrm_take  = nrm_valid && nrm_ready;
  assign att_take  = att_valid && att_ready;
  assign head_take = head_valid && head_ready;
  assign spm_take  = spm_valid && spm_ready;
  assign kv_take   = tmx_take && (op.matrix == MAT_K || op.matrix == MAT_V);
  assign ffn_take  = tmx_take && !(op.matrix == MAT_K || op.matrix == MAT_V);

  // Operations held by each unit and sink, emptied by a fault's flush
  logic [PEND_W-1:0] held_wld;
  logic [PEND_W-1:0] held_tmx;
  logic [PEND_W-1:0] held_nrm;
  logic [PEND_W-1:0] held_att;
  logic [PEND_W-1:0] held_head;
  logic [PEND_W-1:0] held_spm;
  logic [PEND_W-1:0] held_kv;
  logic [PEND_W-1:0] held_ffn;

  always_ff @(posedge clk) begin
    if (!rst_n || halt) begin
      held_wld  <= '0;
      held_tmx  <= '0;
      held_nrm  <= '0;
      held_att  <= '0;
      held_head <= '0;
      held_spm  <= '0;
      held_kv   <= '0;
      held_ffn  <= '0;
    end else begin
      held_wld  <= held_wld + PEND_W'(wld_take) - PEND_W'(wld_done);
      held_tmx  <= held_tmx + PEND_W'(tmx_take) - PEND_W'(tmx_done);
      held_nrm  <= held_nrm + PEND_W'(nrm_take) - PEND_W'(nrm_done);
      held_att  <= held_att + PEND_W'(att_take) - PEND_W'(att_done);
      held_head <= held_head + PEND_W'(head_take) - PEND_W'(head_op_done);
      held_spm  <= held_spm + PEND_W'(spm_take) - PEND_W'(spm_done);
      held_kv   <= held_kv + PEND_W'(kv_take) - PEND_W'(sink_kv_done);
      held_ffn  <= held_ffn + PEND_W'(ffn_take) - PEND_W'(sink_ffn_done);
    end
  end

  // A done comes only after a take, any number of cycles later
  logic quiet;
  assign quiet = !rst_n || halt;

  assume property (@(posedge clk) !wld_done || (!quiet && held_wld != '0));
  assume property (@(posedge clk) !tmx_done || (!quiet && held_tmx != '0));
  assume property (@(posedge clk) !nrm_done || (!quiet && held_nrm != '0));
  assume property (@(posedge clk) !att_done || (!quiet && held_att != '0));
  assume property (@(posedge clk) !head_op_done || (!quiet && held_head != '0));
  assume property (@(posedge clk) !spm_done || (!quiet && held_spm != '0));
  assume property (@(posedge clk) !sink_kv_done || (!quiet && held_kv != '0));
  assume property (@(posedge clk) !sink_ffn_done || (!quiet && held_ffn != '0));

  // Open spill and its rows
  logic checking = 1'b0;
  logic spill_take;
  logic spill_closing;
  logic spill_open;
  logic [POS_W-1:0] spill_row;
  logic [BCOUNT_W-1:0] spill_count;
  logic f_store_issue;
  logic kv_issue;
  logic kv_in_spill;
  logic [COUNT_W:0] spill_end;
  logic after_done;
  logic [GAP_W-1:0] gap;

  always_ff @(posedge clk) begin
    if (!rst_n) checking <= 1'b1;
  end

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

  // Cycles since the last spill's done
  always_ff @(posedge clk) begin
    if (!rst_n || halt) begin
      after_done <= 1'b0;
      gap <= '0;
    end else if (spill_take) begin
      after_done <= 1'b0;
    end else if (spill_closing) begin
      after_done <= 1'b1;
      gap <= GAP_W'(1);
    end else if (gap != '1) begin
      gap <= gap + 1'b1;
    end
  end

  a_f_store_outside_spill :
  assert property (@(posedge clk) !checking || !(spill_open && f_store_issue));

  a_kv_store_outside_spill :
  assert property (@(posedge clk) !checking || !(spill_open && kv_issue && kv_in_spill));

  a_spill_take_quiet :
  assert property (@(posedge clk)
      !checking || !spill_take || (held_nrm == '0 && held_kv == '0 && held_ffn == '0));

  // Spill, done and the F store phase that follows it. The nearest F store
  // comes three cycles after the done: the norm one cycle after it, and the
  // gate matmul once the norm's done has cleared the vector count.
  c_f_store_after_spill :
  cover property (@(posedge clk) checking && after_done && f_store_issue);

  c_f_store_nearest :
  cover property (@(posedge clk) checking && after_done && f_store_issue && gap == GAP_W'(3));

`ifndef NO_INVARIANTS
  // Induction invariants. They copy the state and phase encodings of
  // sn_cmd_layer, so they must change when it does. The bounded run leaves
  // them out, so that a fault shows up on the properties.
  localparam logic [4:0] S_IDLE = 5'd0;
  localparam logic [4:0] S_BLOCK = 5'd8;
  localparam logic [4:0] S_BLOCK_SIZE = 5'd9;
  localparam logic [4:0] S_KV_NORM = 5'd10;
  localparam logic [4:0] S_KV_K = 5'd11;
  localparam logic [4:0] S_KV_V = 5'd12;
  localparam logic [4:0] S_KV_SPILL = 5'd13;
  localparam logic [4:0] S_FILL = 5'd14;
  localparam logic [4:0] S_ATT_NORM = 5'd15;
  localparam logic [4:0] S_ATT_Q = 5'd16;
  localparam logic [4:0] S_ATT_ATTEND = 5'd17;
  localparam logic [4:0] S_ATT_A8 = 5'd18;
  localparam logic [4:0] S_ATT_O = 5'd19;
  localparam logic [4:0] S_FFN_NORM = 5'd20;
  localparam logic [4:0] S_BLOCK_NEXT = 5'd24;
  localparam logic [4:0] S_FFN_DOWN = 5'd23;
  localparam logic [1:0] PHASE_KV = 2'd0;
  localparam logic [1:0] PHASE_ATT = 2'd1;
  localparam logic [1:0] PHASE_FFN = 2'd2;

  logic kv_block_state;
  logic block_state;
  logic body_state;
  logic spill_state;
  logic [COUNT_W-1:0] block_end;

  assign block_end = block_first + COUNT_W'(block_rows);
  assign block_state = (state == S_BLOCK) || (state == S_BLOCK_SIZE) || body_state;
  assign body_state = (state >= S_KV_NORM && state <= S_KV_SPILL) ||
      (state >= S_ATT_NORM && state <= S_BLOCK_NEXT);

  assign kv_block_state = (state == S_BLOCK) || (state == S_BLOCK_SIZE) || (state == S_KV_NORM) ||
      (state == S_KV_K) || (state == S_KV_V) || (state == S_KV_SPILL);
  assign spill_state = kv_block_state || (state == S_BLOCK_NEXT) || (state == S_ATT_NORM) ||
      (state == S_ATT_Q) || (state == S_ATT_ATTEND) || (state == S_ATT_A8) ||
      (state == S_ATT_O) || (state == S_FFN_NORM);

  // Harness counts against the loop's own
  a_held_wld :
  assert property (@(posedge clk) !checking || held_wld == pend_wld);
  a_held_tmx :
  assert property (@(posedge clk) !checking || held_tmx == pend_tmx);
  a_held_nrm :
  assert property (@(posedge clk) !checking || held_nrm == pend_nrm);
  a_held_att :
  assert property (@(posedge clk) !checking || held_att == pend_att);
  a_held_head :
  assert property (@(posedge clk) !checking || held_head == pend_head);
  a_held_kv :
  assert property (@(posedge clk) !checking || held_kv == pend_kv);
  a_held_ffn :
  assert property (@(posedge clk) !checking || held_ffn == pend_ffn);
  a_held_spm :
  assert property (@(posedge clk) !checking || held_spm == pend_spill + pend_fill);
  a_spm_single :
  assert property (@(posedge clk)
      !checking || (pend_spill <= PEND_W'(1) && pend_fill <= PEND_W'(1) &&
                    (pend_spill == '0 || pend_fill == '0)));
  a_spill_count :
  assert property (@(posedge clk) !checking || spill_open == (pend_spill != '0));

  // Idle flags against the counts
  a_all_idle :
  assert property (@(posedge clk)
      !checking || all_idle == (pend_wld == '0 && pend_tmx == '0 && pend_nrm == '0 &&
                                pend_att == '0 && pend_head == '0 && pend_kv == '0 &&
                                pend_ffn == '0 && pend_fill == '0));
  a_vector_idle :
  assert property (@(posedge clk)
      !checking || vector_idle == (pend_nrm == '0 && pend_att == '0 && pend_head == '0));
  a_spill_idle :
  assert property (@(posedge clk) !checking || spill_idle == (pend_spill == '0));

  // Runs of one sequence: the harnesses start no batched run
  a_one_seq :
  assert property (@(posedge clk) !checking || (!batched && !second));

  // Phase of each state
  a_phase :
  assert property (@(posedge clk)
      !checking || (state == S_BLOCK) || (state == S_BLOCK_SIZE) || (state == S_BLOCK_NEXT) ||
      (phase == ((state >= S_ATT_NORM && state <= S_ATT_O) ? PHASE_ATT :
                 (state >= S_FFN_NORM && state <= S_FFN_DOWN) ? PHASE_FFN : PHASE_KV)));
  a_phase_known :
  assert property (@(posedge clk) !checking || phase != 2'd3);

  // Where the loop can be while a spill is open
  a_spill_where :
  assert property (@(posedge clk) !checking || !spill_open || (spill_en && spill_state));
  a_spill_state :
  assert property (@(posedge clk) !checking || state != S_KV_SPILL || spill_en);
  a_spill_ffn :
  assert property (@(posedge clk)
      !checking || !spill_open || phase != PHASE_FFN ||
      state == S_BLOCK || state == S_BLOCK_SIZE || state == S_FFN_NORM);

  // The block after an open spill starts at its end
  a_spill_next :
  assert property (@(posedge clk)
      !checking || !spill_open || phase != PHASE_KV || state != S_BLOCK_NEXT ||
      ((block_first == COUNT_W'(spill_row)) && (block_rows == spill_count)));
  a_spill_behind :
  assert property (@(posedge clk)
      !checking || !spill_open || phase != PHASE_KV || !kv_block_state ||
      (block_first == COUNT_W'(spill_end)));

  // Block rows inside the run
  a_rows :
  assert property (@(posedge clk)
      !checking || state == S_IDLE || (rows != '0 && rows <= COUNT_W'(C_MAX)));
  a_last_row :
  assert property (@(posedge clk) !checking || state == S_IDLE || last_row == rows - 1'b1);
  a_fill_first :
  assert property (@(posedge clk)
      !checking || state != S_FILL || (decode && block_first == last_row));
  a_block_inside :
  assert property (@(posedge clk) !checking || !block_state || block_first < rows);
  a_block_remaining :
  assert property (@(posedge clk)
      !checking || state != S_BLOCK_SIZE || remaining == rows - block_first);
  a_block_end :
  assert property (@(posedge clk)
      !checking || !body_state ||
      ((block_rows != '0) && (block_end <= rows) && (last_block == (block_end == rows))));
`endif

endmodule

// The tracker sits inside sn_cmd_layer so that its invariants can name the loop state
bind sn_cmd_layer cmd_spill_track u_cmd_spill_track (
    .clk(clk),
    .rst_n(rst_n),
    .halt(halt),
    .run_valid(run_valid),
    .run_rows(run_rows),
    .run_head_first(run_head_first),
    .layers(layers),
    .op(op),
    .wld_valid(wld_valid),
    .wld_ready(wld_ready),
    .wld_done(wld_done),
    .tmx_valid(tmx_valid),
    .tmx_ready(tmx_ready),
    .tmx_done(tmx_done),
    .nrm_valid(nrm_valid),
    .nrm_ready(nrm_ready),
    .nrm_done(nrm_done),
    .att_valid(att_valid),
    .att_ready(att_ready),
    .att_done(att_done),
    .head_valid(head_valid),
    .head_ready(head_ready),
    .head_op_done(head_op_done),
    .spm_valid(spm_valid),
    .spm_ready(spm_ready),
    .spm_done(spm_done),
    .sink_kv_done(sink_kv_done),
    .sink_ffn_done(sink_ffn_done),
    .state(state),
    .phase(phase),
    .rows(rows),
    .last_row(last_row),
    .block_first(block_first),
    .block_rows(block_rows),
    .remaining(remaining),
    .last_block(last_block),
    .decode(decode),
    .spill_en(spill_en),
    .wld_taken(wld_taken),
    .tmx_taken(tmx_taken),
    .pend_wld(pend_wld),
    .pend_tmx(pend_tmx),
    .pend_nrm(pend_nrm),
    .pend_att(pend_att),
    .pend_head(pend_head),
    .pend_kv(pend_kv),
    .pend_ffn(pend_ffn),
    .pend_fill(pend_fill),
    .pend_spill(pend_spill),
    .all_idle(all_idle),
    .vector_idle(vector_idle),
    .spill_idle(spill_idle),
    .batched(batched),
    .second(second)
);
