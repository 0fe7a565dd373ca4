// Sequencer: walks both rings, checks each descriptor and runs the jobs of the
// two sessions by issuing operations to the units, one session at a time.
// Each session has its ring walker, its fault collector and its job loop with
// the window of its tokens. The layer sequencer and the job shape are shared
// and serve the session that holds the units (run_sel), and the turn
// scheduler hands the units over at boundaries. The two walkers share the
// ring bus clients through a small arbiter that keeps one transfer at a time,
// ring 0 first, and the running job loop alone drives the job bus clients.
// A batched job runs both of its sequences in the one session, and its job
// loop tags the job bus requests with their sequence.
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
    sn_ring_if.cmd ring0,
    sn_ring_if.cmd ring1,
    sn_perf_if.cmd perf,
    sn_job_if.cmd job,
    sn_dma_ctl_if.cmd dma_ctl,
    sn_dma_rd_if.client dma_rd,
    sn_dma_wr_if.client dma_wr,
    sn_dma_rd_if.client dma_rd_ring,
    sn_dma_wr_if.client dma_wr_ring,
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
  localparam int CTX_W = LAYER_W + 3 * COUNT_W + 8;
  localparam int TAG_W = ADDR_W + (LAYER_W + 1) + (HEAD_W + 1) + FDIM_W + VOCAB_W + COUNT_W;

  // Ring registers and completions, one entry per ring
  logic [RINGS-1:0] r_enable;
  logic [RINGS-1:0] r_layer_switch;
  logic [RINGS-1:0][ADDR_W-1:6] r_base;
  logic [RINGS-1:0][15:0] r_head;
  logic [RINGS-1:0][15:0] r_tail;
  logic [RINGS-1:0] r_abort;
  logic [RINGS-1:0] r_busy;
  logic [RINGS-1:0] r_complete;
  code_e r_code[RINGS];
  logic [RINGS-1:0][31:0] r_detail;
  logic [RINGS-1:0] r_ring_err;

  // Walkers
  logic [RINGS-1:0] w_arm;
  logic [RINGS-1:0] w_arm_bus;
  logic [RINGS-1:0] w_clear;
  logic [RINGS-1:0] w_fetching;
  logic [RINGS-1:0][ADDR_W-1:0] w_slot_addr;
  mode_e w_mode[RINGS];
  logic [RINGS-1:0] w_kv_en;
  logic [RINGS-1:0][LAYER_W:0] w_layers;
  logic [RINGS-1:0][HEAD_W:0] w_heads;
  logic [RINGS-1:0][FDIM_W-1:0] w_ffn;
  logic [RINGS-1:0][VOCAB_W-1:0] w_vocab;
  logic [RINGS-1:0][COUNT_W-1:0] w_window;
  logic [RINGS-1:0][COUNT_W-1:0] w_p_rope;
  logic [RINGS-1:0][SEQ_W-1:0] w_prompt;
  logic [RINGS-1:0][SEQ_W-1:0] w_count;
  logic [RINGS-1:0][ADDR_W-1:0] w_image;
  logic [RINGS-1:0][ADDR_W-1:0] w_tokens;
  logic [RINGS-1:0][ADDR_W-1:0] w_logits;
  logic [RINGS-1:0][ADDR_W-1:0] w_kv;
  logic [RINGS-1:0][ADDR_W-1:0] w_random;
  logic [RINGS-1:0] w_layer_switch;
  logic [RINGS-1:0][ADDR_W-1:0] w_save;
  logic [RINGS-1:0] w_batched;
  logic [RINGS-1:0][SEQ_W-1:0] w_prompt1;
  logic [RINGS-1:0][SEQ_W-1:0] w_count1;
  logic [RINGS-1:0][ADDR_W-1:0] w_tokens1;
  logic [RINGS-1:0][ADDR_W-1:0] w_logits1;
  logic [RINGS-1:0][ADDR_W-1:0] w_kv1;
  logic [RINGS-1:0][ADDR_W-1:0] w_random1;
  logic [RINGS-1:0][TAG_W-1:0] w_tag;
  logic [RINGS-1:0] w_start_req;
  logic [RINGS-1:0] w_release;
  logic [RINGS-1:0] w_job_start;
  logic [RINGS-1:0] w_bus_want;
  logic [RINGS-1:0] w_bus_open;
  logic [RINGS-1:0] w_rd_valid;
  logic [RINGS-1:0][ADDR_W-1:0] w_rd_addr;
  logic [RINGS-1:0][DMA_WORDS_W-1:0] w_rd_words;
  logic [RINGS-1:0] w_wr_valid;
  logic [RINGS-1:0][ADDR_W-1:0] w_wr_addr;
  logic [RINGS-1:0][DMA_BEATS_W-1:0] w_wr_beats;
  logic [RINGS-1:0] w_wr_data_valid;
  logic [RINGS-1:0][BEAT_W-1:0] w_wr_data;
  logic [RINGS-1:0][BEAT_BYTES-1:0] w_wr_strb;
  logic [RINGS-1:0] w_wr_last;

  // Fault collectors
  logic [RINGS-1:0] f_fault;
  code_e f_code[RINGS];
  logic [RINGS-1:0][31:0] f_detail;
  logic [RINGS-1:0] f_ring_err;
  src_e f_src[RINGS];
  logic [RINGS-1:0] f_flush;
  logic [RINGS-1:0] f_flush_pending;
  logic [RINGS-1:0] f_code_open;
  logic [UNITS-1:0] unit_fault;
  logic [UNITS-1:0][7:0] unit_code;
  logic [UNITS-1:0][31:0] unit_data;
  logic halt;
  logic flush;

  // Job loops
  logic [RINGS-1:0] j_done;
  logic [RINGS-1:0][SEQ_W-1:0] j_generated;
  logic [RINGS-1:0][SEQ_W-1:0] j_generated1;
  logic [RINGS-1:0][SEQ_W-1:0] j_scored;
  logic [RINGS-1:0] j_shape_start;
  logic [RINGS-1:0] j_bnd_req;
  logic [RINGS-1:0] j_run_valid;
  logic [RINGS-1:0] j_run_prefill;
  logic [RINGS-1:0] j_run_last_only;
  logic [RINGS-1:0] j_run_decode;
  logic [RINGS-1:0] j_run_spill;
  logic [RINGS-1:0][COUNT_W-1:0] j_run_rows;
  logic [RINGS-1:0][COUNT_W-1:0] j_run_head_first;
  logic [RINGS-1:0] j_run_batched;
  logic [RINGS-1:0][SEQS-1:0] j_run_live;
  logic [RINGS-1:0] j_run_decode1;
  logic [RINGS-1:0] j_run_spill1;
  logic [RINGS-1:0][COUNT_W-1:0] j_run_rows1;
  logic [RINGS-1:0] j_tok_rd_valid;
  logic [RINGS-1:0][TOKEN_W-1:0] j_tok_rd_token;
  logic [RINGS-1:0][ADDR_W-1:0] j_logit_addr;
  logic [RINGS-1:0][31:0] j_rand_word;
  logic [RINGS-1:0][ADDR_W-1:0] j_logit_addr1;
  logic [RINGS-1:0][31:0] j_rand_word1;
  logic [RINGS-1:0] j_rd_valid;
  logic [RINGS-1:0][ADDR_W-1:0] j_rd_addr;
  logic [RINGS-1:0][DMA_WORDS_W-1:0] j_rd_words;
  src_e j_rd_src[RINGS];
  logic [RINGS-1:0] j_wr_valid;
  logic [RINGS-1:0][ADDR_W-1:0] j_wr_addr;
  logic [RINGS-1:0][DMA_BEATS_W-1:0] j_wr_beats;
  src_e j_wr_src[RINGS];
  logic [RINGS-1:0] j_wr_data_valid;
  logic [RINGS-1:0][BEAT_W-1:0] j_wr_data;
  logic [RINGS-1:0][BEAT_BYTES-1:0] j_wr_strb;
  logic [RINGS-1:0] j_wr_last;
  logic [RINGS-1:0] j_wr_open;
  logic [RINGS-1:0] j_token_err;
  logic [RINGS-1:0][SEQ_W-1:0] j_token_err_index;
  logic [RINGS-1:0] j_token_err_seq;

  // Scheduler
  logic held;
  logic run_sel;
  logic [RINGS-1:0] own;
  logic [RINGS-1:0] own_next;
  logic [RINGS-1:0] start_gnt;
  logic [RINGS-1:0] parked;
  logic [RINGS-1:0] waiting;
  logic job_bnd_go;
  logic [RINGS-1:0] job_resume;
  logic layer_bnd_req;
  logic layer_bnd_go;
  logic layer_bnd_park;
  logic [CTX_W-1:0] park_ctx;
  logic layer_resume;
  logic [CTX_W-1:0] resume_ctx;
  logic sw_shape_start;
  logic sw_bus;
  op_t sw_op;
  logic sw_wld_valid;
  logic sw_spm_valid;
  logic tbl_take;
  logic swap;

  // Shape and layer sequencer
  job_t shape;
  logic shape_start;
  logic shape_sel;
  logic shape_done;
  logic run_done;
  logic tok_rd;
  logic [POS_W-1:0] tok_rd_row;
  logic tok_rd_seq;
  logic head_done;
  logic [TOKEN_W-1:0] head_token;
  logic [TOKEN_W-1:0] head_token1;
  op_t op;
  logic wld_valid;
  logic tmx_valid;
  logic nrm_valid;
  logic att_valid;
  logic head_valid;
  logic spm_valid;

  // Ring bus
  logic [RINGS-1:0] bus_gnt;
  logic bus_block;
  logic ring_open;

  // Ring register flattening
  assign r_enable = {ring1.enable, ring0.enable};
  assign r_layer_switch = {ring1.layer_switch, ring0.layer_switch};
  assign r_base = {ring1.base, ring0.base};
  assign r_head = {ring1.head, ring0.head};
  assign r_tail = {ring1.tail, ring0.tail};
  assign r_abort = {ring1.abort, ring0.abort};
  assign ring0.busy = r_busy[0];
  assign ring0.complete = r_complete[0];
  assign ring0.complete_code = r_code[0];
  assign ring0.complete_detail = r_detail[0];
  assign ring0.complete_ring_err = r_ring_err[0];
  assign ring1.busy = r_busy[1];
  assign ring1.complete = r_complete[1];
  assign ring1.complete_code = r_code[1];
  assign ring1.complete_detail = r_detail[1];
  assign ring1.complete_ring_err = r_ring_err[1];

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

  // Only the owner of the units halts them and flushes
  assign halt = (f_fault & own) != '0;
  assign flush = f_flush != '0;
  assign job.flush = flush;
  assign dma_ctl.flush = flush;
  assign perf.job_active = r_busy != '0;

  // Ring bus. No new request is presented while a flush is pending or
  // raised, and a flush waits while a ring transfer is open, so a flush never
  // touches ring traffic.
  assign bus_block = (f_flush_pending != '0) || flush;
  assign ring_open = w_bus_open != '0;

  sn_cmd_ring_arb u_ring_arb (
      .clk(clk),
      .rst_n(rst_n),
      .want(w_bus_want),
      .gnt(bus_gnt),
      .rd_valid(w_rd_valid),
      .rd_addr(w_rd_addr),
      .rd_words(w_rd_words),
      .wr_valid(w_wr_valid),
      .wr_addr(w_wr_addr),
      .wr_beats(w_wr_beats),
      .wr_data_valid(w_wr_data_valid),
      .wr_data(w_wr_data),
      .wr_strb(w_wr_strb),
      .wr_last(w_wr_last),
      .dma_rd(dma_rd_ring),
      .dma_wr(dma_wr_ring)
  );

  // Sessions
  for (genvar s = 0; s < RINGS; s++) begin : g_ses
    sn_cmd_ring #(
        .C_CAP(C_CAP),
        .H_CAP(H_CAP),
        .F_CAP(F_CAP),
        .P_ROPE_CAP(P_ROPE_CAP)
    ) u_ring (
        .clk(clk),
        .rst_n(rst_n),
        .ring_enable(r_enable[s]),
        .ring_layer_switch(r_layer_switch[s]),
        .ring_base(r_base[s]),
        .ring_head(r_head[s]),
        .ring_tail(r_tail[s]),
        .busy(r_busy[s]),
        .complete(r_complete[s]),
        .complete_code(r_code[s]),
        .complete_detail(r_detail[s]),
        .complete_ring_err(r_ring_err[s]),
        .bus_want(w_bus_want[s]),
        .bus_gnt(bus_gnt[s]),
        .bus_block(bus_block),
        .bus_open(w_bus_open[s]),
        .rd_req_valid(w_rd_valid[s]),
        .rd_req_ready(dma_rd_ring.req_ready),
        .rd_req_addr(w_rd_addr[s]),
        .rd_req_words(w_rd_words[s]),
        .rd_data_valid(dma_rd_ring.data_valid && bus_gnt[s]),
        .rd_data(dma_rd_ring.data),
        .rd_data_last(dma_rd_ring.data_last),
        .rd_data_err(dma_rd_ring.data_err),
        .wr_req_valid(w_wr_valid[s]),
        .wr_req_ready(dma_wr_ring.req_ready),
        .wr_req_addr(w_wr_addr[s]),
        .wr_req_beats(w_wr_beats[s]),
        .wr_data_valid(w_wr_data_valid[s]),
        .wr_data_ready(dma_wr_ring.data_ready && bus_gnt[s]),
        .wr_data(w_wr_data[s]),
        .wr_strb(w_wr_strb[s]),
        .wr_data_last(w_wr_last[s]),
        .wr_resp(dma_ctl.ring_wr_resp && bus_gnt[s]),
        .wr_resp_ok(dma_ctl.ring_wr_ok),
        .dma_rd_idle(dma_ctl.rd_idle),
        .dma_wr_idle(dma_ctl.wr_idle),
        .arm(w_arm[s]),
        .arm_bus(w_arm_bus[s]),
        .clear(w_clear[s]),
        .fetching(w_fetching[s]),
        .slot_addr(w_slot_addr[s]),
        .fault(f_fault[s]),
        .flush_pending(f_flush_pending[s]),
        .code_open(f_code_open[s]),
        .fault_code(f_code[s]),
        .fault_detail(f_detail[s]),
        .fault_ring_err(f_ring_err[s]),
        .fault_src(f_src[s]),
        .mode(w_mode[s]),
        .kv_en(w_kv_en[s]),
        .layers(w_layers[s]),
        .heads(w_heads[s]),
        .ffn(w_ffn[s]),
        .vocab(w_vocab[s]),
        .window_cap(w_window[s]),
        .p_rope(w_p_rope[s]),
        .prompt(w_prompt[s]),
        .count(w_count[s]),
        .image(w_image[s]),
        .tokens(w_tokens[s]),
        .logits(w_logits[s]),
        .kv(w_kv[s]),
        .random(w_random[s]),
        .layer_switch(w_layer_switch[s]),
        .save_addr(w_save[s]),
        .batched(w_batched[s]),
        .prompt1(w_prompt1[s]),
        .count1(w_count1[s]),
        .tokens1(w_tokens1[s]),
        .logits1(w_logits1[s]),
        .kv1(w_kv1[s]),
        .random1(w_random1[s]),
        .start_req(w_start_req[s]),
        .start_gnt(start_gnt[s]),
        .own(own[s]),
        .release_units(w_release[s]),
        .job_start(w_job_start[s]),
        .job_done(j_done[s]),
        .generated(j_generated[s]),
        .generated1(j_generated1[s]),
        .scored(j_scored[s])
    );

    assign w_tag[s] = {w_image[s], w_layers[s], w_heads[s], w_ffn[s], w_vocab[s], w_p_rope[s]};

    // Job bus errors, unit faults and bad tokens belong to the owner
    sn_cmd_fault #(
        .UNITS(UNITS)
    ) u_fault (
        .clk(clk),
        .rst_n(rst_n),
        .arm(w_arm[s]),
        .arm_bus(w_arm_bus[s]),
        .clear(w_clear[s]),
        .owner(own_next[s]),
        .fetching(w_fetching[s]),
        .slot_addr(w_slot_addr[s]),
        .desc_err(dma_rd_ring.data_valid && dma_rd_ring.data_err && bus_gnt[s]),
        .ring_err(dma_ctl.ring_err),
        .ring_err_code(dma_ctl.ring_err_code),
        .unit_fault(own[s] ? unit_fault : '0),
        .unit_code(unit_code),
        .unit_data(unit_data),
        .dma_err(dma_ctl.err && own[s]),
        .dma_err_code(dma_ctl.err_code),
        .dma_err_addr(dma_ctl.err_addr),
        .dma_err_src(dma_ctl.err_src),
        .token_err(j_token_err[s]),
        .token_err_index(j_token_err_index[s]),
        .token_err_seq(j_token_err_seq[s]),
        .ring_abort(r_abort[s]),
        .flush_hold(ring_open || j_wr_open[s]),
        .fault(f_fault[s]),
        .fault_code(f_code[s]),
        .fault_detail(f_detail[s]),
        .fault_ring_err(f_ring_err[s]),
        .fault_src(f_src[s]),
        .flush(f_flush[s]),
        .flush_pending(f_flush_pending[s]),
        .code_open(f_code_open[s])
    );

    // The job loop of the session, fed from its own descriptor. Only the
    // running session sees the shared units, the job bus and its responses.
    sn_cmd_job #(
        .C_CAP(C_CAP)
    ) u_job (
        .clk(clk),
        .rst_n(rst_n),
        .halt(f_fault[s]),
        .clear(w_clear[s]),
        .start(w_job_start[s]),
        .bnd_req(j_bnd_req[s]),
        .bnd_go(job_bnd_go),
        .resume(job_resume[s]),
        .prompt(w_prompt[s]),
        .count(w_count[s]),
        .scoring_mode(w_mode[s] == MODE_SCORING),
        .sampled_mode((w_mode[s] == MODE_SAMPLED) || (w_mode[s] == MODE_BATCH_SAMPLED)),
        .batched_mode(w_batched[s]),
        .kv_mode(w_kv_en[s]),
        .window_cap(w_window[s]),
        .vocab(w_vocab[s]),
        .tokens_base(w_tokens[s]),
        .logits_base(w_logits[s]),
        .rand_base(w_random[s]),
        .prompt1(w_prompt1[s]),
        .count1(w_count1[s]),
        .tokens_base1(w_tokens1[s]),
        .logits_base1(w_logits1[s]),
        .rand_base1(w_random1[s]),
        .done(j_done[s]),
        .generated(j_generated[s]),
        .generated1(j_generated1[s]),
        .scored(j_scored[s]),
        .shape_start(j_shape_start[s]),
        .shape_done(shape_done && run_sel == 1'(s)),
        .run_valid(j_run_valid[s]),
        .run_prefill(j_run_prefill[s]),
        .run_last_only(j_run_last_only[s]),
        .run_decode(j_run_decode[s]),
        .run_spill(j_run_spill[s]),
        .run_rows(j_run_rows[s]),
        .run_head_first(j_run_head_first[s]),
        .run_batched(j_run_batched[s]),
        .run_live(j_run_live[s]),
        .run_decode1(j_run_decode1[s]),
        .run_spill1(j_run_spill1[s]),
        .run_rows1(j_run_rows1[s]),
        .run_done(run_done && run_sel == 1'(s)),
        .tok_rd(tok_rd && run_sel == 1'(s)),
        .tok_rd_row(tok_rd_row),
        .tok_rd_seq(tok_rd_seq),
        .tok_rd_valid(j_tok_rd_valid[s]),
        .tok_rd_token(j_tok_rd_token[s]),
        .head_done(head_done && run_sel == 1'(s)),
        .head_token(head_token),
        .head_token1(head_token1),
        .logit_addr(j_logit_addr[s]),
        .logit_addr1(j_logit_addr1[s]),
        .rand_word(j_rand_word[s]),
        .rand_word1(j_rand_word1[s]),
        .rd_req_valid(j_rd_valid[s]),
        .rd_req_ready(dma_rd.req_ready && run_sel == 1'(s)),
        .rd_req_addr(j_rd_addr[s]),
        .rd_req_words(j_rd_words[s]),
        .rd_req_src(j_rd_src[s]),
        .rd_data_valid(dma_rd.data_valid && run_sel == 1'(s)),
        .rd_data(dma_rd.data),
        .wr_req_valid(j_wr_valid[s]),
        .wr_req_ready(dma_wr.req_ready && run_sel == 1'(s)),
        .wr_req_addr(j_wr_addr[s]),
        .wr_req_beats(j_wr_beats[s]),
        .wr_req_src(j_wr_src[s]),
        .wr_data_valid(j_wr_data_valid[s]),
        .wr_data_ready(dma_wr.data_ready && run_sel == 1'(s)),
        .wr_data(j_wr_data[s]),
        .wr_strb(j_wr_strb[s]),
        .wr_data_last(j_wr_last[s]),
        .wr_open(j_wr_open[s]),
        .dma_wr_idle(dma_ctl.wr_idle),
        .dma_err(dma_ctl.err && own[s]),
        .resp_token(dma_ctl.resp_token && run_sel == 1'(s)),
        .resp_row(dma_ctl.resp_row && run_sel == 1'(s)),
        .resp_last(dma_ctl.resp_last),
        .resp_ok(dma_ctl.resp_ok),
        .token_err(j_token_err[s]),
        .token_err_index(j_token_err_index[s]),
        .token_err_seq(j_token_err_seq[s])
    );
  end

  // Turn scheduler and switch
  sn_cmd_sched u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .start_req(w_start_req),
      .start_gnt(start_gnt),
      .fault(f_fault),
      .release_units(w_release),
      .save_addr(w_save),
      .tag_of(w_tag),
      .held(held),
      .run_sel(run_sel),
      .own(own),
      .own_next(own_next),
      .parked(parked),
      .waiting(waiting),
      .job_bnd_req(j_bnd_req[run_sel]),
      .job_bnd_go(job_bnd_go),
      .job_resume(job_resume),
      .layer_bnd_req(layer_bnd_req),
      .layer_bnd_go(layer_bnd_go),
      .layer_bnd_park(layer_bnd_park),
      .park_ctx(park_ctx),
      .layer_resume(layer_resume),
      .resume_ctx(resume_ctx),
      .shape_start(sw_shape_start),
      .shape_done(shape_done),
      .window(shape.c),
      .halt(halt),
      .flush(flush),
      .dma_rd_idle(dma_ctl.rd_idle),
      .dma_wr_idle(dma_ctl.wr_idle),
      .panels_empty(job.panels_empty),
      .tile_empty(job.tile_empty),
      .sw_bus(sw_bus),
      .sw_op(sw_op),
      .sw_wld_valid(sw_wld_valid),
      .wld_ready(op_wld.ready),
      .wld_done(op_wld.done),
      .sw_spm_valid(sw_spm_valid),
      .spm_ready(op_spm.ready),
      .spm_done(op_spm.done),
      .tbl_take(tbl_take),
      .swap(swap)
  );

  assign tbl_take = op_wld.valid && op_wld.ready && (op_wld.op.kind == OP_TBL_JOB);

  // Job shape of the session that starts or takes the units. A job start
  // asks in the cycle of its grant, before run_sel follows.
  assign shape_start = (j_shape_start != '0) || sw_shape_start;
  assign shape_sel = j_shape_start[1] || (!j_shape_start[0] && run_sel);

  sn_cmd_shape u_shape (
      .clk(clk),
      .rst_n(rst_n),
      .halt(halt),
      .start(shape_start),
      .mode(w_mode[shape_sel]),
      .kv_en(w_kv_en[shape_sel]),
      .layers(w_layers[shape_sel]),
      .heads(w_heads[shape_sel]),
      .ffn(w_ffn[shape_sel]),
      .vocab(w_vocab[shape_sel]),
      .window_cap(w_window[shape_sel]),
      .p_rope(w_p_rope[shape_sel]),
      .image(w_image[shape_sel]),
      .tokens(w_tokens[shape_sel]),
      .logits(w_logits[shape_sel]),
      .kv(w_kv[shape_sel]),
      .random(w_random[shape_sel]),
      .kv1(w_kv1[shape_sel]),
      .job(shape),
      .done(shape_done)
  );

  assign job.job = shape;

  sn_cmd_layer #(
      .FFN_ROWS(FFN_ROWS)
  ) u_layer (
      .clk(clk),
      .rst_n(rst_n),
      .halt(halt),
      .run_valid(j_run_valid[run_sel]),
      .run_prefill(j_run_prefill[run_sel]),
      .run_last_only(j_run_last_only[run_sel]),
      .run_decode(j_run_decode[run_sel]),
      .run_spill(j_run_spill[run_sel]),
      .run_rows(j_run_rows[run_sel]),
      .run_head_first(j_run_head_first[run_sel]),
      .layers(shape.layers),
      .logit_addr(j_logit_addr[run_sel]),
      .rand_word(j_rand_word[run_sel]),
      .run_done(run_done),
      .run_batched(j_run_batched[run_sel]),
      .run_live(j_run_live[run_sel]),
      .run_decode1(j_run_decode1[run_sel]),
      .run_spill1(j_run_spill1[run_sel]),
      .run_rows1(j_run_rows1[run_sel]),
      .window(shape.c),
      .logit_addr1(j_logit_addr1[run_sel]),
      .rand_word1(j_rand_word1[run_sel]),
      .layer_switch(w_layer_switch[run_sel]),
      .bnd_req(layer_bnd_req),
      .bnd_go(layer_bnd_go),
      .bnd_park(layer_bnd_park),
      .park_ctx(park_ctx),
      .resume_valid(layer_resume),
      .resume_ctx(resume_ctx),
      .tok_rd(tok_rd),
      .tok_rd_row(tok_rd_row),
      .tok_rd_seq(tok_rd_seq),
      .tok_rd_valid(j_tok_rd_valid[run_sel]),
      .tok_rd_token(j_tok_rd_token[run_sel]),
      .head_done(head_done),
      .head_token(head_token),
      .head_token1(head_token1),
      .op(op),
      .wld_valid(wld_valid),
      .wld_ready(op_wld.ready && !sw_bus),
      .wld_done(op_wld.done && !sw_bus),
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
      .head_data1(op_head.done_data[16+:TOKEN_W]),
      .spm_valid(spm_valid),
      .spm_ready(op_spm.ready && !sw_bus),
      .spm_done(op_spm.done && !sw_bus),
      .bus_wr_idle(dma_ctl.wr_idle),
      .sink_kv_done(sink_kv.last_done),
      .sink_ffn_done(sink_ffn.last_done)
  );

  // Operation issue: the switch owns the op bus from the park to the resume
  assign op_wld.valid = sw_bus ? sw_wld_valid : wld_valid;
  assign op_wld.op = sw_bus ? sw_op : op;
  assign op_tmx.valid = tmx_valid && !sw_bus;
  assign op_tmx.op = op;
  assign op_nrm.valid = nrm_valid && !sw_bus;
  assign op_nrm.op = op;
  assign op_att.valid = att_valid && !sw_bus;
  assign op_att.op = op;
  assign op_head.valid = head_valid && !sw_bus;
  assign op_head.op = op;
  assign op_spm.valid = sw_bus ? sw_spm_valid : spm_valid;
  assign op_spm.op = sw_bus ? sw_op : op;

  // Job bus: the running session alone. Every job write is a token write.
  assign dma_rd.req_valid = j_rd_valid[run_sel];
  assign dma_rd.req_addr = j_rd_addr[run_sel];
  assign dma_rd.req_src = j_rd_src[run_sel];
  assign dma_rd.req_words = j_rd_words[run_sel];
  assign dma_ctl.wr_token = 1'b1;
  assign dma_wr.req_valid = j_wr_valid[run_sel];
  assign dma_wr.req_addr = j_wr_addr[run_sel];
  assign dma_wr.req_src = j_wr_src[run_sel];
  assign dma_wr.req_beats = j_wr_beats[run_sel];
  assign dma_wr.data_valid = j_wr_data_valid[run_sel];
  assign dma_wr.data = j_wr_data[run_sel];
  assign dma_wr.strb = j_wr_strb[run_sel];
  assign dma_wr.data_last = j_wr_last[run_sel];

endmodule
