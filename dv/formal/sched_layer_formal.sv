// Formal top: the layer sequencer with layer boundaries, parks and resumes
module sched_layer_formal
  import sn_pkg::*;
#(
    parameter  int FFN_ROWS = 64,
    localparam int CTX_W    = LAYER_W + 3 * COUNT_W + 8
) (
    input logic clk,
    input logic rst_n,
    input logic halt,

    input logic run_valid,
    input logic run_prefill,
    input logic run_last_only,
    input logic run_decode,
    input logic run_spill,
    input logic [COUNT_W-1:0] run_rows,
    input logic [COUNT_W-1:0] run_head_first,
    input logic [LAYER_W:0] layers,
    input logic [ADDR_W-1:0] logit_addr,
    input logic [31:0] rand_word,
    input logic layer_switch,
    input logic bnd_go,
    input logic bnd_park,
    input logic resume_valid,
    input logic [CTX_W-1:0] resume_ctx,

    input logic tok_rd_valid,
    input logic [TOKEN_W-1:0] tok_rd_token,

    input logic wld_ready,
    input logic wld_done,
    input logic tmx_ready,
    input logic tmx_done,
    input logic nrm_ready,
    input logic nrm_done,
    input logic att_ready,
    input logic att_done,
    input logic head_ready,
    input logic head_op_done,
    input logic [TOKEN_W-1:0] head_data,
    input logic spm_ready,
    input logic spm_done,
    input logic bus_wr_idle,
    input logic sink_kv_done,
    input logic sink_ffn_done
);

  logic run_done;
  logic tok_rd;
  logic [POS_W-1:0] tok_rd_row;
  logic head_done;
  logic [TOKEN_W-1:0] head_token;
  op_t op;
  logic wld_valid;
  logic tmx_valid;
  logic nrm_valid;
  logic att_valid;
  logic head_valid;
  logic spm_valid;
  logic bnd_req;
  logic [CTX_W-1:0] park_ctx;

  // Design under proof
  sn_cmd_layer #(
      .FFN_ROWS(FFN_ROWS)
  ) u_layer (
      .clk(clk),
      .rst_n(rst_n),
      .halt(halt),
      .run_valid(run_valid),
      .run_prefill(run_prefill),
      .run_last_only(run_last_only),
      .run_decode(run_decode),
      .run_spill(run_spill),
      .run_rows(run_rows),
      .run_head_first(run_head_first),
      .layers(layers),
      .logit_addr(logit_addr),
      .rand_word(rand_word),
      .run_done(run_done),
      .run_batched(1'b0),
      .run_live(2'b01),
      .run_decode1(1'b0),
      .run_spill1(1'b0),
      .run_rows1('0),
      .window(COUNT_W'(C_MAX)),
      .logit_addr1('0),
      .rand_word1('0),
      .layer_switch(layer_switch),
      .bnd_req(bnd_req),
      .bnd_go(bnd_go),
      .bnd_park(bnd_park),
      .park_ctx(park_ctx),
      .resume_valid(resume_valid),
      .resume_ctx(resume_ctx),
      .tok_rd(tok_rd),
      .tok_rd_row(tok_rd_row),
      .tok_rd_seq(),
      .tok_rd_valid(tok_rd_valid),
      .tok_rd_token(tok_rd_token),
      .head_done(head_done),
      .head_token(head_token),
      .head_token1(),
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
      .head_data(head_data),
      .head_data1('0),
      .spm_valid(spm_valid),
      .spm_ready(spm_ready),
      .spm_done(spm_done),
      .bus_wr_idle(bus_wr_idle),
      .sink_kv_done(sink_kv_done),
      .sink_ffn_done(sink_ffn_done)
  );

  // Reset in the first cycle, LAYER_SWITCH fixed for the proof
  logic started = 1'b0;
  logic checking = 1'b0;
  logic layer_switch_q;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    layer_switch_q <= layer_switch;
    if (!rst_n) checking <= 1'b1;
  end

  assume property (@(posedge clk) started || !rst_n);
  assume property (@(posedge clk) !started || layer_switch == layer_switch_q);

  // The scheduler answers go or park, never both
  assume property (@(posedge clk) bnd_park == !bnd_go);

  // Units and sinks, as the harness counts them
  logic units_idle;

  assign units_idle = (u_layer.u_cmd_spill_track.held_wld == '0) &&
      (u_layer.u_cmd_spill_track.held_tmx == '0) && (u_layer.u_cmd_spill_track.held_nrm == '0) &&
      (u_layer.u_cmd_spill_track.held_att == '0) && (u_layer.u_cmd_spill_track.held_head == '0) &&
      (u_layer.u_cmd_spill_track.held_spm == '0) && (u_layer.u_cmd_spill_track.held_kv == '0) &&
      (u_layer.u_cmd_spill_track.held_ffn == '0);

  // A resume comes only to an idle sequencer after the switch has drained,
  // with the context a park handed over
  localparam logic [4:0] S_IDLE = 5'd0;
  localparam logic [4:0] S_BOUNDARY = 5'd30;

  logic ctx_final;
  logic [LAYER_W-1:0] ctx_layer;
  logic [COUNT_W-1:0] ctx_rows;
  logic [COUNT_W-1:0] ctx_head_first;

  assign ctx_final = resume_ctx[LAYER_W+2*COUNT_W+2];
  assign ctx_layer = resume_ctx[2*COUNT_W+:LAYER_W];
  assign ctx_head_first = resume_ctx[COUNT_W+:COUNT_W];
  assign ctx_rows = resume_ctx[COUNT_W-1:0];

  assume property (@(posedge clk)
      !resume_valid || (u_layer.state == S_IDLE && !run_valid && units_idle && !halt));
  assume property (@(posedge clk)
      !resume_valid || (ctx_rows != '0 && ctx_rows <= COUNT_W'(C_MAX) && ctx_head_first < ctx_rows));

  // Contexts of jobs of one sequence, as the runs above
  assume property (@(posedge clk) !resume_valid || !resume_ctx[LAYER_W+2*COUNT_W+3]);
  assume property (@(posedge clk)
      !resume_valid || (ctx_final ? ({1'b0, ctx_layer} == layers) :
                        (ctx_layer != '0 && {1'b0, ctx_layer} < layers)));

  // Decisions: a go or a park at a boundary, or the resume that follows a park
  logic decided;
  logic run_take;
  logic resume_take;
  logic layer_entry;
  logic wr_idle_q;

  assign run_take = (u_layer.state == S_IDLE) && run_valid;
  assign resume_take = (u_layer.state == S_IDLE) && !run_valid && resume_valid;
  assign layer_entry = wld_valid && wld_ready && (op.kind == OP_TBL_NORM) && !op.wsel &&
      (op.norm_sel != '0);

  always_ff @(posedge clk) begin
    if (!rst_n || halt || run_take || layer_entry) begin
      decided <= 1'b0;
    end else if ((bnd_req && (bnd_go || bnd_park)) || resume_take) begin
      decided <= 1'b1;
    end
    wr_idle_q <= bus_wr_idle;
  end

  // Every layer after the first and the final norm of a job with LAYER_SWITCH
  // start only after the turn has been decided
  a_layer_decided :
  assert property (@(posedge clk) !checking || !(layer_entry && layer_switch) || decided);

  // The decision is taken with nothing outstanding, spill writes included
  a_bnd_idle :
  assert property (@(posedge clk)
      !checking || !bnd_req || (units_idle && wr_idle_q && !u_layer.u_cmd_spill_track.spill_open));

  // Nothing is issued while the boundary waits for its answer
  a_bnd_quiet :
  assert property (@(posedge clk)
      !checking || u_layer.state != S_BOUNDARY ||
      !(wld_valid || tmx_valid || nrm_valid || att_valid || head_valid || spm_valid));

  // Without LAYER_SWITCH the loop never asks
  a_bnd_switch_only :
  assert property (@(posedge clk) !checking || !bnd_req || layer_switch);

`ifndef NO_INVARIANTS
  // Induction invariant on the loop state, by its encoding in sn_cmd_layer
  localparam logic [4:0] S_NORMS_ATT = 5'd6;
  localparam logic [4:0] S_FINAL_NORM = 5'd25;

  a_decided_norms :
  assert property (@(posedge clk)
      !checking || !(layer_switch && ((u_layer.state == S_NORMS_ATT && u_layer.layer != '0) ||
                                      u_layer.state == S_FINAL_NORM)) || decided);
  a_track_checking :
  assert property (@(posedge clk) checking == u_layer.u_cmd_spill_track.checking);
  a_boundary_switch :
  assert property (@(posedge clk) !checking || u_layer.state != S_BOUNDARY || layer_switch);
  a_spill_written :
  assert property (@(posedge clk) !checking || !u_layer.spill_written || wr_idle_q);
`endif

endmodule
