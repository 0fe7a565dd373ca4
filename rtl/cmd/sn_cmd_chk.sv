// Assertions for the two sessions of sn_cmd: turns alternate while both rings
// have work, the switch alone uses the op bus between a park and the resume,
// the weight path is empty at the swap, and a parked session's context stays
// as it was parked until its resume or its abort
module sn_cmd_chk
  import sn_pkg::*;
#(
    localparam int CTX_W = LAYER_W + 2 * COUNT_W + 3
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
    input logic [RINGS-1:0][CTX_W-1:0] ctx
);

  logic boundary;

  assign boundary = held && !sw_bus && (j_bnd_req[run_sel] || layer_bnd_req);

  // A boundary with the other ring waiting must hand the units over
  a_turns_alternate :
  assert property (@(posedge clk) disable iff (!rst_n)
      (boundary && waiting[!run_sel]) |-> (!job_bnd_go && (layer_bnd_park || !layer_bnd_req)));
  a_no_switch_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      (boundary && !waiting[!run_sel]) |-> (job_bnd_go && !layer_bnd_park));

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
    .ctx(u_sched.ctx)
);
