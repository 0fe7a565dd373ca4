// Formal top: the turn scheduler with both sessions as small free models
module sched_formal
  import sn_pkg::*;
#(
    parameter  int WAIT        = 2,
    parameter  int ROWS_MAX    = 4,
    parameter  int TURN_LIMIT  = 17,
    localparam int CTX_W       = LAYER_W + 3 * COUNT_W + 8,
    localparam int CTX_BATCHED = LAYER_W + 2 * COUNT_W + 3,
    localparam int TAG_W       = ADDR_W + (LAYER_W + 1) + (HEAD_W + 1) + FDIM_W + VOCAB_W + COUNT_W,
    localparam int AGE_W       = 6
) (
    input logic clk,
    input logic rst_n,

    // Session choices
    input logic [RINGS-1:0] ready_choice,
    input logic [RINGS-1:0] fault_choice,
    input logic [RINGS-1:0] end_choice,
    input logic [RINGS-1:0] release_choice,
    input logic run_start_choice,
    input logic run_end_choice,
    input logic job_bnd_choice,
    input logic layer_bnd_choice,
    input logic [CTX_W-1:0] park_ctx,
    input logic [RINGS-1:0][ADDR_W-1:0] save_addr,
    input logic [RINGS-1:0][TAG_W-1:0] tag_of,
    input logic tbl_choice,
    input logic flush_choice,

    // Unit and bus choices
    input logic shape_done_choice,
    input logic wld_ready_choice,
    input logic wld_done_choice,
    input logic spm_ready_choice,
    input logic spm_done_choice,
    input logic [3:0] idle_choice,
    input logic [1:0] weight_choice
);

  localparam logic [1:0] M_IDLE = 2'd0;
  localparam logic [1:0] M_READY = 2'd1;
  localparam logic [1:0] M_RUN = 2'd2;
  localparam logic [1:0] M_END = 2'd3;

  logic [RINGS-1:0] start_req;
  logic [RINGS-1:0] start_gnt;
  logic [RINGS-1:0] fault;
  logic [RINGS-1:0] release_units;
  logic held;
  logic run_sel;
  logic [RINGS-1:0] own;
  logic [RINGS-1:0] own_next;
  logic [RINGS-1:0] parked;
  logic [RINGS-1:0] waiting;
  logic job_bnd_req;
  logic job_bnd_go;
  logic [RINGS-1:0] job_resume;
  logic layer_bnd_req;
  logic layer_bnd_go;
  logic layer_bnd_park;
  logic layer_resume;
  logic [CTX_W-1:0] resume_ctx;
  logic shape_start;
  logic shape_done;
  logic halt;
  logic flush;
  logic dma_rd_idle;
  logic dma_wr_idle;
  logic panels_empty;
  logic tile_empty;
  logic sw_bus;
  op_t sw_op;
  logic sw_wld_valid;
  logic wld_ready;
  logic wld_done;
  logic sw_spm_valid;
  logic spm_ready;
  logic spm_done;
  logic tbl_take;
  logic swap;

  sn_cmd_sched u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .start_req(start_req),
      .start_gnt(start_gnt),
      .fault(fault),
      .release_units(release_units),
      .save_addr(save_addr),
      .tag_of(tag_of),
      .held(held),
      .run_sel(run_sel),
      .own(own),
      .own_next(own_next),
      .parked(parked),
      .waiting(waiting),
      .job_bnd_req(job_bnd_req),
      .job_bnd_go(job_bnd_go),
      .job_resume(job_resume),
      .layer_bnd_req(layer_bnd_req),
      .layer_bnd_go(layer_bnd_go),
      .layer_bnd_park(layer_bnd_park),
      .park_ctx(park_ctx),
      .layer_resume(layer_resume),
      .resume_ctx(resume_ctx),
      .shape_start(shape_start),
      .shape_done(shape_done),
      .window(COUNT_W'(ROWS_MAX)),
      .halt(halt),
      .flush(flush),
      .dma_rd_idle(dma_rd_idle),
      .dma_wr_idle(dma_wr_idle),
      .panels_empty(panels_empty),
      .tile_empty(tile_empty),
      .sw_bus(sw_bus),
      .sw_op(sw_op),
      .sw_wld_valid(sw_wld_valid),
      .wld_ready(wld_ready),
      .wld_done(wld_done),
      .sw_spm_valid(sw_spm_valid),
      .spm_ready(spm_ready),
      .spm_done(spm_done),
      .tbl_take(tbl_take),
      .swap(swap)
  );

  // Reset in the first cycle only
  logic started = 1'b0;
  logic checking = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) checking <= 1'b1;
  end

  assume property (@(posedge clk) rst_n == started);

  // Sessions: a walker with a checked descriptor asks for the units, its job
  // runs once granted and ends on its own or on a fault, and an owner frees
  // the units after its drain
  logic [RINGS-1:0][1:0] model;
  logic [RINGS-1:0] end_owner;
  logic [RINGS-1:0] layer_run;
  logic active;
  logic sw_idle;
  logic quiet;

  assign sw_idle = !sw_bus;
  assign halt = held && fault[run_sel];
  assign active = held && model[run_sel] == M_RUN && !parked[run_sel] && !fault[run_sel] &&
      sw_idle && quiet;

  for (genvar r = 0; r < RINGS; r++) begin : g_model
    assign start_req[r] = (model[r] == M_READY) && !fault[r];
    assign release_units[r] = (model[r] == M_END) && end_owner[r] && release_choice[r];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        model[r] <= M_IDLE;
        fault[r] <= 1'b0;
        end_owner[r] <= 1'b0;
        layer_run[r] <= 1'b0;
      end else begin
        case (model[r])
          M_IDLE:
          if (ready_choice[r]) begin
            fault[r] <= 1'b0;
            model[r] <= M_READY;
          end
          M_READY: begin
            if (fault_choice[r]) fault[r] <= 1'b1;
            if (start_gnt[r]) begin
              layer_run[r] <= 1'b0;
              model[r] <= M_RUN;
            end else if (fault[r]) begin
              end_owner[r] <= 1'b0;
              model[r] <= M_END;
            end
          end
          M_RUN: begin
            if (fault_choice[r]) fault[r] <= 1'b1;
            if (fault[r] || (end_choice[r] && active && run_sel == 1'(r) && !layer_run[r] && !job_bnd_req)) begin
              end_owner[r] <= own[r];
              model[r] <= M_END;
            end
          end
          default:
          if (release_choice[r]) begin
            model[r] <= M_IDLE;
          end
        endcase

        // Layer runs of the running job
        if (active && run_sel == 1'(r)) begin
          if (!layer_run[r] && run_start_choice && !job_bnd_req) layer_run[r] <= 1'b1;
          if (layer_run[r] && run_end_choice && !layer_bnd_req) layer_run[r] <= 1'b0;
        end
      end
    end
  end

  // Boundaries of the running job: step ends between runs, layer ends inside one
  assign job_bnd_req   = job_bnd_choice && active && !layer_run[run_sel];
  assign layer_bnd_req = layer_bnd_choice && active && layer_run[run_sel];

  // Rows of a parked layer context within the window. The hand-over limit
  // below is that of a job of one sequence, so the contexts are of such jobs.
  assume property (@(posedge clk)
      (park_ctx[COUNT_W-1:0] != '0) && (park_ctx[COUNT_W-1:0] <= COUNT_W'(ROWS_MAX)));
  assume property (@(posedge clk) !park_ctx[CTX_BATCHED]);

  // Job shape
  logic shape_busy;
  logic [AGE_W-1:0] shape_age;

  assign shape_done = shape_busy && (shape_done_choice || shape_age == AGE_W'(WAIT));

  always_ff @(posedge clk) begin
    if (!rst_n || halt || shape_done) begin
      shape_busy <= 1'b0;
      shape_age  <= '0;
    end else if (shape_start || start_gnt != '0) begin
      shape_busy <= 1'b1;
      shape_age  <= '0;
    end else if (shape_busy) begin
      shape_age <= shape_age + 1'b1;
    end
  end

  // Table loads and save or restore blocks, each done within WAIT cycles
  logic wld_busy;
  logic spm_busy;
  logic layer_tbl;
  logic [AGE_W-1:0] wld_age;
  logic [AGE_W-1:0] spm_age;

  assign wld_ready = wld_ready_choice && !wld_busy;
  assign spm_ready = (spm_ready_choice || spm_age == AGE_W'(WAIT)) && !spm_busy;
  assign layer_tbl = tbl_choice && active && !wld_busy && !layer_run[run_sel];
  assign tbl_take = (sw_wld_valid && wld_ready) || layer_tbl;
  assign wld_done = wld_busy && (wld_done_choice || wld_age == AGE_W'(WAIT));
  assign spm_done = spm_busy && (spm_done_choice || spm_age == AGE_W'(WAIT));
  assign flush = flush_choice && (fault != '0);
  assign quiet = !wld_busy && !spm_busy && !shape_busy;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      wld_busy <= 1'b0;
      wld_age  <= '0;
    end else if (tbl_take) begin
      wld_busy <= 1'b1;
      wld_age  <= '0;
    end else if (wld_done) begin
      wld_busy <= 1'b0;
    end else if (wld_busy || sw_wld_valid) begin
      wld_age <= wld_age + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      spm_busy <= 1'b0;
      spm_age  <= '0;
    end else if (sw_spm_valid && spm_ready) begin
      spm_busy <= 1'b1;
      spm_age  <= '0;
    end else if (spm_done) begin
      spm_busy <= 1'b0;
      spm_age  <= '0;
    end else if (spm_busy || sw_spm_valid) begin
      spm_age <= spm_age + 1'b1;
    end
  end

  // A table load offered by the switch is taken within WAIT cycles
  assume property (@(posedge clk) !sw_wld_valid || wld_busy || wld_age < AGE_W'(WAIT) || wld_ready);

  // Bus and weight path drain within WAIT cycles
  logic [AGE_W-1:0] drain_age;
  logic drain_force;

  assign drain_force = (drain_age == AGE_W'(WAIT));
  assign dma_rd_idle = idle_choice[0] || drain_force;
  assign dma_wr_idle = idle_choice[1] || drain_force;

`ifndef WEIGHT_PATH
  assign panels_empty = idle_choice[2] || drain_force;
  assign tile_empty   = idle_choice[3] || drain_force;
`else
  // The weight path fills only from an operation offered to the loader (a
  // matmul of the running job or a table load) and from the tiles the loader
  // passes on. It may keep its content for any time, and the empty flags are
  // registered as in sn_wld and sn_tmx, low while an operation is offered.
  logic weight_offer;
  logic panels_held;
  logic tile_held;
  logic tile_valid;

  assign weight_offer = (weight_choice[0] && active) || sw_wld_valid || layer_tbl;
  assign tile_valid   = panels_held && weight_choice[1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      panels_held <= 1'b0;
      tile_held <= 1'b0;
      panels_empty <= 1'b0;
      tile_empty <= 1'b0;
    end else begin
      if (weight_offer) panels_held <= 1'b1;
      else if (idle_choice[2] || drain_force) panels_held <= 1'b0;
      if (weight_offer || tile_valid) tile_held <= 1'b1;
      else if (idle_choice[3] || drain_force) tile_held <= 1'b0;
      panels_empty <= !panels_held && !weight_offer;
      tile_empty   <= !tile_held && !weight_offer && !tile_valid;
    end
  end
`endif

  always_ff @(posedge clk) begin
    if (!rst_n || (dma_rd_idle && dma_wr_idle && panels_empty && tile_empty)) begin
      drain_age <= '0;
    end else begin
      drain_age <= drain_age + 1'b1;
    end
  end

  // Boundary of the running session, as sn_cmd_chk sees it
  logic boundary;
  logic other;
  logic park;

  assign other = !run_sel;
  assign boundary = held && !sw_bus && (job_bnd_req || layer_bnd_req);
  assign park = boundary && (layer_bnd_req ? layer_bnd_park : !job_bnd_go);

  // Turns alternate: a boundary hands over exactly when the other ring waits
  a_turns_alternate :
  assert property (@(posedge clk)
      !checking || !(boundary && waiting[other]) ||
      (!job_bnd_go && (layer_bnd_park || !layer_bnd_req)));
  a_no_switch_alone :
  assert property (@(posedge clk)
      !checking || !(boundary && !waiting[other]) || (job_bnd_go && !layer_bnd_park));

  // A hand-over is owed to the ring that waited at the boundary until it
  // holds the units, stops waiting, or the outgoing job faults
  logic [RINGS-1:0] owed;
  logic [AGE_W-1:0] owed_age;

  for (genvar r = 0; r < RINGS; r++) begin : g_owed
    always_ff @(posedge clk) begin
      if (!rst_n || own[r] || !waiting[r] || halt) begin
        owed[r] <= 1'b0;
      end else if (park && run_sel != 1'(r)) begin
        owed[r] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || owed == '0) begin
      owed_age <= '0;
    end else if (owed_age != '1) begin
      owed_age <= owed_age + 1'b1;
    end
  end

  // The outgoing session does not take a turn back while the other waits
  a_next_turn_other :
  assert property (@(posedge clk)
      !checking || !(owed[other] && waiting[other]) || (!job_resume[run_sel] && !layer_resume));
  a_swap_to_waiting :
  assert property (@(posedge clk)
      !checking || !(owed[other] && waiting[other] && swap) || own_next[other]);
  a_owed_single :
  assert property (@(posedge clk) !checking || !(owed[0] && owed[1]));

  // The waiting job holds the units within TURN_LIMIT cycles of the boundary
  a_turn_in_time :
  assert property (@(posedge clk) !checking || owed_age < AGE_W'(TURN_LIMIT));

  // Units left free are taken at once by a waiting session
  a_free_taken :
  assert property (@(posedge clk)
      !checking || !(!held && sw_idle && waiting != '0) || (own_next != '0 || sw_bus));

  // A resume goes to the kind of boundary the session parked at
  a_resume_layer :
  assert property (@(posedge clk) !checking || !layer_resume || layer_run[run_sel]);
  for (genvar r = 0; r < RINGS; r++) begin : g_resume
    a_resume_job :
    assert property (@(posedge clk) !checking || !job_resume[r] || !layer_run[r]);
  end

  // Parked layer context: the scheduler's copy stays as parked, and the
  // resume hands back exactly that context
  logic [RINGS-1:0][CTX_W-1:0] ctx_copy;
  logic [RINGS-1:0] ctx_valid;

  for (genvar r = 0; r < RINGS; r++) begin : g_ctx
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ctx_valid[r] <= 1'b0;
      end else if (park && layer_bnd_req && run_sel == 1'(r)) begin
        ctx_valid[r] <= 1'b1;
        ctx_copy[r]  <= park_ctx;
      end else if (!parked[r]) begin
        ctx_valid[r] <= 1'b0;
      end
    end

    a_parked_ctx :
    assert property (@(posedge clk)
        !checking || !(parked[r] && ctx_valid[r] && !fault[r]) || u_sched.ctx[r] == ctx_copy[r]);
  end

  a_resume_ctx :
  assert property (@(posedge clk)
      !checking || !layer_resume || (ctx_valid[run_sel] && resume_ctx == ctx_copy[run_sel]));

  // An aborted parked job leaves the turn order at once and never resumes
  logic [RINGS-1:0] dropped;

  for (genvar r = 0; r < RINGS; r++) begin : g_drop
    always_ff @(posedge clk) begin
      if (!rst_n || model[r] == M_IDLE) begin
        dropped[r] <= 1'b0;
      end else if (parked[r] && fault[r]) begin
        dropped[r] <= 1'b1;
      end
    end

    a_parked_abort_wait :
    assert property (@(posedge clk) !checking || !(parked[r] && fault[r]) || !waiting[r]);
    a_parked_abort_gone :
    assert property (@(posedge clk) !checking || !dropped[r] || !parked[r]);
    a_parked_abort_no_resume :
    assert property (@(posedge clk)
        !checking || !dropped[r] || !(job_resume[r] || (layer_resume && run_sel == 1'(r))));
  end

`ifdef WEIGHT_PATH
  // The weight path is empty when the units change hands
  a_swap_empty :
  assert property (@(posedge clk) !checking || !swap || (panels_empty && tile_empty));
`endif

`ifndef NO_INVARIANTS
  // Induction invariants. They name the switch states of sn_cmd_sched by
  // their encoding, so they must change with it.
  localparam logic [3:0] SW_IDLE = 4'd0;
  localparam logic [3:0] SW_SAVE = 4'd2;
  localparam logic [3:0] SW_SWAP = 4'd5;
  localparam logic [3:0] SW_BACK = 4'd13;

  logic sw_out;
  logic sw_in;

  assign sw_out = (u_sched.sw >= 4'd1 && u_sched.sw <= SW_SWAP);
  assign sw_in  = (u_sched.sw > SW_SWAP && u_sched.sw < SW_BACK);

  a_sw_known :
  assert property (@(posedge clk) !checking || u_sched.sw <= SW_BACK);
  a_sw_held :
  assert property (@(posedge clk) !checking || u_sched.sw == SW_IDLE || held);
  a_held_model :
  assert property (@(posedge clk)
      !checking || !held || model[run_sel] == M_RUN ||
      (model[run_sel] == M_END && end_owner[run_sel]));
  a_sw_out :
  assert property (@(posedge clk)
      !checking || !sw_out || (model[run_sel] == M_RUN && (parked[run_sel] || fault[run_sel]) &&
                               u_sched.in_sel == other));
  a_sw_in :
  assert property (@(posedge clk)
      !checking || !sw_in || (model[run_sel] == M_RUN && (parked[run_sel] || fault[run_sel])));
  a_sw_back :
  assert property (@(posedge clk)
      !checking || u_sched.sw != SW_BACK || (model[run_sel] == M_RUN &&
                                            (parked[run_sel] || fault[run_sel])));
  a_sw_quiet :
  assert property (@(posedge clk) !checking || u_sched.sw == SW_IDLE || !layer_tbl);
  a_blocks :
  assert property (@(posedge clk)
      !checking || !(u_sched.sw inside {4'd2, 4'd3, 4'd4, 4'd10, 4'd11}) ||
      u_sched.blk_left <= COUNT_W'(ROWS_MAX));
  a_blocks_one_seq :
  assert property (@(posedge clk)
      !checking || !(u_sched.sw inside {4'd2, 4'd3, 4'd4, 4'd10, 4'd11}) ||
      (!u_sched.blk_more && !u_sched.blk_seq));
  a_owed_state :
  assert property (@(posedge clk)
      !checking || owed == '0 || (owed[other] && !owed[run_sel] && sw_out) ||
      (owed[run_sel] && !owed[other] && own[run_sel]));

`ifdef WEIGHT_PATH
  // Empty flags against the content, and both flags high from the drain to
  // the swap
  a_panels_flag :
  assert property (@(posedge clk) !checking || !panels_empty || !panels_held);
  a_tile_flag :
  assert property (@(posedge clk) !checking || !tile_empty || !tile_held);
  a_drained :
  assert property (@(posedge clk)
      !checking || !(u_sched.sw >= SW_SAVE && u_sched.sw <= SW_SWAP) ||
      (panels_empty && tile_empty));
`endif

  for (genvar r = 0; r < RINGS; r++) begin : g_invariants
    a_parked_model :
    assert property (@(posedge clk) !checking || !parked[r] || model[r] == M_RUN);
    a_parked_kind :
    assert property (@(posedge clk)
        !checking || !parked[r] || (u_sched.park_layer[r] == layer_run[r]));
    a_parked_ctx_valid :
    assert property (@(posedge clk) !checking || !(parked[r] && layer_run[r]) || ctx_valid[r]);
    a_ctx_rows :
    assert property (@(posedge clk)
        !checking || !ctx_valid[r] ||
        (ctx_copy[r][COUNT_W-1:0] != '0 && ctx_copy[r][COUNT_W-1:0] <= COUNT_W'(ROWS_MAX)));
    a_ctx_one_seq :
    assert property (@(posedge clk) !checking || !ctx_valid[r] || !ctx_copy[r][CTX_BATCHED]);
    a_dropped :
    assert property (@(posedge clk) !checking || !dropped[r] || (fault[r] && !parked[r]));
    a_end_owner :
    assert property (@(posedge clk)
        !checking || !(model[r] == M_END && end_owner[r]) || (held && run_sel == 1'(r)));
  end
`endif

  // Reach a layer park, its hand-over and the resume of that context
  c_layer_resume :
  cover property (@(posedge clk) checking && layer_resume && ctx_valid[run_sel]);
  c_swap_parked :
  cover property (@(posedge clk) checking && swap && parked[!run_sel] && parked[run_sel]);

endmodule
