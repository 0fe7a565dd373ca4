// Assertions for the two sessions of sn_cmd: turns alternate while both rings
// have work, the switch alone uses the op bus between a park and the resume,
// the weight path is empty at the swap, a layer boundary is decided with
// nothing outstanding, a parked session's context stays as it was parked
// until its resume or its abort, and an aborted parked job ends without a flush
module sn_cmd_chk
  import sn_pkg::*;
#(
    localparam int CTX_W  = LAYER_W + 3 * COUNT_W + 8,
    localparam int HELD_W = COUNT_W + 1
) (
    input logic clk,
    input logic rst_n,
    input logic held,
    input logic run_sel,
    input logic [RINGS-1:0] waiting,
    input logic [RINGS-1:0] parked,
    input logic [RINGS-1:0] f_fault,
    input logic [RINGS-1:0] own,
    input logic [RINGS-1:0] j_bnd_req,
    input logic job_bnd_go,
    input logic layer_bnd_req,
    input logic layer_bnd_park,
    input logic sw_bus,
    input logic swap,
    input logic panels_empty,
    input logic tile_empty,
    input logic wld_valid,
    input logic tmx_valid,
    input logic nrm_valid,
    input logic att_valid,
    input logic head_valid,
    input logic spm_valid,
    input logic op_wld_valid,
    input op_kind_e op_wld_kind,
    input logic op_spm_valid,
    input op_kind_e op_spm_kind,
    input logic op_other_valid,
    input logic [RINGS-1:0][4:0] job_state,
    input logic [RINGS-1:0][3*BEAT_W-1:0] desc,
    input logic [RINGS-1:0][CTX_W-1:0] ctx,
    input logic [RINGS-1:0] own_next,
    input logic [RINGS-1:0] job_resume,
    input logic layer_resume,
    input logic layer_bnd_go,
    input logic halt,
    input logic flush,
    input logic dma_wr_idle,
    input logic [4:0] layer_state,
    input logic layer_run_valid,
    input logic layer_switch,
    input logic [5:0] unit_take,
    input logic [5:0] unit_done,
    input logic sink_take,
    input logic [1:0] sink_done,
    input logic wld_take,
    input op_t op_wld_op,
    input logic [RINGS-1:0][4:0] ring_state,
    input logic [RINGS-1:0] f_flush_pending,
    input logic [RINGS-1:0] f_flush
);

  localparam logic [4:0] S_IDLE = 5'd0;
  localparam logic [4:0] S_BOUNDARY = 5'd30;
  localparam logic [4:0] R_STATUS_REQ = 5'd10;

  logic boundary;

  assign boundary = held && !sw_bus && (j_bnd_req[run_sel] || layer_bnd_req);

  // A boundary with the other ring waiting must hand the units over
  a_turns_alternate :
  assert property (@(posedge clk) disable iff (!rst_n)
      (boundary && waiting[!run_sel]) |-> (!job_bnd_go && (layer_bnd_park || !layer_bnd_req)));
  a_no_switch_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      (boundary && !waiting[!run_sel]) |-> (job_bnd_go && !layer_bnd_park));

  // A hand-over is owed to the ring that waited at a boundary until it holds
  // the units, stops waiting, or the outgoing job faults. Until then the
  // outgoing session does not take the turn back, and a swap goes to it.
  logic park;
  logic [RINGS-1:0] owed;

  assign park = boundary && (layer_bnd_req ? layer_bnd_park : !job_bnd_go);

  for (genvar r = 0; r < RINGS; r++) begin : g_owed
    always_ff @(posedge clk) begin
      if (!rst_n || own[r] || !waiting[r] || halt) begin
        owed[r] <= 1'b0;
      end else if (park && run_sel != 1'(r)) begin
        owed[r] <= 1'b1;
      end
    end

    a_next_turn_other :
    assert property (@(posedge clk) disable iff (!rst_n)
        (owed[r] && waiting[r]) |-> (!job_resume[!r] && !(layer_resume && run_sel != 1'(r))));
    a_swap_to_waiting :
    assert property (@(posedge clk) disable iff (!rst_n)
        (owed[r] && waiting[r] && swap) |-> own_next[r]);
  end

  // Layer boundaries: the decision is a go or a park, or the resume after a
  // park, and it is taken with every unit and sink empty and every write
  // answered. Nothing goes out while the boundary waits, and the next layer
  // of a job with LAYER_SWITCH (or its final norm) starts only once decided.
  logic [5:0][HELD_W-1:0] unit_held;
  logic [HELD_W-1:0] sink_held;
  logic units_empty;
  logic decided;
  logic layer_entry;
  logic wr_idle_q;

  for (genvar u = 0; u < 6; u++) begin : g_held
    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        unit_held[u] <= '0;
      end else begin
        unit_held[u] <= unit_held[u] + HELD_W'(unit_take[u]) - HELD_W'(unit_done[u]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      sink_held <= '0;
    end else begin
      sink_held <= sink_held + HELD_W'(sink_take) - HELD_W'(sink_done[0]) - HELD_W'(sink_done[1]);
    end
  end

  assign units_empty = (unit_held == '0) && (sink_held == '0);
  assign layer_entry = wld_take && !sw_bus && (op_wld_op.kind == OP_TBL_NORM) && !op_wld_op.wsel &&
      (op_wld_op.norm_sel != '0);

  always_ff @(posedge clk) begin
    wr_idle_q <= dma_wr_idle;
    if (!rst_n || halt || (layer_state == S_IDLE && layer_run_valid) || layer_entry) begin
      decided <= 1'b0;
    end else if ((layer_bnd_req && (layer_bnd_go || layer_bnd_park)) ||
                 (layer_state == S_IDLE && layer_resume)) begin
      decided <= 1'b1;
    end
  end

  a_bnd_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      layer_bnd_req |-> (units_empty && wr_idle_q));
  a_bnd_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      (layer_state == S_BOUNDARY) |-> !(wld_valid || tmx_valid || nrm_valid || att_valid ||
                                        head_valid || spm_valid));
  a_layer_decided :
  assert property (@(posedge clk) disable iff (!rst_n) (layer_entry && layer_switch) |-> decided);

  // Between the park and the resume only the switch's own operations go out
  a_switch_ops_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      sw_bus |-> (!wld_valid && !tmx_valid && !nrm_valid && !att_valid && !head_valid &&
      !spm_valid && !op_other_valid));
  a_switch_wld_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sw_bus && op_wld_valid) |-> (op_wld_kind == OP_TBL_JOB));
  a_switch_spm_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sw_bus && op_spm_valid) |-> (op_spm_kind == OP_SAVE || op_spm_kind == OP_RESTORE));
  a_save_restore_in_switch :
  assert property (@(posedge clk) disable iff (!rst_n)
      (op_spm_valid && (op_spm_kind == OP_SAVE || op_spm_kind == OP_RESTORE)) |-> sw_bus);

  // The weight path is empty when the units change hands
  a_swap_empty :
  assert property (@(posedge clk) disable iff (!rst_n) swap |-> (panels_empty && tile_empty));

  // One owner at a time
  a_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(own));

  // A parked session keeps its job loop, descriptor and layer context
  for (genvar r = 0; r < RINGS; r++) begin : g_parked
    a_parked_stable :
    assert property (@(posedge clk) disable iff (!rst_n) ($past(
        parked[r]
    ) && parked[r] && !f_fault[r] && !$past(
        f_fault[r]
    )) |-> ($stable(
        job_state[r]
    ) && $stable(
        desc[r]
    ) && $stable(
        ctx[r]
    )));
    a_parked_not_owner_traffic :
    assert property (@(posedge clk) disable iff (!rst_n)
        (parked[r] && !own[r]) |-> (job_state[r] != 5'd0));

    // An abort of a parked job that does not hold the units skips the flush,
    // and its walker asks for the status write five cycles after the fault
    a_parked_abort_quiet :
    assert property (@(posedge clk) disable iff (!rst_n) ($rose(
        f_fault[r]
    ) && parked[r] && !own[r]) |-> (!f_flush_pending[r] && !f_flush[r]));
    a_parked_abort_status :
    assert property (@(posedge clk) disable iff (!rst_n) ($rose(
        f_fault[r]
    ) && parked[r] && !own[r]) |-> ##5 (ring_state[r] == R_STATUS_REQ));
  end

endmodule

bind sn_cmd sn_cmd_chk u_sn_cmd_chk (
    .clk(clk),
    .rst_n(rst_n),
    .held(held),
    .run_sel(run_sel),
    .waiting(waiting),
    .parked(parked),
    .f_fault(f_fault),
    .own(own),
    .j_bnd_req(j_bnd_req),
    .job_bnd_go(job_bnd_go),
    .layer_bnd_req(layer_bnd_req),
    .layer_bnd_park(layer_bnd_park),
    .sw_bus(sw_bus),
    .swap(swap),
    .panels_empty(job.panels_empty),
    .tile_empty(job.tile_empty),
    .wld_valid(wld_valid),
    .tmx_valid(tmx_valid),
    .nrm_valid(nrm_valid),
    .att_valid(att_valid),
    .head_valid(head_valid),
    .spm_valid(spm_valid),
    .op_wld_valid(op_wld.valid),
    .op_wld_kind(op_wld.op.kind),
    .op_spm_valid(op_spm.valid),
    .op_spm_kind(op_spm.op.kind),
    .op_other_valid(op_tmx.valid || op_nrm.valid || op_att.valid || op_head.valid),
    .job_state({g_ses[1].u_job.state, g_ses[0].u_job.state}),
    .desc({g_ses[1].u_ring.desc, g_ses[0].u_ring.desc}),
    .ctx(u_sched.ctx),
    .own_next(own_next),
    .job_resume(job_resume),
    .layer_resume(layer_resume),
    .layer_bnd_go(layer_bnd_go),
    .halt(halt),
    .flush(flush),
    .dma_wr_idle(dma_ctl.wr_idle),
    .layer_state(u_layer.state),
    .layer_run_valid(j_run_valid[run_sel]),
    .layer_switch(w_layer_switch[run_sel]),
    .unit_take({
      op_spm.valid && op_spm.ready,
      op_head.valid && op_head.ready,
      op_att.valid && op_att.ready,
      op_nrm.valid && op_nrm.ready,
      op_tmx.valid && op_tmx.ready,
      op_wld.valid && op_wld.ready
    }),
    .unit_done({op_spm.done, op_head.done, op_att.done, op_nrm.done, op_tmx.done, op_wld.done}),
    .sink_take(op_tmx.valid && op_tmx.ready),
    .sink_done({sink_ffn.last_done, sink_kv.last_done}),
    .wld_take(op_wld.valid && op_wld.ready),
    .op_wld_op(op_wld.op),
    .ring_state({g_ses[1].u_ring.state, g_ses[0].u_ring.state}),
    .f_flush_pending(f_flush_pending),
    .f_flush(f_flush)
);
