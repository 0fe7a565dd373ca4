// Formal top: sn_cmd with both rings, the job shape cut out, and a bus that
// answers every request within WAIT cycles. The layer sequencer is cut out
// too, unless LAYER_BUILT is defined.
module sched_cmd_formal
  import sn_pkg::*;
#(
    parameter  int C_CAP      = 4,
    parameter  int H_CAP      = 1,
    parameter  int F_CAP      = 16,
    parameter  int P_ROPE_CAP = 4,
    parameter  int WAIT       = 1,
    localparam int CTX_W      = LAYER_W + 3 * COUNT_W + 8,
    localparam int AGE_W      = 6
) (
    input logic clk,
    input logic rst_n,

    // Ring registers of both rings
    input logic [RINGS-1:0] ring_enable,
    input logic [RINGS-1:0] ring_layer_switch,
    input logic [RINGS-1:0][ADDR_W-1:6] ring_base,
    input logic [RINGS-1:0][15:0] ring_head,
    input logic [RINGS-1:0][15:0] ring_tail,
    input logic [RINGS-1:0] ring_abort,

    // Descriptor and token choices
    input logic [RINGS-1:0][1:0] mode_choice,
    input logic [RINGS-1:0][3:0] prompt_choice,
    input logic [RINGS-1:0][3:0] count_choice,
    input logic [5:0] token_choice,

    // Bus choices
    input logic [5:0] ready_choice,
    input logic [3:0] beat_choice,
    input logic [1:0] resp_choice,

    // Unit choices, index 0 wld, 1 tmx, 2 nrm, 3 att, 4 head, 5 spm
    input logic [5:0] unit_ready_choice,
    input logic [5:0] unit_done_choice,
    input logic [5:0][31:0] unit_data_choice,

    // Shape and layer sequencer choices
    input logic shape_done_choice,

    // Epilogue sinks and weight path, with the layer sequencer as built
    input logic [1:0] sink_choice,
    input logic [2:0] weight_choice
);

  localparam int DESC_BEATS = 3;
  localparam logic [4:0] R_RUN = 5'd8;

  sn_ring_if ring0 ();
  sn_ring_if ring1 ();
  sn_perf_if perf ();
  sn_job_if job_bus ();
  sn_dma_ctl_if dma_ctl ();
  sn_op_if op_wld ();
  sn_op_if op_tmx ();
  sn_op_if op_nrm ();
  sn_op_if op_att ();
  sn_op_if op_head ();
  sn_op_if op_spm ();
  sn_sink_if sink_ffn ();
  sn_sink_if sink_kv ();
  sn_dma_rd_if rd_job ();
  sn_dma_wr_if wr_job ();
  sn_dma_rd_if rd_ring ();
  sn_dma_wr_if wr_ring ();

  sn_cmd #(
      .C_CAP(C_CAP),
      .H_CAP(H_CAP),
      .F_CAP(F_CAP),
      .P_ROPE_CAP(P_ROPE_CAP)
  ) u_cmd (
      .clk(clk),
      .rst_n(rst_n),
      .ring0(ring0.cmd),
      .ring1(ring1.cmd),
      .perf(perf.cmd),
      .job(job_bus.cmd),
      .dma_ctl(dma_ctl.cmd),
      .dma_rd(rd_job.client),
      .dma_wr(wr_job.client),
      .dma_rd_ring(rd_ring.client),
      .dma_wr_ring(wr_ring.client),
      .op_wld(op_wld.cmd),
      .op_tmx(op_tmx.cmd),
      .op_nrm(op_nrm.cmd),
      .op_att(op_att.cmd),
      .op_head(op_head.cmd),
      .op_spm(op_spm.cmd),
      .sink_ffn(sink_ffn.cmd),
      .sink_kv(sink_kv.cmd)
  );

  // Reset in the first cycle only
  logic started = 1'b0;
  logic checking = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) checking <= 1'b1;
  end

  assume property (@(posedge clk) rst_n == started);

  // Ring registers as sn_csr keeps them, with the base at zero, two slots per
  // ring and the head held while a job runs
  logic [RINGS-1:0] busy;
  logic [RINGS-1:0] busy_q;
  logic [RINGS-1:0] complete;
  logic [RINGS-1:0][15:0] head_q;

  assign ring0.enable = ring_enable[0];
  assign ring0.layer_switch = ring_layer_switch[0];
  assign ring0.base = ring_base[0];
  assign ring0.size = '0;
  assign ring0.head = ring_head[0];
  assign ring0.tail = ring_tail[0];
  assign ring0.abort = ring_abort[0];
  assign ring1.enable = ring_enable[1];
  assign ring1.layer_switch = ring_layer_switch[1];
  assign ring1.base = ring_base[1];
  assign ring1.size = '0;
  assign ring1.head = ring_head[1];
  assign ring1.tail = ring_tail[1];
  assign ring1.abort = ring_abort[1];
  assign busy = {ring1.busy, ring0.busy};
  assign complete = {ring1.complete, ring0.complete};

  always_ff @(posedge clk) begin
    busy_q <= busy;
    head_q <= ring_head;
  end

  for (genvar r = 0; r < RINGS; r++) begin : g_regs
    assume property (@(posedge clk) ring_base[r] == '0);
    assume property (@(posedge clk) ring_head[r] <= 16'd1 && ring_tail[r] <= 16'd1);
    assume property (@(posedge clk) !(busy[r] && busy_q[r]) || ring_head[r] == head_q[r]);
  end

  // Ring reads: one at a time, a beat for every four words within WAIT cycles
  logic [1:0] desc_left;
  logic [1:0] desc_beat;
  logic desc_sel;
  logic [AGE_W-1:0] ring_rd_age;
  logic [BEAT_W-1:0] desc_data;

  assign rd_ring.req_ready = (desc_left == '0) && (ready_choice[0] || ring_rd_age == AGE_W'(WAIT));
  assign rd_ring.data_valid = (desc_left != '0) && (beat_choice[0] || ring_rd_age == AGE_W'(WAIT));
  assign rd_ring.data_last = (desc_left == 2'd1);
  assign rd_ring.data_err = 1'b0;
  assign rd_ring.data = desc_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_left   <= '0;
      desc_beat   <= '0;
      ring_rd_age <= '0;
    end else begin
      if (rd_ring.req_valid && rd_ring.req_ready) begin
        desc_left <= 2'((rd_ring.req_words + 3) >> 2);
        desc_beat <= '0;
        desc_sel  <= u_cmd.bus_gnt[1];
      end else if (rd_ring.data_valid) begin
        desc_left <= desc_left - 1'b1;
        desc_beat <= desc_beat + 1'b1;
      end
      if ((rd_ring.req_valid && !rd_ring.req_ready) ||
          (desc_left != '0 && !rd_ring.data_valid)) begin
        ring_rd_age <= ring_rd_age + 1'b1;
      end else begin
        ring_rd_age <= '0;
      end
    end
  end

  // A small descriptor (L 1, H 1, F 16, V 64, C 2) with MODE, P and N free
  always_comb begin
    desc_data = '0;
    case (desc_beat)
      2'd0: begin
        desc_data[1:0] = mode_choice[desc_sel];
        desc_data[39:32] = 8'd1;
        desc_data[47:40] = 8'd1;
        desc_data[63:48] = 16'd16;
        desc_data[79:64] = 16'd64;
        desc_data[95:80] = 16'd2;
        desc_data[111:96] = 16'd2;
      end
      2'd1: begin
        desc_data[3:0] = prompt_choice[desc_sel];
        desc_data[19:16] = count_choice[desc_sel];
        desc_data[63:32] = 32'h0000_1000;
        desc_data[95:64] = 32'h0000_2000;
        desc_data[127:96] = 32'h0000_3000;
      end
      default: begin
        desc_data[31:0]  = 32'h0000_4000;
        desc_data[63:32] = 32'h0000_5000;
        desc_data[95:64] = 32'h0000_6000;
      end
    endcase
`ifdef LAYER_BUILT
    // Each ring has its own image, so a switch reloads the tables
    if (desc_beat == 2'd1) desc_data[48] = desc_sel;
`endif
  end

  // Ring writes: a status beat taken within WAIT cycles, answered within WAIT
  logic ring_wr_idle;

  assign dma_ctl.ring_wr_ok = 1'b1;
  assign dma_ctl.ring_err = 1'b0;
  assign dma_ctl.ring_err_code = CODE_NONE;

  sched_wr_slave #(
      .WAIT (WAIT),
      .AGE_W(AGE_W)
  ) u_ring_wr (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(wr_ring.req_valid),
      .req_ready(wr_ring.req_ready),
      .data_valid(wr_ring.data_valid),
      .data_ready(wr_ring.data_ready),
      .resp(dma_ctl.ring_wr_resp),
      .idle(ring_wr_idle),
      .req_choice(ready_choice[1]),
      .data_choice(ready_choice[2]),
      .resp_choice(resp_choice[0])
  );

  // Job reads: one beat per request (window tokens, random words)
  logic job_rd_due;
  logic [AGE_W-1:0] job_rd_age;

  assign rd_job.req_ready = !job_rd_due && (ready_choice[3] || job_rd_age == AGE_W'(WAIT));
  assign rd_job.data_valid = job_rd_due && (beat_choice[1] || job_rd_age == AGE_W'(WAIT));
  assign rd_job.data = BEAT_W'(token_choice);
  assign rd_job.data_last = 1'b1;
  assign rd_job.data_err = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n || dma_ctl.flush) begin
      job_rd_due <= 1'b0;
      job_rd_age <= '0;
    end else begin
      if (rd_job.req_valid && rd_job.req_ready) job_rd_due <= 1'b1;
      if (rd_job.data_valid) job_rd_due <= 1'b0;
      if ((rd_job.req_valid && !rd_job.req_ready) || (job_rd_due && !rd_job.data_valid)) begin
        job_rd_age <= job_rd_age + 1'b1;
      end else begin
        job_rd_age <= '0;
      end
    end
  end

  // Job writes: token writes of one beat, each answered within WAIT cycles
  logic job_wr_resp;
  logic job_wr_idle;

  assign dma_ctl.resp_token = job_wr_resp;
  assign dma_ctl.resp_row = 1'b0;
  assign dma_ctl.resp_last = 1'b1;
  assign dma_ctl.resp_ok = 1'b1;
  assign dma_ctl.err = 1'b0;
  assign dma_ctl.err_code = CODE_NONE;
  assign dma_ctl.err_addr = '0;

  sched_wr_slave #(
      .WAIT (WAIT),
      .AGE_W(AGE_W)
  ) u_job_wr (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(wr_job.req_valid),
      .req_ready(wr_job.req_ready),
      .data_valid(wr_job.data_valid),
      .data_ready(wr_job.data_ready),
      .resp(job_wr_resp),
      .idle(job_wr_idle),
      .req_choice(ready_choice[4]),
      .data_choice(ready_choice[5]),
      .resp_choice(resp_choice[1])
  );

  // Bus state seen by sn_cmd
  assign dma_ctl.rd_idle = !job_rd_due && (desc_left == '0);
  assign dma_ctl.wr_idle = job_wr_idle && ring_wr_idle;

  // Units answer within WAIT cycles and never fault
  logic [5:0] unit_active;

`ifndef LAYER_BUILT
  // The weight path holds nothing, because the cut sequencer issues no matmul
  assign job_bus.panels_empty = 1'b1;
  assign job_bus.tile_empty = 1'b1;
  assign sink_kv.last_done = 1'b0;
  assign sink_ffn.last_done = 1'b0;
`else
  // Epilogue sinks, one last_done per matmul they receive
  logic tmx_take;
  logic tmx_to_kv;
  logic [3:0] kv_pending;
  logic [3:0] ffn_pending;

  assign tmx_take = op_tmx.valid && op_tmx.ready;
  assign tmx_to_kv = (op_tmx.op.matrix == MAT_K) || (op_tmx.op.matrix == MAT_V);
  assign sink_kv.last_done = sink_choice[0] && (kv_pending != '0);
  assign sink_ffn.last_done = sink_choice[1] && (ffn_pending != '0);

  always_ff @(posedge clk) begin
    if (!rst_n || job_bus.flush) begin
      kv_pending  <= '0;
      ffn_pending <= '0;
    end else begin
      kv_pending  <= kv_pending + 4'(tmx_take && tmx_to_kv) - 4'(sink_kv.last_done);
      ffn_pending <= ffn_pending + 4'(tmx_take && !tmx_to_kv) - 4'(sink_ffn.last_done);
    end
  end

  // Weight path. The loader may hold panels from any operation offered to it
  // and pass tiles to the array while it does, and each keeps its content
  // for any time after its operations are done. Only an offered operation or
  // a tile fills them. The empty flags are registered and low while an
  // operation is offered, as in sn_wld and sn_tmx.
  logic panels_held;
  logic tile_held;
  logic tile_valid;

  assign tile_valid = panels_held && weight_choice[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      panels_held <= 1'b0;
      tile_held <= 1'b0;
      job_bus.panels_empty <= 1'b0;
      job_bus.tile_empty <= 1'b0;
    end else begin
      if (op_wld.valid) panels_held <= 1'b1;
      else if (!unit_active[0] && weight_choice[1]) panels_held <= 1'b0;
      if (op_tmx.valid || tile_valid) tile_held <= 1'b1;
      else if (!unit_active[1] && weight_choice[2]) tile_held <= 1'b0;
      job_bus.panels_empty <= !panels_held && !op_wld.valid;
      job_bus.tile_empty   <= !tile_held && !op_tmx.valid && !tile_valid;
    end
  end
`endif

  abort_unit #(
      .DONE_WAIT(WAIT)
  ) u_wld (
      .clk(clk),
      .rst_n(rst_n),
      .flush(job_bus.flush),
      .op(op_wld.unit),
      .ready_choice(unit_ready_choice[0]),
      .done_choice(unit_done_choice[0]),
      .done_data_choice(unit_data_choice[0]),
      .fault_choice(1'b0),
      .fault_code_choice('0),
      .fault_data_choice('0),
      .active(unit_active[0])
  );

  abort_unit #(
      .DONE_WAIT(WAIT)
  ) u_tmx (
      .clk(clk),
      .rst_n(rst_n),
      .flush(job_bus.flush),
      .op(op_tmx.unit),
      .ready_choice(unit_ready_choice[1]),
      .done_choice(unit_done_choice[1]),
      .done_data_choice(unit_data_choice[1]),
      .fault_choice(1'b0),
      .fault_code_choice('0),
      .fault_data_choice('0),
      .active(unit_active[1])
  );

  abort_unit #(
      .DONE_WAIT(WAIT)
  ) u_nrm (
      .clk(clk),
      .rst_n(rst_n),
      .flush(job_bus.flush),
      .op(op_nrm.unit),
      .ready_choice(unit_ready_choice[2]),
      .done_choice(unit_done_choice[2]),
      .done_data_choice(unit_data_choice[2]),
      .fault_choice(1'b0),
      .fault_code_choice('0),
      .fault_data_choice('0),
      .active(unit_active[2])
  );

  abort_unit #(
      .DONE_WAIT(WAIT)
  ) u_att (
      .clk(clk),
      .rst_n(rst_n),
      .flush(job_bus.flush),
      .op(op_att.unit),
      .ready_choice(unit_ready_choice[3]),
      .done_choice(unit_done_choice[3]),
      .done_data_choice(unit_data_choice[3]),
      .fault_choice(1'b0),
      .fault_code_choice('0),
      .fault_data_choice('0),
      .active(unit_active[3])
  );

  abort_unit #(
      .DONE_WAIT(WAIT)
  ) u_head (
      .clk(clk),
      .rst_n(rst_n),
      .flush(job_bus.flush),
      .op(op_head.unit),
      .ready_choice(unit_ready_choice[4]),
      .done_choice(unit_done_choice[4]),
      .done_data_choice(unit_data_choice[4]),
      .fault_choice(1'b0),
      .fault_code_choice('0),
      .fault_data_choice('0),
      .active(unit_active[4])
  );

  abort_unit #(
      .DONE_WAIT(WAIT)
  ) u_spm (
      .clk(clk),
      .rst_n(rst_n),
      .flush(job_bus.flush),
      .op(op_spm.unit),
      .ready_choice(unit_ready_choice[5]),
      .done_choice(unit_done_choice[5]),
      .done_data_choice(unit_data_choice[5]),
      .fault_choice(1'b0),
      .fault_code_choice('0),
      .fault_data_choice('0),
      .active(unit_active[5])
  );

  // Cut job shape: done within WAIT cycles of its start, emptied by a halt
  logic shape_busy;
  logic [AGE_W-1:0] shape_age;

  always_ff @(posedge clk) begin
    if (!rst_n || u_cmd.halt || u_cmd.shape_done) begin
      shape_busy <= 1'b0;
      shape_age  <= '0;
    end else if (u_cmd.shape_start) begin
      shape_busy <= 1'b1;
      shape_age  <= '0;
    end else if (shape_busy) begin
      shape_age <= shape_age + 1'b1;
    end
  end

  assume property (@(posedge clk) u_cmd.shape_done == (shape_busy && (shape_done_choice ||
                                                                      shape_age == AGE_W'(WAIT))));

`ifndef LAYER_BUILT
  // Cut layer sequencer: it issues no operation and reads no token. It ends
  // each run it took, and a run of a job with LAYER_SWITCH may stop at a
  // boundary, park there and be resumed.
  logic layer_busy;
  logic layer_prefill;
  logic layer_take;
  logic layer_parks;

  assign layer_take  = !layer_busy && u_cmd.j_run_valid[u_cmd.run_sel];
  assign layer_parks = u_cmd.layer_bnd_req && u_cmd.layer_bnd_park;

  always_ff @(posedge clk) begin
    if (!rst_n || u_cmd.halt) begin
      layer_busy <= 1'b0;
      layer_prefill <= 1'b0;
    end else if (layer_take) begin
      layer_busy <= 1'b1;
      layer_prefill <= u_cmd.j_run_prefill[u_cmd.run_sel];
    end else if (u_cmd.layer_resume) begin
      layer_busy <= 1'b1;
      layer_prefill <= 1'b1;
    end else if (u_cmd.run_done || layer_parks) begin
      layer_busy <= 1'b0;
    end
  end

  assume property (@(posedge clk)
      !(u_cmd.wld_valid || u_cmd.tmx_valid || u_cmd.nrm_valid || u_cmd.att_valid ||
        u_cmd.head_valid || u_cmd.spm_valid || u_cmd.tok_rd));
  assume property (@(posedge clk)
      !u_cmd.run_done || (layer_busy && !u_cmd.layer_bnd_req && !u_cmd.halt));
  assume property (@(posedge clk) !u_cmd.head_done || (layer_busy && layer_prefill));
  assume property (@(posedge clk)
      !u_cmd.layer_bnd_req || (layer_busy && layer_prefill && !u_cmd.sw_bus && !u_cmd.halt &&
                               u_cmd.w_layer_switch[u_cmd.run_sel]));
`else
  // The job shape of every descriptor has one layer
  assume property (@(posedge clk) u_cmd.shape.layers == (LAYER_W + 1)'(1));
`endif

  // Boundaries as sn_cmd_chk sees them
  logic boundary;
  logic other;

  assign other = !u_cmd.run_sel;
  assign boundary = u_cmd.held && !u_cmd.sw_bus &&
      (u_cmd.j_bnd_req[u_cmd.run_sel] || u_cmd.layer_bnd_req);

  a_turns_alternate :
  assert property (@(posedge clk)
      !checking || !(boundary && u_cmd.waiting[other]) ||
      (!u_cmd.job_bnd_go && (u_cmd.layer_bnd_park || !u_cmd.layer_bnd_req)));
  a_no_switch_alone :
  assert property (@(posedge clk)
      !checking || !(boundary && !u_cmd.waiting[other]) ||
      (u_cmd.job_bnd_go && !u_cmd.layer_bnd_park));

  // A parked session keeps its job loop, descriptor and layer context, and
  // the abort of a parked job ends it without a flush
  logic [RINGS-1:0] parked_q;
  logic [RINGS-1:0] fault_q;
  logic [RINGS-1:0][4:0] job_state;
  logic [RINGS-1:0][4:0] job_state_q;
  logic [RINGS-1:0][DESC_BEATS*BEAT_W-1:0] desc;
  logic [RINGS-1:0][DESC_BEATS*BEAT_W-1:0] desc_q;
  logic [RINGS-1:0][CTX_W-1:0] ctx_q;
  logic [RINGS-1:0] abort_open;
  logic [RINGS-1:0] parked_abort;

  assign job_state = {u_cmd.g_ses[1].u_job.state, u_cmd.g_ses[0].u_job.state};
  assign desc = {u_cmd.g_ses[1].u_ring.desc, u_cmd.g_ses[0].u_ring.desc};

  always_ff @(posedge clk) begin
    parked_q <= u_cmd.parked;
    fault_q <= u_cmd.f_fault;
    job_state_q <= job_state;
    desc_q <= desc;
    ctx_q <= u_cmd.u_sched.ctx;
  end

  for (genvar r = 0; r < RINGS; r++) begin : g_ring
    // An abort taken by a parked job that does not hold the units. One that
    // comes in the cycle the free units go to that job counts as an abort of
    // the running job and flushes.
    assign parked_abort[r] = ring_abort[r] && u_cmd.parked[r] && !u_cmd.own[r] &&
        !u_cmd.own_next[r] && !u_cmd.f_fault[r] && u_cmd.g_ses[r].u_ring.state == R_RUN;

    always_ff @(posedge clk) begin
      if (!rst_n || complete[r]) begin
        abort_open[r] <= 1'b0;
      end else if (parked_abort[r]) begin
        abort_open[r] <= 1'b1;
      end
    end

    a_parked_stable :
    assert property (@(posedge clk)
        !checking || !(parked_q[r] && u_cmd.parked[r] && !fault_q[r] && !u_cmd.f_fault[r]) ||
        (job_state[r] == job_state_q[r] && desc[r] == desc_q[r] &&
         u_cmd.u_sched.ctx[r] == ctx_q[r]));

    a_parked_abort_no_flush :
    assert property (@(posedge clk) !checking || !abort_open[r] ||
        (!u_cmd.f_flush_pending[r] && !u_cmd.f_flush[r]));
  end

`ifdef LAYER_BUILT
  // Between the park and the resume the switch alone issues operations:
  // OP_TBL_JOB to the loader and OP_SAVE or OP_RESTORE to spm
  logic sequencer_valid;
  logic other_valid;

  assign sequencer_valid = u_cmd.wld_valid || u_cmd.tmx_valid || u_cmd.nrm_valid ||
      u_cmd.att_valid || u_cmd.head_valid || u_cmd.spm_valid;
  assign other_valid = op_tmx.valid || op_nrm.valid || op_att.valid || op_head.valid;

  a_switch_ops_only :
  assert property (@(posedge clk) !checking || !u_cmd.sw_bus || !(sequencer_valid || other_valid));
  a_switch_wld_kind :
  assert property (@(posedge clk)
      !checking || !(u_cmd.sw_bus && op_wld.valid) || op_wld.op.kind == OP_TBL_JOB);
  a_switch_spm_kind :
  assert property (@(posedge clk)
      !checking || !(u_cmd.sw_bus && op_spm.valid) ||
      (op_spm.op.kind == OP_SAVE || op_spm.op.kind == OP_RESTORE));
  a_save_restore_in_switch :
  assert property (@(posedge clk)
      !checking || !(op_spm.valid && (op_spm.op.kind == OP_SAVE || op_spm.op.kind == OP_RESTORE)) ||
      u_cmd.sw_bus);

  // The weight path is empty when the units change hands
  a_swap_empty :
  assert property (@(posedge clk)
      !checking || !u_cmd.swap || (job_bus.panels_empty && job_bus.tile_empty));

`ifndef NO_INVARIANTS
  // Induction invariants. They name the states of sn_cmd_sched, sn_cmd_layer,
  // sn_cmd_job and sn_cmd_ring by their encoding, so they must follow the RTL.
  localparam logic [3:0] SW_IDLE = 4'd0;
  localparam logic [3:0] SW_SAVE = 4'd2;
  localparam logic [3:0] SW_SWAP = 4'd5;
  localparam logic [4:0] S_IDLE = 5'd0;
  localparam logic [4:0] S_TABLES = 5'd1;
  localparam logic [4:0] S_TABLES_WAIT = 5'd2;
  localparam logic [4:0] J_IDLE = 5'd0;
  localparam logic [4:0] J_TABLES = 5'd2;
  localparam logic [4:0] J_RUN_WAIT = 5'd17;
  localparam logic [4:0] J_TOKEN_DATA = 5'd19;
  localparam logic [4:0] J_PARK = 5'd27;
  localparam logic [4:0] R_DRAIN = 5'd9;

  logic [3:0] sw;
  logic [4:0] layer_state;
  logic [RINGS-1:0][4:0] walker_state;
  logic [RINGS-1:0] drain_owner;
  logic run_sel;
  logic layer_tables;
  logic layer_job;

  assign sw = u_cmd.u_sched.sw;
  assign layer_state = u_cmd.u_layer.state;
  assign walker_state = {u_cmd.g_ses[1].u_ring.state, u_cmd.g_ses[0].u_ring.state};
  assign drain_owner = {u_cmd.g_ses[1].u_ring.drain_owner, u_cmd.g_ses[0].u_ring.drain_owner};
  assign run_sel = u_cmd.run_sel;
  assign layer_tables = (layer_state == S_TABLES || layer_state == S_TABLES_WAIT);
  assign layer_job = u_cmd.held && !u_cmd.parked[run_sel] &&
      ((job_state[run_sel] == J_TABLES && (layer_tables || layer_state == S_IDLE)) ||
       (job_state[run_sel] == J_RUN_WAIT && !layer_tables));

  // The switch runs for a parked session that holds the units, and the layer
  // sequencer only for the running job's table load or run
  a_sw_parked :
  assert property (@(posedge clk)
      !checking || sw == SW_IDLE || (u_cmd.held && u_cmd.parked[run_sel]));
  a_layer_job :
  assert property (@(posedge clk) !checking || layer_state == S_IDLE || u_cmd.halt || layer_job);
  a_run_done_job :
  assert property (@(posedge clk)
      !checking || !u_cmd.run_done || (layer_state == S_IDLE && layer_job));

  // Weight path flags against their content, and both empty from the drain
  // to the swap
  a_panels_flag :
  assert property (@(posedge clk) !checking || !job_bus.panels_empty || !panels_held);
  a_tile_flag :
  assert property (@(posedge clk) !checking || !job_bus.tile_empty || !tile_held);
  a_drained :
  assert property (@(posedge clk)
      !checking || !(sw >= SW_SAVE && sw <= SW_SWAP) ||
      (job_bus.panels_empty && job_bus.tile_empty));

  // A job loop runs only for its walker and for the owner of the units, or
  // waits parked at the kind of boundary it parked at
  for (genvar r = 0; r < RINGS; r++) begin : g_invariants
    a_parked_job :
    assert property (@(posedge clk)
        !checking || !u_cmd.parked[r] || u_cmd.f_fault[r] ||
        job_state[r] == (u_cmd.u_sched.park_layer[r] ? J_RUN_WAIT : J_PARK));
    a_job_owner :
    assert property (@(posedge clk)
        !checking || job_state[r] == J_IDLE || u_cmd.own[r] || u_cmd.parked[r]);
    a_job_walker :
    assert property (@(posedge clk)
        !checking || job_state[r] == J_IDLE || walker_state[r] == R_RUN ||
        (walker_state[r] == R_DRAIN && drain_owner[r] && u_cmd.f_fault[r] &&
         job_state[r] == J_TOKEN_DATA));
    a_token_data :
    assert property (@(posedge clk)
        !checking || job_state[r] != J_TOKEN_DATA || (u_cmd.own[r] && u_job_wr.data_due));
  end
`endif

`ifdef SWITCH_COVER
  // Fastest run for the covers: one greedy job with LAYER_SWITCH on each ring
  // (P 1, N 2), and every unit, sink and bus answer in the next cycle. Ring 1
  // is aborted once its table load is done, so that ring 0 resumes on the
  // free units with a tag miss.
  assume property (@(posedge clk)
      ring_enable == '1 && ring_layer_switch == '1 && ring_head == '0 &&
      ring_tail == {16'd1, 16'd1});
  assume property (@(posedge clk)
      !ring_abort[0] && ring_abort[1] == (u_cmd.run_done && u_cmd.run_sel));
  assume property (@(posedge clk)
      mode_choice == '0 && prompt_choice == {4'd1, 4'd1} && count_choice == {4'd2, 4'd2});
  assume property (@(posedge clk)
      ready_choice == '1 && beat_choice == '1 && resp_choice == '1 && unit_ready_choice == '1 &&
      unit_done_choice == '1 && shape_done_choice && sink_choice == '1 && weight_choice == 3'b110);
`endif

  // A save, the swap after a layer park, a table reload and a restore
  c_save :
  cover property (@(posedge clk)
      checking && u_cmd.sw_bus && op_spm.valid && op_spm.ready && op_spm.op.kind == OP_SAVE);
  c_swap :
  cover property (@(posedge clk) checking && u_cmd.swap && u_cmd.u_sched.park_layer[u_cmd.run_sel]);
  c_table :
  cover property (@(posedge clk) checking && u_cmd.sw_bus && op_wld.valid && op_wld.ready);
  c_restore :
  cover property (@(posedge clk)
      checking && u_cmd.sw_bus && op_spm.valid && op_spm.ready && op_spm.op.kind == OP_RESTORE);
`endif

endmodule
