// Attention of one query row over positions 0 to its own, four heads at a
// time. A query of sequence 1 reads its K and V from bank slot C on.
// For each head group we load Q from the A buffer, stream K lines once to
// build the scores and their maxima, then stream V lines once with the EXP
// weights to build numerators and denominators. The divider normalizes each
// head and the results overwrite Q. The next group's Q loads during the
// second pass, and its first pass runs while the divider drains.
module sn_att #(
    parameter int C_CAP = sn_pkg::C_MAX,
    // Fewer heads and lanes per head in the layout build only
    parameter int BUILT_HEADS = sn_pkg::ATT_HEADS,
    parameter int BUILT_LANES = sn_pkg::HEAD_DIM
) (
    input logic clk,
    input logic rst_n,

    sn_job_if.unit  job,
    sn_op_if.unit   op,
    sn_tbl_if.owner tbl,

    sn_vec_rd_if.client vec_rd,
    sn_vec_wr_if.client vec_wr,
    sn_kv_rd_if.client  kv_rd,
    sn_vdiv_if.client   vdiv
);
  import sn_pkg::*;

  localparam int HEADS = ATT_HEADS;
  localparam int GROUP_WORDS = ATT_LANES / LANES;
  localparam int HEAD_WORDS = HEAD_DIM / LANES;
  localparam int GROUP_W = 2;
  localparam int CAP_W = $clog2(C_CAP);
  localparam int LINE_COUNT_W = POS_W + 1;
  localparam int WEIGHT_DEPTH = 8;
  localparam int WEIGHT_CW = $clog2(WEIGHT_DEPTH + 1);
  localparam int WRITE_W = HEAD_W + 3;
  localparam int OUT_DEPTH = 2;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_LOAD,
    ST_KEYS,
    ST_WAIT,
    ST_VALUES,
    ST_FINISH
  } state_e;

  state_e state;
  logic   flush;

  assign flush = job.flush;

  // Operation
  logic [POS_W-1:0] last_pos;
  logic [POS_W-1:0] slot_base;
  logic [SLOT_W-1:0] slot;
  logic [HEAD_W:0] heads;
  logic [GROUP_W-1:0] group;
  logic [GROUP_W-1:0] last_group;
  logic start;

  assign op.ready = rst_n && (state == ST_IDLE);
  assign start = op.valid && op.ready;
  assign op.done_data = '0;
  assign op.fault = 1'b0;
  assign op.fault_code = CODE_NONE;
  assign op.fault_data = '0;

  always_ff @(posedge clk) begin
    if (start) begin
      slot_base <= op.op.seq ? POS_W'(job.job.c) : '0;
      last_pos <= op.op.row - (op.op.seq ? POS_W'(job.job.c) : '0);
      slot <= op.op.slot;
      heads <= job.job.heads;
      last_group <= GROUP_W'((job.job.heads - 1'b1) >> 2);
    end
  end

  // Q loader: 16 words of the group into the query registers
  logic load_busy;
  logic [GROUP_W-1:0] load_group;
  logic [4:0] load_issued;
  logic [4:0] load_received;
  logic load_start;
  logic [GROUP_W-1:0] load_start_group;
  logic load_done;
  logic [GROUP_WORDS-1:0][LANES-1:0][ACT_W-1:0] query;

  assign vec_rd.req_valid = load_busy && (load_issued != 5'(GROUP_WORDS));
  assign vec_rd.req_region = VREG_A;
  assign vec_rd.req_row = POS_W'(slot);
  assign vec_rd.req_word = VWORD_W'({load_group, load_issued[3:0]});
  assign load_done = (load_received == 5'(GROUP_WORDS));

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      load_busy <= 1'b0;
      load_issued <= '0;
      load_received <= '0;
    end else if (load_start) begin
      load_busy <= 1'b1;
      load_group <= load_start_group;
      load_issued <= '0;
      load_received <= '0;
    end else begin
      if (vec_rd.req_valid && vec_rd.req_ready) begin
        load_issued <= load_issued + 1'b1;
      end
      if (vec_rd.rsp_valid && load_busy) begin
        load_received <= load_received + 1'b1;
      end
      if (load_done) begin
        load_busy <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (vec_rd.rsp_valid) begin
      query[load_received[3:0]] <= vec_rd.rsp_data;
    end
  end

  // K and V line requests
  logic [LINE_COUNT_W-1:0] kv_issued;
  logic [POS_W-1:0] kv_slot;
  logic [LINE_COUNT_W-1:0] positions;
  logic kv_allowed;
  logic kv_fire;
  logic values_pass;

  assign positions = LINE_COUNT_W'(last_pos) + 1'b1;
  assign values_pass = (state == ST_VALUES);
  assign kv_rd.req_valid = ((state == ST_KEYS) || values_pass) && (kv_issued != positions) &&
      kv_allowed;
  assign kv_rd.req_is_v = values_pass;
  assign kv_rd.req_pos = kv_slot;
  assign kv_rd.req_group = group;
  assign kv_fire = kv_rd.req_valid && kv_rd.req_ready;

  // Score buffer
  logic [HEADS-1:0] score_valid;
  logic signed [HEADS-1:0][SCORE_W-1:0] score;
  logic [BUILT_HEADS-1:0][SCORE_W-1:0] score_read;
  logic signed [BUILT_HEADS-1:0][SCORE_W-1:0] score_max;
  logic [LINE_COUNT_W-1:0] scores_written;
  logic [LINE_COUNT_W-1:0] scores_read;
  logic score_fetch;
  logic score_fetched;

  sn_ram_sp #(
      .WIDTH(BUILT_HEADS * SCORE_W),
      .DEPTH(C_CAP),
      .FULL_DEPTH(C_MAX)
  ) u_scores (
      .clk(clk),
      .en(score_valid[0] || score_fetch),
      .we(score_valid[0]),
      .addr(score_valid[0] ? CAP_W'(scores_written) : CAP_W'(scores_read)),
      .wdata(score[BUILT_HEADS-1:0]),
      .rdata(score_read)
  );

  always_ff @(posedge clk) begin
    if (score_valid[0]) begin
      for (int head = 0; head < BUILT_HEADS; head++) begin
        if ((scores_written == '0) || ($signed(score[head]) > $signed(score_max[head]))) begin
          score_max[head] <= score[head];
        end
      end
    end
  end

  // Weights run ahead of the V requests. A V line is asked for only when
  // its weight is already queued, because the line cannot be held back.
  logic [WEIGHT_CW-1:0] weights_pending;
  logic [HEADS-1:0] weight_valid;
  logic [HEADS-1:0][TBL_W-1:0] weight;
  logic [BUILT_HEADS-1:0][TBL_W-1:0] weight_head;
  logic [WEIGHT_CW-1:0] weight_count;
  logic [WEIGHT_CW-1:0] values_outstanding;
  logic weight_pop;
  logic weight_room;
  logic weight_ready;

  assign score_fetch = values_pass && (scores_read != positions) &&
      (weights_pending != WEIGHT_CW'(WEIGHT_DEPTH));
  assign kv_allowed = !values_pass || (weight_count > values_outstanding);
  assign weight_pop = kv_rd.rsp_valid && values_pass;

  sn_fifo #(
      .WIDTH(BUILT_HEADS * TBL_W),
      .DEPTH(WEIGHT_DEPTH)
  ) u_weights (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush || (state == ST_IDLE)),
      .in_valid(weight_valid[0]),
      .in_ready(weight_room),
      .in_data(weight[BUILT_HEADS-1:0]),
      .out_valid(weight_ready),
      .out_ready(weight_pop),
      .out_data(weight_head),
      .count(weight_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      weights_pending <= '0;
      values_outstanding <= '0;
      score_fetched <= 1'b0;
    end else begin
      weights_pending <= weights_pending + WEIGHT_CW'(score_fetch) - WEIGHT_CW'(weight_pop);
      values_outstanding <= values_outstanding + WEIGHT_CW'(kv_fire && values_pass) -
          WEIGHT_CW'(weight_pop);
      score_fetched <= score_fetch;
    end
  end

  // Head datapaths and weights
  logic [HEADS-1:0] acc_valid;
  logic [HEADS-1:0][HEAD_DIM-1:0][SMAX_NUM_W-1:0] numer;
  logic [HEADS-1:0][SMAX_DEN_W-1:0] denom;
  logic clear;
  logic exp_write;

  assign exp_write = tbl.valid && (tbl.id == TBL_EXP);

  for (genvar head = 0; head < BUILT_HEADS; head++) begin : g_head
    sn_att_head #(
        .BUILT_LANES(BUILT_LANES)
    ) u_head (
        .clk(clk),
        .rst_n(rst_n),
        .flush(flush),
        .in_valid(kv_rd.rsp_valid && (state != ST_IDLE)),
        .in_pass2(values_pass),
        .in_code(kv_rd.rsp_code[head*HEAD_DIM+:HEAD_DIM]),
        .in_amax(kv_rd.rsp_amax[head]),
        .in_weight(weight_head[head]),
        .query(query[head*HEAD_WORDS+:HEAD_WORDS]),
        .clear(clear),
        .score_valid(score_valid[head]),
        .score(score[head]),
        .acc_valid(acc_valid[head]),
        .numer(numer[head]),
        .denom(denom[head])
    );

    sn_att_weight u_weight (
        .clk(clk),
        .rst_n(rst_n),
        .flush(flush),
        .tbl_valid(exp_write),
        .tbl_index(tbl.index),
        .tbl_data(tbl.data[TBL_W-1:0]),
        .in_valid(score_fetched),
        .score(score_read[head]),
        .score_max(score_max[head]),
        .out_valid(weight_valid[head]),
        .weight(weight[head])
    );
  end

  for (genvar head = BUILT_HEADS; head < HEADS; head++) begin : g_unbuilt
    assign score_valid[head] = 1'b0;
    assign score[head] = '0;
    assign acc_valid[head] = 1'b0;
    assign numer[head] = '0;
    assign denom[head] = '0;
    assign weight_valid[head] = 1'b0;
    assign weight[head] = '0;
  end

  // Divider requests, one vector of four beats per live head
  logic send_busy;
  logic [GROUP_W-1:0] send_group;
  logic [1:0] send_head;
  logic [1:0] send_beat;
  logic [1:0] send_last_head;
  logic send_start;
  logic send_fire;
  logic [HEAD_W:0] group_heads;

  assign group_heads = heads - {group, 2'b00};
  assign send_fire = vdiv.req_valid && vdiv.req_ready;
  assign vdiv.req_valid = send_busy;
  assign vdiv.req_num = numer[send_head][{send_beat, 3'b000}+:LANES];
  assign vdiv.req_den = denom[send_head];
  assign vdiv.req_first = (send_beat == 2'd0);
  assign vdiv.req_last = (send_beat == 2'd3);
  assign vdiv.req_tag = vdiv.TAG_W'({send_group, send_head, send_beat});

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      send_busy <= 1'b0;
      send_head <= '0;
      send_beat <= '0;
    end else if (send_start) begin
      send_busy <= 1'b1;
      send_group <= group;
      send_head <= '0;
      send_beat <= '0;
      send_last_head <= (group_heads > 5'd3) ? 2'd3 : 2'(group_heads - 1'b1);
    end else if (send_fire) begin
      send_beat <= send_beat + 1'b1;
      if (send_beat == 2'd3) begin
        send_head <= send_head + 1'b1;
        if (send_head == send_last_head) begin
          send_busy <= 1'b0;
        end
      end
    end
  end

  // Results back over Q
  logic out_valid;
  logic out_ready;
  logic out_room;
  logic [VWORD_W-1:0] out_word;
  logic [LANES-1:0][ACT_W-1:0] out_data;
  logic [WRITE_W-1:0] writes_done;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;

  sn_fifo #(
      .WIDTH(VWORD_W + LANES * ACT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(vdiv.rsp_valid),
      .in_ready(out_room),
      .in_data({VWORD_W'(vdiv.rsp_tag), vdiv.rsp_quo}),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data({out_word, out_data}),
      .count(out_count)
  );

  assign vdiv.rsp_ready = rst_n && out_room;
  assign vec_wr.valid = out_valid;
  assign vec_wr.region = VREG_A;
  assign vec_wr.row = POS_W'(slot);
  assign vec_wr.word = out_word;
  assign vec_wr.data = out_data;
  assign out_ready = vec_wr.ready;

  // Sequencer
  logic [LINE_COUNT_W-1:0] lines_done;

  always_comb begin
    load_start = 1'b0;
    load_start_group = group + 1'b1;
    send_start = 1'b0;
    clear = 1'b0;
    if (start) begin
      load_start = 1'b1;
      load_start_group = '0;
    end
    if ((state == ST_WAIT) && !send_busy) begin
      clear = 1'b1;
      load_start = (group != last_group);
    end
    if ((state == ST_VALUES) && (lines_done == positions)) begin
      send_start = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state <= ST_IDLE;
      group <= '0;
      kv_issued <= '0;
      kv_slot <= '0;
      scores_written <= '0;
      scores_read <= '0;
      lines_done <= '0;
      writes_done <= '0;
      op.done <= 1'b0;
    end else begin
      op.done <= 1'b0;
      if (kv_fire) begin
        kv_issued <= kv_issued + 1'b1;
        kv_slot   <= kv_slot + 1'b1;
      end
      if (score_valid[0]) begin
        scores_written <= scores_written + 1'b1;
      end
      if (score_fetch) begin
        scores_read <= scores_read + 1'b1;
      end
      if (acc_valid[0]) begin
        lines_done <= lines_done + 1'b1;
      end
      if (vec_wr.valid && vec_wr.ready) begin
        writes_done <= writes_done + 1'b1;
      end

      case (state)
        ST_IDLE: begin
          if (start) begin
            state <= ST_LOAD;
            group <= '0;
            scores_written <= '0;
            lines_done <= '0;
            writes_done <= '0;
          end
        end

        ST_LOAD: begin
          if (!load_busy || load_done) begin
            state <= ST_KEYS;
            kv_issued <= '0;
            kv_slot <= slot_base;
            scores_written <= '0;
          end
        end

        ST_KEYS: begin
          if (scores_written == positions) begin
            state <= ST_WAIT;
          end
        end

        // The previous group's numerators must be sent before we clear them
        ST_WAIT: begin
          if (!send_busy) begin
            state <= ST_VALUES;
            kv_issued <= '0;
            kv_slot <= slot_base;
            scores_read <= '0;
            lines_done <= '0;
          end
        end

        ST_VALUES: begin
          if (lines_done == positions) begin
            if (group == last_group) begin
              state <= ST_FINISH;
            end else begin
              state <= ST_LOAD;
              group <= group + 1'b1;
            end
          end
        end

        ST_FINISH: begin
          if (!send_busy && (writes_done == WRITE_W'({heads, 2'b00}))) begin
            state   <= ST_IDLE;
            op.done <= 1'b1;
          end
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

endmodule
