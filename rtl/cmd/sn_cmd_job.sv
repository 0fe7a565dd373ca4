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
    input logic kv_mode,
    input logic [COUNT_W-1:0] window_cap,
    input logic [VOCAB_W-1:0] vocab,
    input logic [ADDR_W-1:0] tokens_base,
    input logic [ADDR_W-1:0] logits_base,
    input logic [ADDR_W-1:0] rand_base,
    output logic done,
    output logic [SEQ_W-1:0] generated,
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
    input logic run_done,
    input logic tok_rd,
    input logic [POS_W-1:0] tok_rd_row,
    output logic tok_rd_valid,
    output logic [TOKEN_W-1:0] tok_rd_token,
    input logic head_done,
    input logic [TOKEN_W-1:0] head_token,
    output logic [ADDR_W-1:0] logit_addr,
    output logic [31:0] rand_word,

    // Token reads
    output logic rd_req_valid,
    input logic rd_req_ready,
    output logic [ADDR_W-1:0] rd_req_addr,
    output logic [DMA_WORDS_W-1:0] rd_req_words,
    input logic rd_data_valid,
    input logic [BEAT_W-1:0] rd_data,

    // Token writes
    output logic wr_req_valid,
    input logic wr_req_ready,
    output logic [ADDR_W-1:0] wr_req_addr,
    output logic [DMA_BEATS_W-1:0] wr_req_beats,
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
    output logic [SEQ_W-1:0] token_err_index
);

  localparam int AW = (C_CAP > 1) ? $clog2(C_CAP) : 1;
  localparam int WRAP_W = AW + 1;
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
    J_DONE
  } state_e;

  state_e state;
  state_e run_entry;
  logic scoring;
  logic sampled;
  logic cached;
  logic window_grew;
  logic [COUNT_W-1:0] window_size;

  // Window
  logic [COUNT_W-1:0] window_rows;
  logic [AW-1:0] window_first;
  logic [AW-1:0] append_slot;
  logic [COUNT_W-1:0] head_first;

  // Sequence positions
  logic [SEQ_W-1:0] seq_end;
  logic [SEQ_W-1:0] seq_last;
  logic [SEQ_W:0] span_end;
  logic [SEQ_W-1:0] new_end;
  logic [SEQ_W-1:0] fill_first;
  logic [ADDR_W-1:0] token_addr;
  logic [TOKEN_W-1:0] token;
  logic [ADDR_W-1:0] rand_addr;
  logic rand_read;
  logic rand_load;
  logic [SEQ_W-1:0] steps;
  logic token_failed;
  logic row_failed;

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
  logic read_stage;

  function automatic logic [AW-1:0] wrap(input logic [WRAP_W-1:0] sum);
    return (sum >= WRAP_W'(C_CAP)) ? AW'(sum - WRAP_W'(C_CAP)) : AW'(sum);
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
    if (tok_rd) read_sum <= WRAP_W'((POS_W + 1)'(window_first) + (POS_W + 1)'(tok_rd_row));
  end

  assign buf_re = read_stage;
  assign buf_raddr = wrap(read_sum);

  // Buffer writes: window fill or append
  assign fill_token = beat[TOKEN_BITS-1:0];
  assign buf_we = (state == J_APPEND) ||
      ((state == J_FILL_UNPACK) && !fill_drop && (fill_token < TOKEN_BITS'(vocab)));
  assign buf_waddr = (state == J_APPEND) ? append_slot : fill_slot;
  assign buf_wdata = (state == J_APPEND) ? token : fill_token[TOKEN_W-1:0];

  // Bad token
  assign token_err = (state == J_FILL_UNPACK) && !fill_drop && (fill_token >= TOKEN_BITS'(vocab));
  assign token_err_index = fill_index;

  // Requests
  assign shape_start = (state == J_IDLE) && start;
  assign run_valid = (state == J_RUN) || ((state == J_SHAPE) && shape_done);
  assign run_prefill = (state == J_RUN);
  assign run_last_only = !scoring;

  // Cache rules: reuse after a step that only grew the window, and spill
  // only while the next step can still grow it
  assign run_decode = cached && window_grew;
  assign run_spill = cached && (window_rows < window_size);
  assign run_rows = window_rows;
  assign run_head_first = head_first;
  assign done = (state == J_DONE);

  // Step and window ends ask for the turn
  assign bnd_req = (state == J_APPEND) || ((state == J_SCORE_NEXT) && (new_end != seq_last));

  // Window tokens, or the step's random word
  assign req_words = (fill_words >= COUNT_W'(BEAT_WORDS)) ? 3'(BEAT_WORDS) : 3'(fill_words);
  assign rand_read = (state == J_RAND_REQ);
  assign rd_req_valid = ((state == J_FILL_REQ) || rand_read) && !halt;
  assign rd_req_addr = rand_read ? rand_addr : fill_addr;
  assign rd_req_words = rand_read ? DMA_WORDS_W'(1) : DMA_WORDS_W'(req_words);
  assign rand_load = (state == J_TABLES) || ((state == J_RAND_DATA) && rd_data_valid);

  assign wr_req_valid = (state == J_TOKEN_REQ) && !halt;
  assign wr_req_addr = {token_addr[ADDR_W-1:4], 4'b0};
  assign wr_req_beats = DMA_BEATS_W'(1);
  assign wr_data_valid = (state == J_TOKEN_DATA);
  assign wr_open = (state == J_TOKEN_DATA);
  assign wr_data = BEAT_W'(token) << (TOKEN_BITS * token_addr[LANE_W:1]);
  assign wr_strb = BEAT_BYTES'(2'b11) << (2 * token_addr[LANE_W:1]);
  assign wr_data_last = 1'b1;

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

        // Window fill
        J_FILL_INIT: state <= J_FILL_REQ;
        J_FILL_REQ:  if (rd_req_ready) state <= J_FILL_DATA;
        J_FILL_DATA: if (rd_data_valid) state <= J_FILL_UNPACK;
        J_FILL_UNPACK:
        if (token_err) begin
          state <= J_BAD_TOKEN;
        end else if (fill_left == 1) begin
          state <= run_entry;
        end else if (beat_left == 1) begin
          state <= J_FILL_REQ;
        end

        // Random word of the step
        J_RAND_REQ:  if (rd_req_ready) state <= J_RAND_DATA;
        J_RAND_DATA: if (rd_data_valid) state <= J_RUN;

        // Prefill and head rows
        J_RUN: state <= J_RUN_WAIT;
        J_RUN_WAIT: if (run_done) state <= scoring ? J_SCORE_NEXT : J_TOKEN_REQ;

        // Token write
        J_TOKEN_REQ: if (wr_req_ready) state <= J_TOKEN_DATA;
        J_TOKEN_DATA: if (wr_data_ready) state <= J_TOKEN_GAP;
        J_TOKEN_GAP: state <= J_TOKEN_WAIT;
        J_TOKEN_WAIT: if (dma_wr_idle) state <= J_TOKEN_DONE;
        J_TOKEN_DONE: if (!dma_err) state <= J_GEN_NEXT;
        J_GEN_NEXT: state <= (token == TOKEN_W'(EOS_TOKEN) || steps == count) ? J_DONE : J_APPEND;
        J_APPEND: state <= bnd_go ? run_entry : J_PARK;

        J_SCORE_NEXT:
        if (new_end == seq_last) state <= J_DONE;
        else state <= bnd_go ? J_SCORE_SPAN : J_PARK;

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
      window_grew <= 1'b0;
    end else begin
      if (state == J_SHAPE) cached <= kv_mode && !scoring_mode;
      if (state == J_GEN_INIT) window_grew <= 1'b0;
      if (state == J_APPEND) window_grew <= (window_rows != window_size);
    end
  end

  // Steps whose token write has been answered, for the loop's own end test
  always_ff @(posedge clk) begin
    if (!rst_n || state == J_SHAPE) begin
      steps <= '0;
    end else if (state == J_TOKEN_DONE && !dma_err && !halt) begin
      steps <= steps + 1'b1;
    end
  end

  // Status counts. Responses come back in issue order, so we count the
  // leading OKAY ones of each kind and stop at the first error. A row counts
  // at the response to its last burst. Responses keep counting after a halt,
  // because every write already on AW is answered before the status block.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      generated <= '0;
      scored <= '0;
      token_failed <= 1'b0;
      row_failed <= 1'b0;
    end else begin
      if (resp_token) begin
        if (!resp_ok) begin
          token_failed <= 1'b1;
        end else if (resp_last && !token_failed) begin
          generated <= generated + 1'b1;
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

  assign run_entry = sampled ? J_RAND_REQ : J_RUN;

  // Loop datapath
  always_ff @(posedge clk) begin
    case (state)
      J_SHAPE: begin
        scoring <= scoring_mode;
        sampled <= sampled_mode;
      end
      J_TABLES: begin
        window_size  <= window_cap;
        logit_addr   <= logits_base;
        rand_addr    <= rand_base;
        rand_word    <= '0;
        window_first <= '0;
      end

      J_GEN_INIT: window_rows <= (prompt >= SEQ_W'(window_size)) ? window_size : COUNT_W'(prompt);
      J_GEN_ADDR: begin
        fill_first <= prompt - SEQ_W'(window_rows);
        token_addr <= tokens_base + ADDR_W'({prompt, 1'b0});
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
        window_rows <= COUNT_W'(new_end - fill_first);
        head_first  <= COUNT_W'(seq_end - fill_first);
      end

      J_FILL_INIT: begin
        fill_addr <= tokens_base + ADDR_W'({fill_first[SEQ_W-1:1], 2'b0});
        fill_index <= {fill_first[SEQ_W-1:1], 1'b0};
        fill_drop <= fill_first[0];
        fill_left <= (COUNT_W + 1)'(window_rows) + (COUNT_W + 1)'(fill_first[0]);
        fill_words <= COUNT_W'(((COUNT_W + 1)'(window_rows) + (COUNT_W + 1)'({fill_first[0], !fill_first[0]})) >> 1);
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
        rand_word <= rd_data[31:0];
        rand_addr <= rand_addr + ADDR_W'(4);
      end

      J_RUN_WAIT:
      if (head_done) begin
        token <= head_token;
        logit_addr <= logit_addr + ADDR_W'({vocab, 2'b0});
      end

      J_GEN_NEXT: append_slot <= wrap(WRAP_W'(window_first) + WRAP_W'(window_rows));
      J_APPEND: begin
        token_addr <= token_addr + ADDR_W'(2);
        if (window_rows == window_size) begin
          window_first <= wrap(WRAP_W'(window_first) + 1'b1);
        end else begin
          window_rows <= window_rows + 1'b1;
        end
      end

      J_SCORE_NEXT: seq_end <= new_end;
      default: ;
    endcase
  end

endmodule
