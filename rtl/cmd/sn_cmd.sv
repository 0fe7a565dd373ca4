// Sequencer: walks the ring, checks each descriptor and runs its job by
// issuing operations to the units. The ring controller owns the bus while it
// fetches a descriptor or writes a status block, and the job loop owns it in
// between, so the read and write clients are shared by a plain select.
module sn_cmd
  import sn_pkg::*;
#(
    parameter int C_CAP = C_MAX,
    parameter int H_CAP = H_MAX,
    parameter int F_CAP = F_MAX,
    parameter int P_ROPE_CAP = P_ROPE_MAX
) (
    input logic clk,
    input logic rst_n,
    sn_ring_if.cmd ring,
    sn_perf_if.cmd perf,
    sn_job_if.cmd job,
    sn_dma_ctl_if.cmd dma_ctl,
    sn_dma_rd_if.client dma_rd,
    sn_dma_wr_if.client dma_wr,
    sn_op_if.cmd op_wld,
    sn_op_if.cmd op_tmx,
    sn_op_if.cmd op_nrm,
    sn_op_if.cmd op_att,
    sn_op_if.cmd op_head,
    sn_op_if.cmd op_spm,
    sn_sink_if.cmd sink_ffn,
    sn_sink_if.cmd sink_kv
);

  localparam int UNITS = 6;
  localparam int FFN_ROWS = ffn_block_rows(C_CAP, HEAD_DIM * H_CAP, F_CAP);

  // Fault collector
  logic arm;
  logic arm_bus;
  logic clear;
  logic fetching;
  logic [ADDR_W-1:0] slot_addr;
  logic fault;
  code_e fault_code;
  logic [31:0] fault_detail;
  logic fault_ring_err;
  logic flush;
  logic flush_pending;
  logic job_wr_open;
  logic [UNITS-1:0] unit_fault;
  logic [UNITS-1:0][7:0] unit_code;
  logic [UNITS-1:0][31:0] unit_data;
  logic token_err;
  logic [SEQ_W-1:0] token_err_index;

  // Descriptor fields
  mode_e mode;
  logic kv_en;
  logic [LAYER_W:0] layers;
  logic [HEAD_W:0] heads;
  logic [FDIM_W-1:0] ffn;
  logic [VOCAB_W-1:0] vocab;
  logic [COUNT_W-1:0] window_cap;
  logic [COUNT_W-1:0] p_rope;
  logic [SEQ_W-1:0] prompt;
  logic [SEQ_W-1:0] count;
  logic [ADDR_W-1:0] image;
  logic [ADDR_W-1:0] tokens;
  logic [ADDR_W-1:0] logits;
  logic [ADDR_W-1:0] kv;
  logic [ADDR_W-1:0] random;

  // Job loop
  job_t shape;
  logic job_start;
  logic job_done;
  logic shape_start;
  logic shape_done;
  logic [SEQ_W-1:0] generated;
  logic [SEQ_W-1:0] scored;

  // Layer sequencer
  logic run_valid;
  logic run_prefill;
  logic run_last_only;
  logic run_decode;
  logic run_spill;
  logic [COUNT_W-1:0] run_rows;
  logic [COUNT_W-1:0] run_head_first;
  logic run_done;
  logic tok_rd;
  logic [POS_W-1:0] tok_rd_row;
  logic tok_rd_valid;
  logic [TOKEN_W-1:0] tok_rd_token;
  logic head_done;
  logic [TOKEN_W-1:0] head_token;
  logic [ADDR_W-1:0] logit_addr;
  logic [31:0] rand_word;
  op_t op;
  logic wld_valid;
  logic tmx_valid;
  logic nrm_valid;
  logic att_valid;
  logic head_valid;
  logic spm_valid;

  // Bus clients of the two owners
  logic ring_rd_valid;
  logic [ADDR_W-1:0] ring_rd_addr;
  logic [DMA_WORDS_W-1:0] ring_rd_words;
  logic ring_wr_valid;
  logic [ADDR_W-1:0] ring_wr_addr;
  logic [DMA_BEATS_W-1:0] ring_wr_beats;
  logic ring_wr_data_valid;
  logic [BEAT_W-1:0] ring_wr_data;
  logic [BEAT_BYTES-1:0] ring_wr_strb;
  logic ring_wr_last;
  logic job_rd_valid;
  logic [ADDR_W-1:0] job_rd_addr;
  logic [DMA_WORDS_W-1:0] job_rd_words;
  logic job_wr_valid;
  logic [ADDR_W-1:0] job_wr_addr;
  logic [DMA_BEATS_W-1:0] job_wr_beats;
  logic job_wr_data_valid;
  logic [BEAT_W-1:0] job_wr_data;
  logic [BEAT_BYTES-1:0] job_wr_strb;
  logic job_wr_last;
  logic ring_owns_wr;

  sn_cmd_ring #(
      .C_CAP(C_CAP),
      .H_CAP(H_CAP),
      .F_CAP(F_CAP),
      .P_ROPE_CAP(P_ROPE_CAP)
  ) u_ring (
      .clk(clk),
      .rst_n(rst_n),
      .ring_enable(ring.enable),
      .ring_base(ring.base),
      .ring_head(ring.head),
      .ring_tail(ring.tail),
      .busy(ring.busy),
      .complete(ring.complete),
      .complete_code(ring.complete_code),
      .complete_detail(ring.complete_detail),
      .complete_ring_err(ring.complete_ring_err),
      .rd_req_valid(ring_rd_valid),
      .rd_req_ready(dma_rd.req_ready),
      .rd_req_addr(ring_rd_addr),
      .rd_req_words(ring_rd_words),
      .rd_data_valid(dma_rd.data_valid),
      .rd_data(dma_rd.data),
      .rd_data_last(dma_rd.data_last),
      .wr_req_valid(ring_wr_valid),
      .wr_req_ready(dma_wr.req_ready),
      .wr_req_addr(ring_wr_addr),
      .wr_req_beats(ring_wr_beats),
      .wr_data_valid(ring_wr_data_valid),
      .wr_data_ready(dma_wr.data_ready),
      .wr_data(ring_wr_data),
      .wr_strb(ring_wr_strb),
      .wr_data_last(ring_wr_last),
      .dma_rd_idle(dma_ctl.rd_idle),
      .dma_wr_idle(dma_ctl.wr_idle),
      .dma_err(dma_ctl.err),
      .arm(arm),
      .arm_bus(arm_bus),
      .clear(clear),
      .fetching(fetching),
      .slot_addr(slot_addr),
      .fault(fault),
      .flush_pending(flush_pending),
      .fault_code(fault_code),
      .fault_detail(fault_detail),
      .fault_ring_err(fault_ring_err),
      .mode(mode),
      .kv_en(kv_en),
      .layers(layers),
      .heads(heads),
      .ffn(ffn),
      .vocab(vocab),
      .window_cap(window_cap),
      .p_rope(p_rope),
      .prompt(prompt),
      .count(count),
      .image(image),
      .tokens(tokens),
      .logits(logits),
      .kv(kv),
      .random(random),
      .job_start(job_start),
      .job_done(job_done),
      .generated(generated),
      .scored(scored)
  );

  // Unit faults in a fixed order: wld, tmx, nrm, att, head, spm
  assign unit_fault = {
    op_spm.fault, op_head.fault, op_att.fault, op_nrm.fault, op_tmx.fault, op_wld.fault
  };
  assign unit_code = {
    op_spm.fault_code,
    op_head.fault_code,
    op_att.fault_code,
    op_nrm.fault_code,
    op_tmx.fault_code,
    op_wld.fault_code
  };
  assign unit_data = {
    op_spm.fault_data,
    op_head.fault_data,
    op_att.fault_data,
    op_nrm.fault_data,
    op_tmx.fault_data,
    op_wld.fault_data
  };

  sn_cmd_fault #(
      .UNITS(UNITS)
  ) u_fault (
      .clk(clk),
      .rst_n(rst_n),
      .arm(arm),
      .arm_bus(arm_bus),
      .clear(clear),
      .fetching(fetching),
      .slot_addr(slot_addr),
      .desc_err(dma_rd.data_valid && dma_rd.data_err),
      .unit_fault(unit_fault),
      .unit_code(unit_code),
      .unit_data(unit_data),
      .dma_err(dma_ctl.err),
      .dma_err_code(dma_ctl.err_code),
      .dma_err_addr(dma_ctl.err_addr),
      .token_err(token_err),
      .token_err_index(token_err_index),
      .ring_abort(ring.abort),
      .flush_hold(job_wr_open),
      .fault(fault),
      .fault_code(fault_code),
      .fault_detail(fault_detail),
      .fault_ring_err(fault_ring_err),
      .flush(flush),
      .flush_pending(flush_pending)
  );

  assign job.flush = flush;
  assign dma_ctl.flush = flush;
  assign perf.job_active = ring.busy;

  sn_cmd_shape u_shape (
      .clk(clk),
      .rst_n(rst_n),
      .halt(fault),
      .start(shape_start),
      .mode(mode),
      .kv_en(kv_en),
      .layers(layers),
      .heads(heads),
      .ffn(ffn),
      .vocab(vocab),
      .window_cap(window_cap),
      .p_rope(p_rope),
      .image(image),
      .tokens(tokens),
      .logits(logits),
      .kv(kv),
      .random(random),
      .job(shape),
      .done(shape_done)
  );

  assign job.job = shape;

  sn_cmd_job #(
      .C_CAP(C_CAP)
  ) u_job (
      .clk(clk),
      .rst_n(rst_n),
      .halt(fault),
      .clear(clear),
      .start(job_start),
      .prompt(prompt),
      .count(count),
      .scoring_mode(shape.mode == MODE_SCORING),
      .sampled_mode(shape.mode == MODE_SAMPLED),
      .kv_mode(shape.kv_en),
      .window_cap(shape.c),
      .vocab(shape.v),
      .tokens_base(shape.tokens_base),
      .logits_base(shape.logits_base),
      .rand_base(shape.rand_base),
      .done(job_done),
      .generated(generated),
      .scored(scored),
      .shape_start(shape_start),
      .shape_done(shape_done),
      .run_valid(run_valid),
      .run_prefill(run_prefill),
      .run_last_only(run_last_only),
      .run_decode(run_decode),
      .run_spill(run_spill),
      .run_rows(run_rows),
      .run_head_first(run_head_first),
      .run_done(run_done),
      .tok_rd(tok_rd),
      .tok_rd_row(tok_rd_row),
      .tok_rd_valid(tok_rd_valid),
      .tok_rd_token(tok_rd_token),
      .head_done(head_done),
      .head_token(head_token),
      .logit_addr(logit_addr),
      .rand_word(rand_word),
      .rd_req_valid(job_rd_valid),
      .rd_req_ready(dma_rd.req_ready),
      .rd_req_addr(job_rd_addr),
      .rd_req_words(job_rd_words),
      .rd_data_valid(dma_rd.data_valid),
      .rd_data(dma_rd.data),
      .wr_req_valid(job_wr_valid),
      .wr_req_ready(dma_wr.req_ready),
      .wr_req_addr(job_wr_addr),
      .wr_req_beats(job_wr_beats),
      .wr_data_valid(job_wr_data_valid),
      .wr_data_ready(dma_wr.data_ready),
      .wr_data(job_wr_data),
      .wr_strb(job_wr_strb),
      .wr_data_last(job_wr_last),
      .wr_open(job_wr_open),
      .dma_wr_idle(dma_ctl.wr_idle),
      .dma_err(dma_ctl.err),
      .resp_token(dma_ctl.resp_token),
      .resp_row(dma_ctl.resp_row),
      .resp_last(dma_ctl.resp_last),
      .resp_ok(dma_ctl.resp_ok),
      .token_err(token_err),
      .token_err_index(token_err_index)
  );

  sn_cmd_layer #(
      .FFN_ROWS(FFN_ROWS)
  ) u_layer (
      .clk(clk),
      .rst_n(rst_n),
      .halt(fault),
      .run_valid(run_valid),
      .run_prefill(run_prefill),
      .run_last_only(run_last_only),
      .run_decode(run_decode),
      .run_spill(run_spill),
      .run_rows(run_rows),
      .run_head_first(run_head_first),
      .layers(shape.layers),
      .logit_addr(logit_addr),
      .rand_word(rand_word),
      .run_done(run_done),
      .tok_rd(tok_rd),
      .tok_rd_row(tok_rd_row),
      .tok_rd_valid(tok_rd_valid),
      .tok_rd_token(tok_rd_token),
      .head_done(head_done),
      .head_token(head_token),
      .op(op),
      .wld_valid(wld_valid),
      .wld_ready(op_wld.ready),
      .wld_done(op_wld.done),
      .tmx_valid(tmx_valid),
      .tmx_ready(op_tmx.ready),
      .tmx_done(op_tmx.done),
      .nrm_valid(nrm_valid),
      .nrm_ready(op_nrm.ready),
      .nrm_done(op_nrm.done),
      .att_valid(att_valid),
      .att_ready(op_att.ready),
      .att_done(op_att.done),
      .head_valid(head_valid),
      .head_ready(op_head.ready),
      .head_op_done(op_head.done),
      .head_data(op_head.done_data[TOKEN_W-1:0]),
      .spm_valid(spm_valid),
      .spm_ready(op_spm.ready),
      .spm_done(op_spm.done),
      .bus_wr_idle(dma_ctl.wr_idle),
      .sink_kv_done(sink_kv.last_done),
      .sink_ffn_done(sink_ffn.last_done)
  );

  // Operation issue
  assign op_wld.valid = wld_valid;
  assign op_wld.op = op;
  assign op_tmx.valid = tmx_valid;
  assign op_tmx.op = op;
  assign op_nrm.valid = nrm_valid;
  assign op_nrm.op = op;
  assign op_att.valid = att_valid;
  assign op_att.op = op;
  assign op_head.valid = head_valid;
  assign op_head.op = op;

  assign op_spm.valid = spm_valid;
  assign op_spm.op = op;

  // Bus select
  assign dma_rd.req_valid = fetching ? ring_rd_valid : job_rd_valid;
  assign dma_rd.req_addr = fetching ? ring_rd_addr : job_rd_addr;
  assign dma_rd.req_words = fetching ? ring_rd_words : job_rd_words;

  // Every job write is a token write, and the ring writes only status blocks
  assign ring_owns_wr = ring_wr_valid || ring_wr_data_valid;
  assign dma_ctl.wr_token = !ring_owns_wr;
  assign dma_wr.req_valid = ring_owns_wr ? ring_wr_valid : job_wr_valid;
  assign dma_wr.req_addr = ring_owns_wr ? ring_wr_addr : job_wr_addr;
  assign dma_wr.req_beats = ring_owns_wr ? ring_wr_beats : job_wr_beats;
  assign dma_wr.data_valid = ring_owns_wr ? ring_wr_data_valid : job_wr_data_valid;
  assign dma_wr.data = ring_owns_wr ? ring_wr_data : job_wr_data;
  assign dma_wr.strb = ring_owns_wr ? ring_wr_strb : job_wr_strb;
  assign dma_wr.data_last = ring_owns_wr ? ring_wr_last : job_wr_last;

endmodule
