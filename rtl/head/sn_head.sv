// Embedding lookup and tied head. OP_EMBED fetches one E8 row and its scale
// and writes X[row] = S(R(e g, 4096)). OP_HEAD loads the final-norm codes,
// streams every E8 row and scale through sn_head_fetch into the dot
// pipeline, writes the logits as one burst request and returns the argmax.
// In sampled generation the logits also stream into sn_head_sample, and the
// operation ends once both the logits write and the sampled choice are done.
// An OP_HEAD with a count of two (a pair) runs the last rows of two sequences
// on one pass of the E8 stream, with a second dot pipeline, argmax and top-40
// list that take every beat together with the first.
module sn_head
  import sn_pkg::*;
#(
    // Fewer code slices, MACs and embedding lanes, and the sampler and the
    // row post-processing left out, for the layout build only
    parameter int H_CAP       = H_MAX,
    parameter int DOT_MACS    = HEAD_MACS,
    parameter int EMB_LANES   = LANES,
    parameter bit SAMPLER     = 1'b1,
    parameter bit DOT_POST    = 1'b1,
    parameter int SCALE_DEPTH = 16
) (
    input logic clk,
    input logic rst_n,
    sn_job_if.unit job,
    sn_op_if.unit op,
    sn_tbl_if.owner tbl,
    sn_dma_rd_if.client dma_rd,
    sn_dma_wr_if.client dma_wr,
    sn_vec_wr_if.client vec_wr,
    sn_code_rd_if.client code_rd
);

  localparam int E8_WORDS_W = 21;
  localparam int PRODUCT_W = VOCAB_W + HEAD_W + 1;
  localparam int EMB_PROD_W = CODE_W + GSCALE_W + 1;
  localparam int EMB_QUO_W = EMB_PROD_W - 12 + 1;
  localparam int LOGIT_DEPTH = 4;
  localparam int PAIR_DEPTH = 8;
  localparam int PAIR_CHUNK = 4;
  localparam int X_DEPTH = 2;
  localparam int LOGITS_PER_BEAT = BEAT_W / LOGIT_W;
  localparam int SLICE_AW = $clog2(H_CAP);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_EMB_MUL,
    ST_EMB_RUN,
    ST_HEAD_MUL,
    ST_HEAD_RUN,
    ST_DONE
  } state_e;

  state_e state;
  logic   flush;
  logic   take_op;

  assign flush   = job.flush;
  assign take_op = op.valid && op.ready;

  // Operation fields
  logic [POS_W-1:0] op_row;
  logic [TOKEN_W-1:0] op_token;
  logic [SLOT_W-1:0] op_slot;
  logic [ADDR_W-1:0] op_addr;
  logic [ADDR_W-1:0] op_addr1;
  logic op_seq;
  logic [31:0] op_rand_word;
  logic [31:0] op_rand_word1;
  logic [HEAD_W:0] heads;
  logic [VOCAB_W-1:0] vocab;
  logic sampling;
  logic pair;

  always_ff @(posedge clk) begin
    if (take_op) begin
      op_row <= op.op.row;
      op_token <= op.op.token;
      op_slot <= op.op.slot;
      op_addr <= op.op.addr;
      op_addr1 <= op.op.addr1;
      op_seq <= op.op.seq;
      heads <= job.job.heads;
      vocab <= job.job.v;
    end
  end

  // The sampler checks that its random word holds for the whole row, so only
  // a head operation may load it.
  always_ff @(posedge clk) begin
    if (take_op && op.op.kind == OP_HEAD) begin
      op_rand_word  <= op.op.rand_word;
      op_rand_word1 <= op.op.rand_word1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sampling <= 1'b0;
      pair <= 1'b0;
    end else if (take_op) begin
      sampling <= (op.op.kind == OP_HEAD) &&
          (job.job.mode == MODE_SAMPLED || job.job.mode == MODE_BATCH_SAMPLED);
      pair <= (op.op.kind == OP_HEAD) && (op.op.count == BCOUNT_W'(2));
    end
  end

  function automatic src_e seq_src(input logic seq);
    return seq ? SRC_SEQ1 : SRC_SEQ0;
  endfunction

  // Shift and add: token * heads for the E8 row offset, V * heads for the
  // length of the whole table
  logic [PRODUCT_W-1:0] mul_acc;
  logic [PRODUCT_W-1:0] mul_addend;
  logic [HEAD_W:0] mul_bits;
  logic mul_done;

  assign mul_done = (mul_bits == '0);

  always_ff @(posedge clk) begin
    if (take_op) begin
      mul_acc <= '0;
      mul_bits <= job.job.heads;
      mul_addend <= (op.op.kind == OP_EMBED) ? PRODUCT_W'(op.op.token) : PRODUCT_W'(job.job.v);
    end else if (!mul_done) begin
      if (mul_bits[0]) begin
        mul_acc <= mul_acc + mul_addend;
      end
      mul_bits   <= mul_bits >> 1;
      mul_addend <= mul_addend << 1;
    end
  end

  // Control
  logic fetch_start;
  logic emb_finished;
  logic head_finished;
  logic head_complete;

  assign op.ready = (state == ST_IDLE);
  assign op.fault = 1'b0;
  assign op.fault_code = CODE_NONE;
  assign op.fault_data = '0;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state   <= ST_IDLE;
      op.done <= 1'b0;
    end else begin
      op.done <= 1'b0;
      case (state)
        ST_IDLE: begin
          if (op.valid) begin
            case (op.op.kind)
              OP_EMBED: state <= ST_EMB_MUL;
              OP_HEAD:  state <= ST_HEAD_MUL;
              default:  state <= ST_DONE;
            endcase
          end
        end
        ST_EMB_MUL: begin
          if (mul_done) state <= ST_EMB_RUN;
        end
        ST_HEAD_MUL: begin
          if (mul_done) state <= ST_HEAD_RUN;
        end
        ST_EMB_RUN: begin
          if (emb_finished) begin
            state   <= ST_IDLE;
            op.done <= 1'b1;
          end
        end
        ST_HEAD_RUN: begin
          if (head_complete) begin
            state   <= ST_IDLE;
            op.done <= 1'b1;
          end
        end
        default: begin
          state   <= ST_IDLE;
          op.done <= 1'b1;
        end
      endcase
    end
  end

  assign fetch_start = (state == ST_EMB_MUL || state == ST_HEAD_MUL) && mul_done;

  // Streams
  logic [ADDR_W-1:0] e8_addr;
  logic [E8_WORDS_W-1:0] e8_words;
  logic [ADDR_W-1:0] g_addr;
  logic [VOCAB_W-1:0] g_words;
  logic beat_valid;
  logic [BEAT_W-1:0] beat_data;
  logic beat_take;
  logic scale_valid;
  logic [GSCALE_W-1:0] scale_data;
  logic scale_take;
  src_e fetch_src;

  // The embedding row belongs to its sequence, the head stream to both
  assign fetch_src = (state == ST_EMB_MUL) ? seq_src(op_seq) : SRC_SHARED;

  always_comb begin
    if (state == ST_EMB_MUL) begin
      e8_addr  = job.job.emb_base + ADDR_W'({mul_acc, 5'd0});
      e8_words = E8_WORDS_W'({heads, 3'd0});
      g_addr   = job.job.scale_base + ADDR_W'({op_token, 2'd0});
      g_words  = VOCAB_W'(1);
    end else begin
      e8_addr  = job.job.emb_base;
      e8_words = E8_WORDS_W'({mul_acc, 3'd0});
      g_addr   = job.job.scale_base;
      g_words  = vocab;
    end
  end

  sn_head_fetch #(
      .SCALE_DEPTH(SCALE_DEPTH)
  ) u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .clear(flush),
      .start(fetch_start),
      .src(fetch_src),
      .e8_addr(e8_addr),
      .e8_words(e8_words),
      .g_addr(g_addr),
      .g_words(g_words),
      .dma_rd(dma_rd),
      .beat_valid(beat_valid),
      .beat_data(beat_data),
      .beat_take(beat_take),
      .scale_valid(scale_valid),
      .scale_data(scale_data),
      .scale_take(scale_take)
  );

  // Embedding, one X word of eight values per cycle
  logic emb_adv;
  logic emb_take;
  logic emb_half;
  logic [VWORD_W-1:0] emb_word;
  logic [VWORD_W-1:0] emb_words;
  logic [VWORD_W-1:0] emb_written;
  logic e1_valid;
  logic [VWORD_W-1:0] e1_word;
  logic [EMB_LANES-1:0][EMB_PROD_W-1:0] e1_prod;
  logic [LANES-1:0][ACT_W-1:0] e2_x;
  logic x_ready;
  logic x_valid;
  logic [VWORD_W+LANES*ACT_W-1:0] x_out;
  logic [$clog2(X_DEPTH+1)-1:0] x_count;

  assign emb_words = VWORD_W'({heads, 2'b00});
  assign emb_adv = x_ready;
  assign emb_take = emb_adv && (state == ST_EMB_RUN) && beat_valid && scale_valid &&
      (emb_word != emb_words);

  always_ff @(posedge clk) begin
    if (!rst_n || flush || state != ST_EMB_RUN) begin
      emb_half <= 1'b0;
      emb_word <= '0;
    end else if (emb_take) begin
      emb_half <= !emb_half;
      emb_word <= emb_word + 1'b1;
    end
  end

  function automatic logic [EMB_PROD_W-1:0] scale_code(input logic signed [CODE_W-1:0] e,
                                                       input logic [GSCALE_W-1:0] g);
    logic signed [EMB_PROD_W-1:0] product;
    product = e * $signed({1'b0, g});
    return product;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      e1_valid <= 1'b0;
    end else if (emb_adv) begin
      e1_valid <= emb_take;
    end
  end

  always_ff @(posedge clk) begin
    if (emb_take) begin
      e1_word <= emb_word;
      for (int lane = 0; lane < EMB_LANES; lane++) begin
        e1_prod[lane] <= scale_code(beat_data[64*emb_half+CODE_W*lane+:CODE_W], scale_data);
      end
    end
  end

  // |e g| / 4096 < 2^13, so the clamp to 20 bits never acts
  for (genvar lane = 0; lane < EMB_LANES; lane++) begin : g_emb_round
    logic signed [EMB_QUO_W-1:0] quo;

    sn_rnd_pow2 #(
        .IN_W (EMB_PROD_W),
        .SHIFT(12)
    ) u_round (
        .num(e1_prod[lane]),
        .quo(quo)
    );

    assign e2_x[lane] = ACT_W'(quo);
  end

  for (genvar lane = EMB_LANES; lane < LANES; lane++) begin : g_emb_unbuilt
    assign e2_x[lane] = '0;
  end

  sn_fifo #(
      .WIDTH(VWORD_W + LANES * ACT_W),
      .DEPTH(X_DEPTH)
  ) u_x_out (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(e1_valid && emb_adv),
      .in_ready(x_ready),
      .in_data({e1_word, e2_x}),
      .out_valid(x_valid),
      .out_ready(vec_wr.ready),
      .out_data(x_out),
      .count(x_count)
  );

  assign vec_wr.valid = x_valid;
  assign vec_wr.region = VREG_X;
  assign vec_wr.row = op_row;
  assign vec_wr.word = x_out[VWORD_W+LANES*ACT_W-1:LANES*ACT_W];
  assign vec_wr.data = x_out[LANES*ACT_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n || flush || state != ST_EMB_RUN) begin
      emb_written <= '0;
    end else if (vec_wr.valid && vec_wr.ready) begin
      emb_written <= emb_written + 1'b1;
    end
  end

  assign emb_finished = (emb_written == emb_words);

  // Final-norm codes, of slot and then slot + 1 for a pair
  logic code_req;
  logic code_row;
  logic [SLICE_W-1:0] code_slice;
  logic got_row;
  logic [SLICE_W-1:0] code_got;
  logic [AMAX_W-1:0] head_m;
  logic [AMAX_W-1:0] head_m1;
  logic codes_loaded;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      code_req <= 1'b0;
      code_row <= 1'b0;
      got_row  <= 1'b0;
      code_got <= '0;
    end else if (take_op) begin
      code_req   <= (op.op.kind == OP_HEAD);
      code_row   <= 1'b0;
      code_slice <= '0;
      got_row    <= 1'b0;
      code_got   <= '0;
    end else begin
      if (code_req && code_rd.req_ready) begin
        code_slice <= code_slice + 1'b1;
        if (code_slice == SLICE_W'(heads - 1'b1)) begin
          if (pair && !code_row) begin
            code_row   <= 1'b1;
            code_slice <= '0;
          end else begin
            code_req <= 1'b0;
          end
        end
      end
      if (code_rd.rsp_valid) begin
        if (pair && !got_row && code_got == SLICE_W'(heads - 1'b1)) begin
          got_row  <= 1'b1;
          code_got <= '0;
        end else begin
          code_got <= code_got + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (code_rd.rsp_valid && !got_row) begin
      head_m <= code_rd.rsp_amax;
    end
    if (code_rd.rsp_valid && got_row) begin
      head_m1 <= code_rd.rsp_amax;
    end
  end

  assign codes_loaded = (code_got == SLICE_W'(heads)) && (got_row == pair);
  assign code_rd.req_valid = code_req;
  assign code_rd.req_region = CREG_CODEBUF;
  assign code_rd.req_slot = op_slot + SLOT_W'(code_row);
  assign code_rd.req_slice = code_slice;

  // Dot pipelines
  // The second row's MACs take exactly the beats of the first, so both
  // pipelines advance together and their logits come out in the same cycle.
  logic head_adv;
  logic head_take;
  logic pair_take;
  logic row_last;
  logic row_last1;
  logic logit_valid;
  logic [LOGIT_W-1:0] logit;
  logic logit_valid1;
  logic [LOGIT_W-1:0] logit1;

  assign head_take = head_adv && (state == ST_HEAD_RUN) && codes_loaded && beat_valid &&
      scale_valid;
  assign pair_take = head_take && pair;

  sn_head_dot #(
      .SLICES(H_CAP),
      .MACS  (DOT_MACS),
      .POST  (DOT_POST)
  ) u_dot (
      .clk(clk),
      .rst_n(rst_n),
      .clear(flush || fetch_start),
      .adv(head_adv),
      .q_write(code_rd.rsp_valid && !got_row),
      .q_slice(code_got[SLICE_AW-1:0]),
      .q_codes(code_rd.rsp_code),
      .m(head_m),
      .heads(heads),
      .in_take(head_take),
      .in_e8(beat_data),
      .in_g(scale_data),
      .in_row_last(row_last),
      .out_valid(logit_valid),
      .out_logit(logit)
  );

  sn_head_dot #(
      .SLICES(H_CAP),
      .MACS  (DOT_MACS),
      .POST  (DOT_POST)
  ) u_dot1 (
      .clk(clk),
      .rst_n(rst_n),
      .clear(flush || fetch_start),
      .adv(head_adv),
      .q_write(code_rd.rsp_valid && got_row),
      .q_slice(code_got[SLICE_AW-1:0]),
      .q_codes(code_rd.rsp_code),
      .m(head_m1),
      .heads(heads),
      .in_take(pair_take),
      .in_e8(beat_data),
      .in_g(scale_data),
      .in_row_last(row_last1),
      .out_valid(logit_valid1),
      .out_logit(logit1)
  );

  assign beat_take  = head_take || (emb_take && emb_half);
  assign scale_take = head_take && row_last;

  // Logit beats and argmax
  logic logit_take;
  logic [1:0] pack_lane;
  logic [LOGITS_PER_BEAT-2:0][LOGIT_W-1:0] pack;
  logic [LOGITS_PER_BEAT-2:0][LOGIT_W-1:0] pack1;
  logic beat_ready;
  logic beat_ready1;
  logic queue_ready;
  logic queue_ready1;
  logic out_valid;
  logic out_valid1;
  logic [BEAT_W-1:0] out_beat;
  logic [BEAT_W-1:0] out_beat1;
  logic [$clog2(PAIR_DEPTH+1)-1:0] out_count;
  logic [$clog2(PAIR_DEPTH+1)-1:0] out_count1;
  logic [VOCAB_W-1:0] logit_index;
  logic signed [LOGIT_W-1:0] best;
  logic [TOKEN_W-1:0] best_id;
  logic signed [LOGIT_W-1:0] best1;
  logic [TOKEN_W-1:0] best_id1;
  logic wr_row;

  // A single row keeps the queue of four beats that sets its timing
  assign beat_ready = (out_count != ($bits(out_count))'(pair ? PAIR_DEPTH : LOGIT_DEPTH));
  assign beat_ready1 = !pair || (out_count1 != ($bits(out_count1))'(PAIR_DEPTH));
  assign head_adv = beat_ready && beat_ready1;
  assign logit_take = logit_valid && head_adv;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || fetch_start) begin
      pack_lane   <= '0;
      logit_index <= '0;
    end else if (logit_take) begin
      pack_lane   <= pack_lane + 1'b1;
      logit_index <= logit_index + 1'b1;
    end
  end

  // Best token
  // An operation without logits reports its done_data too, so the index
  // starts from reset rather than from whatever the flops power up with.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      best_id <= '0;
    end else if (logit_take && (logit_index == '0 || $signed(logit) > best)) begin
      best_id <= TOKEN_W'(logit_index);
    end
  end

  always_ff @(posedge clk) begin
    if (logit_take) begin
      pack[pack_lane] <= logit;
      if (logit_index == '0 || $signed(logit) > best) begin
        best <= logit;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      best_id1 <= '0;
    end else if (logit_take && pair && (logit_index == '0 || $signed(logit1) > best1)) begin
      best_id1 <= TOKEN_W'(logit_index);
    end
  end

  always_ff @(posedge clk) begin
    if (logit_take && pair) begin
      pack1[pack_lane] <= logit1;
      if (logit_index == '0 || $signed(logit1) > best1) begin
        best1 <= logit1;
      end
    end
  end

  sn_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(PAIR_DEPTH)
  ) u_logits (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(logit_take && pack_lane == 2'd3),
      .in_ready(queue_ready),
      .in_data({logit, pack}),
      .out_valid(out_valid),
      .out_ready(dma_wr.data_ready && dma_wr.data_valid && !wr_row),
      .out_data(out_beat),
      .count(out_count)
  );

  sn_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(PAIR_DEPTH)
  ) u_logits1 (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(logit_take && pack_lane == 2'd3 && pair),
      .in_ready(queue_ready1),
      .in_data({logit1, pack1}),
      .out_valid(out_valid1),
      .out_ready(dma_wr.data_ready && dma_wr.data_valid && wr_row),
      .out_data(out_beat1),
      .count(out_count1)
  );

  // Logits write
  // A single row goes out as one request for the whole row. A pair sends
  // requests of up to four beats, alternating between its rows, and asks only
  // once the whole request is queued. The data then never waits on the dot
  // pipelines, so a queue of two requests per row is enough, and sn_dma can
  // serve its other clients between the requests.
  logic wr_req;
  logic wr_open;
  logic [DMA_BEATS_W-1:0] wr_beats;
  logic [DMA_BEATS_W-1:0] wr_sent;
  logic wr_last;
  logic wr_take;
  logic wr_turn;
  logic [DMA_BEATS_W-1:0] wr_chunk;
  logic [ADDR_W-1:0] wr_addr;
  logic [1:0][DMA_BEATS_W-1:0] row_left;
  logic [1:0][ADDR_W-1:0] row_next;
  logic [1:0][DMA_BEATS_W-1:0] row_chunk;
  logic [1:0] row_full;
  logic ask;
  logic ask_row;

  assign wr_beats = pair ? wr_chunk : DMA_BEATS_W'(vocab >> 2);
  assign wr_last  = (wr_sent == wr_beats - 1'b1);
  assign wr_take  = dma_wr.data_valid && dma_wr.data_ready;

  // Next pair request
  for (genvar r = 0; r < 2; r++) begin : g_row_chunk
    assign row_chunk[r] = (row_left[r] < DMA_BEATS_W'(PAIR_CHUNK)) ? row_left[r] :
        DMA_BEATS_W'(PAIR_CHUNK);
  end

  assign row_full[0] = (row_left[0] != '0) && (DMA_BEATS_W'(out_count) >= row_chunk[0]);
  assign row_full[1] = (row_left[1] != '0) && (DMA_BEATS_W'(out_count1) >= row_chunk[1]);
  assign ask = pair && (state == ST_HEAD_RUN) && !wr_req && !wr_open && (row_full != '0);
  assign ask_row = row_full[wr_turn] ? wr_turn : !wr_turn;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      wr_req  <= 1'b0;
      wr_open <= 1'b0;
      wr_sent <= '0;
    end else if (fetch_start) begin
      wr_req  <= (state == ST_HEAD_MUL) && !pair;
      wr_open <= 1'b0;
      wr_sent <= '0;
    end else if (ask) begin
      wr_req  <= 1'b1;
      wr_sent <= '0;
    end else begin
      if (wr_req && dma_wr.req_ready) begin
        wr_req  <= 1'b0;
        wr_open <= 1'b1;
      end
      if (dma_wr.data_valid && dma_wr.data_ready) begin
        wr_sent <= wr_sent + 1'b1;
        if (wr_last) begin
          wr_open <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      wr_row   <= 1'b0;
      wr_turn  <= 1'b0;
      row_left <= '0;
    end else if (fetch_start) begin
      wr_row   <= 1'b0;
      wr_turn  <= 1'b0;
      row_left <= {2{DMA_BEATS_W'(vocab >> 2)}};
    end else if (ask) begin
      wr_row <= ask_row;
      wr_turn <= !ask_row;
      row_left[ask_row] <= row_left[ask_row] - row_chunk[ask_row];
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_start) begin
      row_next[0] <= op_addr;
      row_next[1] <= op_addr1;
    end else if (ask) begin
      wr_chunk <= row_chunk[ask_row];
      wr_addr <= row_next[ask_row];
      row_next[ask_row] <= row_next[ask_row] + ADDR_W'({row_chunk[ask_row], 4'd0});
    end
  end

  assign dma_wr.req_valid = wr_req;
  assign dma_wr.req_addr = pair ? wr_addr : op_addr;
  assign dma_wr.req_src = seq_src(pair ? wr_row : op_seq);
  assign dma_wr.req_beats = wr_beats;
  assign dma_wr.data_valid = (wr_row ? out_valid1 : out_valid) && wr_open;
  assign dma_wr.data = wr_row ? out_beat1 : out_beat;
  assign dma_wr.strb = '1;
  assign dma_wr.data_last = wr_open && wr_last;

  assign head_finished = wr_take && wr_last && (!pair || row_left == '0);

  // Sampled choice
  logic sample_start;
  logic sample_logit;
  logic row_last_logit;
  logic row_done;
  logic choice_valid;
  logic [TOKEN_W-1:0] choice;
  logic [TOKEN_W-1:0] choice1;
  logic choice_known;
  logic [TOKEN_W-1:0] chosen;
  logic [TOKEN_W-1:0] chosen1;
  logic logits_written;
  logic [TOKEN_W-1:0] logit_id;
  logic [TOKEN_W-1:0] token;
  logic [TOKEN_W-1:0] token1;

  assign sample_start = fetch_start && (state == ST_HEAD_MUL) && sampling;
  assign sample_logit = logit_take && sampling;
  assign row_last_logit = (logit_index == vocab - 1'b1);
  assign logit_id = TOKEN_W'(logit_index);

  // The sampler wants row_done a cycle after the last logit
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      row_done <= 1'b0;
    end else begin
      row_done <= sample_logit && row_last_logit;
    end
  end

  // The layout build lays the sampler out alone as its own unit
  if (SAMPLER) begin : g_sample
    sn_head_sample u_sample (
        .clk(clk),
        .rst_n(rst_n),
        .flush(flush),
        .tbl(tbl),
        .start(sample_start),
        .pair(pair),
        .logit_valid(sample_logit),
        .logit(logit),
        .logit1(logit1),
        .id(logit_id),
        .row_done(row_done),
        .rand_word(op_rand_word),
        .rand_word1(op_rand_word1),
        .choice_valid(choice_valid),
        .choice(choice),
        .choice1(choice1)
    );
  end else begin : g_no_sample
    assign choice_valid = 1'b0;
    assign choice = '0;
    assign choice1 = '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush || take_op) begin
      choice_known   <= 1'b0;
      logits_written <= 1'b0;
    end else begin
      if (choice_valid) choice_known <= 1'b1;
      if (head_finished) logits_written <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (choice_valid) begin
      chosen  <= choice;
      chosen1 <= choice1;
    end
  end

  assign token = sampling ? chosen : best_id;
  assign token1 = !pair ? '0 : sampling ? chosen1 : best_id1;
  assign head_complete = (head_finished || logits_written) && (!sampling || choice_known);
  assign op.done_data = {3'b000, token1, 3'b000, token};

endmodule
