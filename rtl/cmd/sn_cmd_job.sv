// Job loop: generation steps or scoring windows around one prefill each, or
// with the K/V cache a cached decode for each step whose window only grew.
// The window's tokens live in a circular buffer. A window is read from the
// sequence once (every window in scoring, the first step in generation) and
// each generated token is appended to it after its one-beat write has been
// answered. Token reads start on the 4-byte word below the first token, so an
// odd start brings one extra leading token that we drop. In sampled generation
// each step reads its random word just before the prefill and holds it for the
// head. GENERATED and SCORED follow the write responses that sn_dma reports,
// so a fault cannot leave a token or row counted that is not in memory.
// One instance serves each session. Before the next step of a generation job
// and before the next window of a scoring job we ask the scheduler for the
// turn (bnd_req). With go we continue in the same cycle as 1.0; otherwise we
// park in J_PARK until the scheduler resumes us, with all of our state kept.
// A batched job keeps the same state for each of its two sequences and walks
// the sequences one after the other (cur) wherever they share a bus client:
// window reads, random words and token writes, sequence 0 first. A sequence
// that writes EOS or reaches its N drops out, and the job ends when neither
// is live.
module sn_cmd_job
  import sn_pkg::*;
#(
    parameter int C_CAP = C_MAX
) (
    input logic clk,
    input logic rst_n,
    input logic halt,
    input logic clear,

    // Job
    input logic start,
    output logic bnd_req,
    input logic bnd_go,
    input logic resume,
    input logic [SEQ_W-1:0] prompt,
    input logic [SEQ_W-1:0] count,
    input logic scoring_mode,
    input logic sampled_mode,
    input logic batched_mode,
    input logic kv_mode,
    input logic [COUNT_W-1:0] window_cap,
    input logic [VOCAB_W-1:0] vocab,
    input logic [ADDR_W-1:0] tokens_base,
    input logic [ADDR_W-1:0] logits_base,
    input logic [ADDR_W-1:0] rand_base,
    input logic [SEQ_W-1:0] prompt1,
    input logic [SEQ_W-1:0] count1,
    input logic [ADDR_W-1:0] tokens_base1,
    input logic [ADDR_W-1:0] logits_base1,
    input logic [ADDR_W-1:0] rand_base1,
    output logic done,
    output logic [SEQ_W-1:0] generated,
    output logic [SEQ_W-1:0] generated1,
    output logic [SEQ_W-1:0] scored,

    // Shape
    output logic shape_start,
    input  logic shape_done,

    // Layer sequencer
    output logic run_valid,
    output logic run_prefill,
    output logic run_last_only,
    output logic run_decode,
    output logic run_spill,
    output logic [COUNT_W-1:0] run_rows,
    output logic [COUNT_W-1:0] run_head_first,
    output logic run_batched,
    output logic [SEQS-1:0] run_live,
    output logic run_decode1,
    output logic run_spill1,
    output logic [COUNT_W-1:0] run_rows1,
    input logic run_done,
    input logic tok_rd,
    input logic [POS_W-1:0] tok_rd_row,
    input logic tok_rd_seq,
    output logic tok_rd_valid,
    output logic [TOKEN_W-1:0] tok_rd_token,
    input logic head_done,
    input logic [TOKEN_W-1:0] head_token,
    input logic [TOKEN_W-1:0] head_token1,
    output logic [ADDR_W-1:0] logit_addr,
    output logic [ADDR_W-1:0] logit_addr1,
    output logic [31:0] rand_word,
    output logic [31:0] rand_word1,

    // Token reads
    output logic rd_req_valid,
    input logic rd_req_ready,
    output logic [ADDR_W-1:0] rd_req_addr,
    output logic [DMA_WORDS_W-1:0] rd_req_words,
    output src_e rd_req_src,
    input logic rd_data_valid,
    input logic [BEAT_W-1:0] rd_data,

    // Token writes
    output logic wr_req_valid,
    input logic wr_req_ready,
    output logic [ADDR_W-1:0] wr_req_addr,
    output logic [DMA_BEATS_W-1:0] wr_req_beats,
    output src_e wr_req_src,
    output logic wr_data_valid,
    input logic wr_data_ready,
    output logic [BEAT_W-1:0] wr_data,
    output logic [BEAT_BYTES-1:0] wr_strb,
    output logic wr_data_last,
    output logic wr_open,
    input logic dma_wr_idle,
    input logic dma_err,

    // Write responses
    input logic resp_token,
    input logic resp_row,
    input logic resp_last,
    input logic resp_ok,

    // Bad token
    output logic token_err,
    output logic [SEQ_W-1:0] token_err_index,
    output logic token_err_seq
);

  localparam int AW = (C_CAP > 1) ? $clog2(C_CAP) : 1;
  localparam int WRAP_W = AW + 1;
  localparam int HALF = C_CAP / 2;
  localparam int HW = (AW > 1) ? AW - 1 : 1;
  localparam int TOKEN_BITS = 16;
  localparam int BEAT_TOKENS = BEAT_W / TOKEN_BITS;
  localparam int BEAT_WORDS = BEAT_W / 32;
  localparam int LANE_W = $clog2(BEAT_TOKENS);

  typedef enum logic [4:0] {
    J_IDLE,
    J_SHAPE,
    J_TABLES,
    J_GEN_INIT,
    J_GEN_ADDR,
    J_SCORE_INIT,
    J_SCORE_SPAN,
    J_SCORE_END,
    J_SCORE_START,
    J_SCORE_ROWS,
    J_FILL_INIT,
    J_FILL_REQ,
    J_FILL_DATA,
    J_FILL_UNPACK,
    J_RAND_REQ,
    J_RAND_DATA,
    J_RUN,
    J_RUN_WAIT,
    J_TOKEN_REQ,
    J_TOKEN_DATA,
    J_TOKEN_GAP,
    J_TOKEN_WAIT,
    J_TOKEN_DONE,
    J_GEN_NEXT,
    J_APPEND,
    J_SCORE_NEXT,
    J_BAD_TOKEN,
    J_PARK,
    J_DONE,
    J_STEP,
    J_APPEND_SEQ1
  } state_e;

  state_e state;
  state_e run_entry;
  logic scoring;
  logic sampled;
  logic batched;
  logic cached;
  logic [SEQS-1:0] window_grew;
  logic [COUNT_W-1:0] window_size;

  // Sequence of the current window read, random word or token write
  logic cur;
  logic [SEQS-1:0] live;
  logic [SEQS-1:0] stop;
  logic [SEQ_W-1:0] cur_prompt;
  logic [ADDR_W-1:0] cur_tokens;

  // Window of each sequence
  logic [SEQS-1:0][COUNT_W-1:0] window_rows;
  logic [SEQS-1:0][AW-1:0] window_first;
  logic [AW-1:0] append_slot;
  logic [COUNT_W-1:0] head_first;

  // Sequence positions
  logic [SEQ_W-1:0] seq_end;
  logic [SEQ_W-1:0] seq_last;
  logic [SEQ_W:0] span_end;
  logic [SEQ_W-1:0] new_end;
  logic [SEQ_W-1:0] fill_first;
  logic [SEQS-1:0][ADDR_W-1:0] token_addr;
  logic [SEQS-1:0][TOKEN_W-1:0] token;
  logic [SEQS-1:0][ADDR_W-1:0] rand_addr;
  logic [SEQS-1:0][31:0] rand_words;
  logic [SEQS-1:0][ADDR_W-1:0] logit_addrs;
  logic rand_read;
  logic rand_load;
  logic [SEQS-1:0][SEQ_W-1:0] steps;
  logic [SEQS-1:0][SEQ_W-1:0] tokens_done;
  logic [SEQS-1:0] token_failed;
  logic row_failed;

  // Sequences of the token writes waiting for their responses, oldest first
  logic [1:0] resp_tags;
  logic [1:0] resp_open;
  logic resp_seq;
  logic tag_push;

  // Fill
  logic [ADDR_W-1:0] fill_addr;
  logic [SEQ_W-1:0] fill_index;
  logic [COUNT_W:0] fill_left;
  logic [COUNT_W-1:0] fill_words;
  logic fill_drop;
  logic [AW-1:0] fill_slot;
  logic [BEAT_W-1:0] beat;
  logic [LANE_W:0] beat_left;
  logic [TOKEN_BITS-1:0] fill_token;
  logic [2:0] req_words;

  // Buffer ports
  logic buf_we;
  logic [AW-1:0] buf_waddr;
  logic [TOKEN_W-1:0] buf_wdata;
  logic buf_re;
  logic [AW-1:0] buf_raddr;
  logic [WRAP_W-1:0] read_sum;
  logic read_seq;
  logic read_stage;

  function automatic logic [AW-1:0] wrap(input logic [WRAP_W-1:0] sum);
    return (sum >= WRAP_W'(C_CAP)) ? AW'(sum - WRAP_W'(C_CAP)) : AW'(sum);
  endfunction

  // A batched job keeps each sequence's window in its own half of the buffer
  function automatic logic [AW-1:0] wrap_half(input logic seq, input logic [WRAP_W-1:0] sum);
    logic [HW-1:0] index;
    index = (sum >= WRAP_W'(HALF)) ? HW'(sum - WRAP_W'(HALF)) : HW'(sum);
    return AW'({seq, index});
  endfunction

  sn_ram_tp #(
      .WIDTH(TOKEN_W),
      .DEPTH(C_CAP)
  ) u_window (
      .clk(clk),
      .re(buf_re),
      .raddr(buf_raddr),
      .rdata(tok_rd_token),
      .we(buf_we),
      .waddr(buf_waddr),
      .wdata(buf_wdata)
  );

  // Row to buffer slot, then the buffer read
  always_ff @(posedge clk) begin
    if (!rst_n || halt) begin
      read_stage   <= 1'b0;
      tok_rd_valid <= 1'b0;
    end else begin
      read_stage   <= tok_rd;
      tok_rd_valid <= read_stage;
    end
  end

  always_ff @(posedge clk) begin
    if (tok_rd) begin
      read_sum <= WRAP_W'((POS_W + 1)'(window_first[tok_rd_seq]) + (POS_W + 1)'(tok_rd_row));
      read_seq <= tok_rd_seq;
    end
  end

  assign buf_re = read_stage;
  assign buf_raddr = batched ? wrap_half(read_seq, read_sum) : wrap(read_sum);

  // Buffer writes: window fill or append
  assign fill_token = beat[TOKEN_BITS-1:0];
  assign buf_we = ((state == J_APPEND) && (!batched || live[0])) ||
      ((state == J_APPEND_SEQ1) && live[1]) ||
      ((state == J_FILL_UNPACK) && !fill_drop && (fill_token < TOKEN_BITS'(vocab)));
  always_comb begin
    buf_waddr = fill_slot;
    buf_wdata = fill_token[TOKEN_W-1:0];
    if (state == J_APPEND) begin
      buf_waddr = append_slot;
      buf_wdata = token[0];
    end else if (state == J_APPEND_SEQ1) begin
      buf_waddr = append_slot;
      buf_wdata = token[1];
    end else if (batched) begin
      buf_waddr = AW'({cur, fill_slot[HW-1:0]});
    end
  end

  // Bad token
  assign token_err = (state == J_FILL_UNPACK) && !fill_drop && (fill_token >= TOKEN_BITS'(vocab));
  assign token_err_index = fill_index;
  assign token_err_seq = cur;

  // Requests
  assign shape_start = (state == J_IDLE) && start;
  assign run_valid = (state == J_RUN) || ((state == J_SHAPE) && shape_done);
  assign run_prefill = (state == J_RUN);
  assign run_last_only = !scoring;
  assign run_batched = batched;
  assign run_live = live;

  // Cache rules: reuse after a step that only grew the window, and spill
  // only while the next step can still grow it
  assign run_decode = cached && window_grew[0];
  assign run_spill = cached && (window_rows[0] < window_size);
  assign run_rows = window_rows[0];
  assign run_decode1 = cached && window_grew[1];
  assign run_spill1 = cached && (window_rows[1] < window_size);
  assign run_rows1 = window_rows[1];
  assign run_head_first = head_first;
  assign logit_addr = logit_addrs[0];
  assign logit_addr1 = logit_addrs[1];
  assign rand_word = rand_words[0];
  assign rand_word1 = rand_words[1];
  assign generated = tokens_done[0];
  assign generated1 = tokens_done[1];
  assign done = (state == J_DONE);

  // Step and window ends ask for the turn
  assign bnd_req = (state == J_APPEND) || ((state == J_SCORE_NEXT) && (new_end != seq_last));

  // Fields of the current sequence
  assign cur_prompt = cur ? prompt1 : prompt;
  assign cur_tokens = cur ? tokens_base1 : tokens_base;

  // Window tokens, or the step's random word
  assign req_words = (fill_words >= COUNT_W'(BEAT_WORDS)) ? 3'(BEAT_WORDS) : 3'(fill_words);
  assign rand_read = (state == J_RAND_REQ);
  assign rd_req_valid = ((state == J_FILL_REQ) || rand_read) && !halt;
  assign rd_req_addr = rand_read ? rand_addr[cur] : fill_addr;
  assign rd_req_words = rand_read ? DMA_WORDS_W'(1) : DMA_WORDS_W'(req_words);
  assign rd_req_src = cur ? SRC_SEQ1 : SRC_SEQ0;
  assign rand_load = (state == J_TABLES) || ((state == J_RAND_DATA) && rd_data_valid);

  assign wr_req_valid = (state == J_TOKEN_REQ) && !halt;
  assign wr_req_addr = {token_addr[cur][ADDR_W-1:4], 4'b0};
  assign wr_req_beats = DMA_BEATS_W'(1);
  assign wr_req_src = cur ? SRC_SEQ1 : SRC_SEQ0;
  assign wr_data_valid = (state == J_TOKEN_DATA);
  assign wr_open = (state == J_TOKEN_DATA);
  assign wr_data = BEAT_W'(token[cur]) << (TOKEN_BITS * token_addr[cur][LANE_W:1]);
  assign wr_strb = BEAT_BYTES'(2'b11) << (2 * token_addr[cur][LANE_W:1]);
  assign wr_data_last = 1'b1;

  // Sequences that stop after this step's tokens
  for (genvar s = 0; s < SEQS; s++) begin : g_stop
    assign stop[s] = (token[s] == TOKEN_W'(EOS_TOKEN)) || (steps[s] == ((s == 0) ? count : count1));
  end

  // A fault lets an accepted token write finish its data beat
  always_ff @(posedge clk) begin
    if (!rst_n || (halt && state != J_TOKEN_DATA)) begin
      state <= J_IDLE;
    end else if (halt) begin
      if (wr_data_ready) state <= J_IDLE;
    end else begin
      case (state)
        J_IDLE:   if (start) state <= J_SHAPE;
        J_SHAPE:  if (shape_done) state <= J_TABLES;
        J_TABLES: if (run_done) state <= scoring ? J_SCORE_INIT : J_GEN_INIT;

        // Generation, first window
        J_GEN_INIT: state <= J_GEN_ADDR;
        J_GEN_ADDR: state <= J_FILL_INIT;

        // Scoring windows
        J_SCORE_INIT:  state <= J_SCORE_SPAN;
        J_SCORE_SPAN:  state <= J_SCORE_END;
        J_SCORE_END:   state <= J_SCORE_START;
        J_SCORE_START: state <= J_SCORE_ROWS;
        J_SCORE_ROWS:  state <= J_FILL_INIT;

        // Window fill, sequence 1 after sequence 0 in a batched job
        J_FILL_INIT: state <= J_FILL_REQ;
        J_FILL_REQ:  if (rd_req_ready) state <= J_FILL_DATA;
        J_FILL_DATA: if (rd_data_valid) state <= J_FILL_UNPACK;
        J_FILL_UNPACK:
        if (token_err) begin
          state <= J_BAD_TOKEN;
        end else if (fill_left == 1) begin
          state <= (batched && !cur) ? J_GEN_INIT : run_entry;
        end else if (beat_left == 1) begin
          state <= J_FILL_REQ;
        end

        // Random word of the step
        J_RAND_REQ:  if (rd_req_ready) state <= J_RAND_DATA;
        J_RAND_DATA: if (rd_data_valid) state <= (batched && !cur && live[1]) ? J_RAND_REQ : J_RUN;

        // Prefill and head rows
        J_RUN: state <= J_RUN_WAIT;
        J_RUN_WAIT: if (run_done) state <= scoring ? J_SCORE_NEXT : J_TOKEN_REQ;

        // Token writes, then a wait for their responses
        J_TOKEN_REQ: if (wr_req_ready) state <= J_TOKEN_DATA;
        J_TOKEN_DATA:
        if (wr_data_ready) state <= (batched && !cur && live[1]) ? J_TOKEN_REQ : J_TOKEN_GAP;
        J_TOKEN_GAP: state <= J_TOKEN_WAIT;
        J_TOKEN_WAIT: if (dma_wr_idle) state <= J_TOKEN_DONE;
        J_TOKEN_DONE: if (!dma_err) state <= J_GEN_NEXT;
        J_GEN_NEXT:
        if (batched) state <= ((live & ~stop) == '0) ? J_DONE : J_APPEND_SEQ1;
        else state <= (token[0] == TOKEN_W'(EOS_TOKEN) || steps[0] == count) ? J_DONE : J_APPEND;
        J_APPEND_SEQ1: state <= J_APPEND;
        J_APPEND: state <= bnd_go ? run_entry : J_PARK;

        J_SCORE_NEXT:
        if (new_end == seq_last) state <= J_DONE;
        else state <= bnd_go ? J_SCORE_SPAN : J_PARK;

        // First live sequence of a batched step
        J_STEP: state <= sampled ? J_RAND_REQ : J_RUN;

        // Parked at a step or window end while the other session runs
        J_PARK: if (resume) state <= scoring ? J_SCORE_SPAN : run_entry;
        J_BAD_TOKEN: state <= J_BAD_TOKEN;
        J_DONE: state <= J_IDLE;
        default: state <= J_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cached <= 1'b0;
      window_grew <= '0;
      live <= '0;
    end else begin
      if (state == J_SHAPE) begin
        cached <= kv_mode && !scoring_mode;
        live   <= batched_mode ? 2'b11 : 2'b01;
      end
      if (state == J_GEN_INIT) window_grew[cur] <= 1'b0;
      if (state == J_GEN_NEXT && batched) live <= live & ~stop;
      if (state == J_APPEND_SEQ1 && live[1]) window_grew[1] <= (window_rows[1] != window_size);
      if (state == J_APPEND && (!batched || live[0])) begin
        window_grew[0] <= (window_rows[0] != window_size);
      end
    end
  end

  // Steps whose token write has been answered, for the loop's own end test
  always_ff @(posedge clk) begin
    if (!rst_n || state == J_SHAPE) begin
      steps <= '0;
    end else if (state == J_TOKEN_DONE && !dma_err && !halt) begin
      steps[0] <= steps[0] + SEQ_W'(!batched || live[0]);
      steps[1] <= steps[1] + SEQ_W'(batched && live[1]);
    end
  end

  // Sequence of each token write, in issue order. With one write ID the
  // responses come back in that order, and a flush drops only writes that
  // were never issued, so the answered ones are the oldest.
  assign tag_push = wr_req_valid && wr_req_ready;
  assign resp_seq = batched && resp_tags[0];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      resp_tags <= '0;
      resp_open <= '0;
    end else begin
      case ({
        tag_push, resp_token
      })
        2'b10: begin
          resp_tags[resp_open[0]] <= cur;
          resp_open <= resp_open + 1'b1;
        end
        2'b01: begin
          resp_tags <= {1'b0, resp_tags[1]};
          resp_open <= resp_open - 1'b1;
        end
        2'b11: begin
          resp_tags <= resp_open[1] ? {cur, resp_tags[1]} : {1'b0, cur};
        end
        default: ;
      endcase
    end
  end

  // Status counts. Responses come back in issue order, so we count the
  // leading OKAY ones of each kind and stop at the first error. A row counts
  // at the response to its last burst. Responses keep counting after a halt,
  // because every write already on AW is answered before the status block.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      tokens_done <= '0;
      scored <= '0;
      token_failed <= '0;
      row_failed <= 1'b0;
    end else begin
      if (resp_token) begin
        if (!resp_ok) begin
          token_failed[resp_seq] <= 1'b1;
        end else if (resp_last && !token_failed[resp_seq]) begin
          tokens_done[resp_seq] <= tokens_done[resp_seq] + 1'b1;
        end
      end
      if (resp_row && scoring) begin
        if (!resp_ok) begin
          row_failed <= 1'b1;
        end else if (resp_last && !row_failed) begin
          scored <= scored + 1'b1;
        end
      end
    end
  end

  assign run_entry = batched ? J_STEP : (sampled ? J_RAND_REQ : J_RUN);

  // Current sequence
  always_ff @(posedge clk) begin
    if (!rst_n || state == J_SHAPE) begin
      cur <= 1'b0;
    end else begin
      case (state)
        J_FILL_UNPACK: if (batched && !token_err && fill_left == 1) cur <= 1'b1;
        J_STEP: cur <= !live[0];
        J_RAND_DATA: if (rd_data_valid && batched && live[1]) cur <= 1'b1;
        J_RUN_WAIT: if (run_done) cur <= batched && !live[0];
        J_TOKEN_DATA: if (wr_data_ready && batched && live[1]) cur <= 1'b1;
        default: ;
      endcase
    end
  end

  // Loop datapath
  always_ff @(posedge clk) begin
    case (state)
      J_SHAPE: begin
        scoring <= scoring_mode;
        sampled <= sampled_mode;
        batched <= batched_mode;
      end
      J_TABLES: begin
        window_size  <= window_cap;
        logit_addrs  <= {logits_base1, logits_base};
        rand_addr    <= {rand_base1, rand_base};
        rand_words   <= '0;
        window_first <= '0;
      end

      J_GEN_INIT:
      window_rows[cur] <= (cur_prompt >= SEQ_W'(window_size)) ? window_size : COUNT_W'(cur_prompt);
      J_GEN_ADDR: begin
        fill_first <= cur_prompt - SEQ_W'(window_rows[cur]);
        token_addr[cur] <= cur_tokens + ADDR_W'({cur_prompt, 1'b0});
      end

      J_SCORE_INIT: begin
        seq_end  <= '0;
        seq_last <= prompt - 1'b1;
      end
      J_SCORE_SPAN:
      span_end <= {1'b0, seq_end} +
          ((seq_end == '0) ? (SEQ_W + 1)'(window_size) : (SEQ_W + 1)'(window_size[COUNT_W-1:1]));
      J_SCORE_END: new_end <= (span_end > {1'b0, seq_last}) ? seq_last : span_end[SEQ_W-1:0];
      J_SCORE_START:
      fill_first <= (new_end > SEQ_W'(window_size)) ? new_end - SEQ_W'(window_size) : '0;
      J_SCORE_ROWS: begin
        window_rows[0] <= COUNT_W'(new_end - fill_first);
        head_first <= COUNT_W'(seq_end - fill_first);
      end

      J_FILL_INIT: begin
        fill_addr <= cur_tokens + ADDR_W'({fill_first[SEQ_W-1:1], 2'b0});
        fill_index <= {fill_first[SEQ_W-1:1], 1'b0};
        fill_drop <= fill_first[0];
        fill_left <= (COUNT_W + 1)'(window_rows[cur]) + (COUNT_W + 1)'(fill_first[0]);
        fill_words <= COUNT_W'(((COUNT_W + 1)'(window_rows[cur]) +
                                (COUNT_W + 1)'({fill_first[0], !fill_first[0]})) >> 1);
        fill_slot <= '0;
      end
      J_FILL_REQ: if (rd_req_ready) fill_words <= fill_words - COUNT_W'(req_words);
      J_FILL_DATA:
      if (rd_data_valid) begin
        beat <= rd_data;
        beat_left <= (LANE_W + 1)'(BEAT_TOKENS);
      end
      J_FILL_UNPACK: begin
        beat <= beat >> TOKEN_BITS;
        beat_left <= beat_left - 1'b1;
        fill_left <= fill_left - 1'b1;
        fill_index <= fill_index + 1'b1;
        fill_drop <= 1'b0;
        if (buf_we) fill_slot <= fill_slot + 1'b1;
        if (beat_left == 1) fill_addr <= fill_addr + ADDR_W'(BEAT_BYTES);
      end

      J_RAND_DATA:
      if (rd_data_valid) begin
        rand_words[cur] <= rd_data[31:0];
        rand_addr[cur]  <= rand_addr[cur] + ADDR_W'(4);
      end

      J_RUN_WAIT:
      if (head_done) begin
        if (!batched || live[0]) begin
          token[0] <= head_token;
          logit_addrs[0] <= logit_addrs[0] + ADDR_W'({vocab, 2'b0});
        end
        if (batched && live[1]) begin
          token[1] <= head_token1;
          logit_addrs[1] <= logit_addrs[1] + ADDR_W'({vocab, 2'b0});
        end
      end

      J_GEN_NEXT: begin
        if (batched)
          append_slot <= wrap_half(1'b1, WRAP_W'(window_first[1]) + WRAP_W'(window_rows[1]));
        else append_slot <= wrap(WRAP_W'(window_first[0]) + WRAP_W'(window_rows[0]));
      end

      // Sequence 1 appends first, so the step ends in J_APPEND as in 1.0
      J_APPEND_SEQ1: begin
        append_slot <= wrap_half(1'b0, WRAP_W'(window_first[0]) + WRAP_W'(window_rows[0]));
        if (live[1]) begin
          token_addr[1] <= token_addr[1] + ADDR_W'(2);
          if (window_rows[1] == window_size) begin
            window_first[1] <= AW'(wrap_half(1'b0, WRAP_W'(window_first[1]) + 1'b1));
          end else begin
            window_rows[1] <= window_rows[1] + 1'b1;
          end
        end
      end
      J_APPEND:
      if (!batched) begin
        token_addr[0] <= token_addr[0] + ADDR_W'(2);
        if (window_rows[0] == window_size) begin
          window_first[0] <= wrap(WRAP_W'(window_first[0]) + 1'b1);
        end else begin
          window_rows[0] <= window_rows[0] + 1'b1;
        end
      end else if (live[0]) begin
        token_addr[0] <= token_addr[0] + ADDR_W'(2);
        if (window_rows[0] == window_size) begin
          window_first[0] <= AW'(wrap_half(1'b0, WRAP_W'(window_first[0]) + 1'b1));
        end else begin
          window_rows[0] <= window_rows[0] + 1'b1;
        end
      end

      J_SCORE_NEXT: seq_end <= new_end;
      default: ;
    endcase
  end

endmodule
