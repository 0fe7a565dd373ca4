// Operation issue for one prefill or cached decode of the window, or the
// job's table load. Each state issues one operation of the job loop. An
// operation that reads results of earlier ones waits until every issued
// operation has completed, which we track with one pending count per unit and
// per epilogue sink. Matmuls go to the loader without that wait so it can
// prefetch panels, and consecutive embeds, attends and the K to V pair follow
// each other directly. A cached decode runs only the last row, after a fill
// of the layer's earlier positions from the cache.
// For a job taken with LAYER_SWITCH set, the end of every layer's FFN phase is
// a boundary: we wait until every operation has completed and every spill
// write has its response, and ask the scheduler. On go we load the next
// layer's norms (or the final norm) as without the boundary. On park we hand
// our context to the scheduler and go idle, and a later resume with that
// context continues at the same place. Without LAYER_SWITCH the layer loop
// runs exactly as in 1.0.
// A batched run lists sequence 0's rows, then sequence 1's, and cuts its
// blocks from that list (sn_cmd_rows), so a block can hold two slot ranges.
// We then issue an OP_NORM per range, spill and fill each sequence on its own,
// and end with one head operation for both sequences' last rows.
module sn_cmd_layer
  import sn_pkg::*;
#(
    parameter  int FFN_ROWS = BLOCK_MAX,
    localparam int CTX_W    = LAYER_W + 3 * COUNT_W + 8
) (
    input logic clk,
    input logic rst_n,
    input logic halt,

    // Run request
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
    output logic run_done,

    // Sequence 1 of a batched run, and the window C that places its rows
    input logic run_batched,
    input logic [SEQS-1:0] run_live,
    input logic run_decode1,
    input logic run_spill1,
    input logic [COUNT_W-1:0] run_rows1,
    input logic [COUNT_W-1:0] window,
    input logic [ADDR_W-1:0] logit_addr1,
    input logic [31:0] rand_word1,

    // Layer boundaries: the running job's LAYER_SWITCH, the request to the
    // scheduler and its answer, the context we park with and the one we
    // resume from: {sequence 1 rows, spill, decode and live, sequence 0 live,
    // batched, final norm next, decode, spill, layer, head first row, rows}
    input logic layer_switch,
    output logic bnd_req,
    input logic bnd_go,
    input logic bnd_park,
    output logic [CTX_W-1:0] park_ctx,
    input logic resume_valid,
    input logic [CTX_W-1:0] resume_ctx,

    // Window tokens
    output logic tok_rd,
    output logic [POS_W-1:0] tok_rd_row,
    output logic tok_rd_seq,
    input logic tok_rd_valid,
    input logic [TOKEN_W-1:0] tok_rd_token,

    // Head results
    output logic head_done,
    output logic [TOKEN_W-1:0] head_token,
    output logic [TOKEN_W-1:0] head_token1,

    // Operation issue, one op bus for every unit
    output op_t op,
    output logic wld_valid,
    input logic wld_ready,
    input logic wld_done,
    output logic tmx_valid,
    input logic tmx_ready,
    input logic tmx_done,
    output logic nrm_valid,
    input logic nrm_ready,
    input logic nrm_done,
    output logic att_valid,
    input logic att_ready,
    input logic att_done,
    output logic head_valid,
    input logic head_ready,
    input logic head_op_done,
    input logic [TOKEN_W-1:0] head_data,
    input logic [TOKEN_W-1:0] head_data1,
    output logic spm_valid,
    input logic spm_ready,
    input logic spm_done,
    input logic bus_wr_idle,
    input logic sink_kv_done,
    input logic sink_ffn_done
);

  localparam int PEND_W = COUNT_W + 1;
  localparam int KV_ROWS = BLOCK_MAX;
  localparam int ATT_ROWS = ATT_BLOCK_MAX;

  // Context fields
  localparam int CTX_SPILL = LAYER_W + 2 * COUNT_W;
  localparam int CTX_DECODE = CTX_SPILL + 1;
  localparam int CTX_FINAL = CTX_SPILL + 2;
  localparam int CTX_BATCHED = CTX_SPILL + 3;
  localparam int CTX_LIVE = CTX_SPILL + 4;
  localparam int CTX_DECODE1 = CTX_SPILL + 6;
  localparam int CTX_SPILL1 = CTX_SPILL + 7;
  localparam int CTX_ROWS1 = CTX_SPILL + 8;

  typedef enum logic [4:0] {
    S_IDLE,
    S_TABLES,
    S_TABLES_WAIT,
    S_EMBED_READ,
    S_EMBED_TOKEN,
    S_EMBED,
    S_NORMS_ATT,
    S_NORMS_FFN,
    S_BLOCK,
    S_BLOCK_SIZE,
    S_KV_NORM,
    S_KV_K,
    S_KV_V,
    S_KV_SPILL,
    S_FILL,
    S_ATT_NORM,
    S_ATT_Q,
    S_ATT_ATTEND,
    S_ATT_A8,
    S_ATT_O,
    S_FFN_NORM,
    S_FFN_GATE,
    S_FFN_A8,
    S_FFN_DOWN,
    S_BLOCK_NEXT,
    S_FINAL_NORM,
    S_HEAD_NORM,
    S_HEAD,
    S_HEAD_WAIT,
    S_HEAD_NEXT,
    S_BOUNDARY
  } state_e;

  typedef enum logic [1:0] {
    PHASE_KV,
    PHASE_ATT,
    PHASE_FFN
  } phase_e;

  state_e state;
  phase_e phase;
  logic [LAYER_W-1:0] layer;
  logic [COUNT_W-1:0] rows;
  logic [COUNT_W-1:0] last_row;
  logic [COUNT_W-1:0] head_first;
  logic [COUNT_W-1:0] block_first;
  logic [COUNT_W-1:0] remaining;
  logic [BCOUNT_W-1:0] block_rows;
  logic last_block;
  logic [COUNT_W-1:0] row;
  logic [SLOT_W-1:0] slot;
  logic first;
  logic [TOKEN_W-1:0] token;
  logic wld_taken;
  logic tmx_taken;
  logic decode;
  logic spill_en;
  logic final_next;
  logic [COUNT_W-1:0] phase_first;
  logic [COUNT_W-1:0] fill_row;
  logic [COUNT_W-1:0] fill_left;
  logic [BCOUNT_W-1:0] fill_rows;

  // Batched run: the list of both sequences' rows and the second range or
  // second sequence of a norm, spill, fill or head row
  logic batched;
  logic rows_load;
  logic [SEQS-1:0] load_live;
  logic [SEQS-1:0] load_decode;
  logic [SEQS-1:0] load_spill;
  logic [SEQS-1:0][COUNT_W-1:0] load_rows;
  logic [SEQS-1:0] seq_live;
  logic [SEQS-1:0] seq_decode;
  logic [SEQS-1:0] seq_spill;
  logic [SEQS-1:0][COUNT_W-1:0] seq_rows;
  logic [COUNT_W-1:0] list_total;
  logic [COUNT_W-1:0] list_last;
  logic [COUNT_W-1:0] list_first;
  logic [POS_W-1:0] list_base1;
  logic list_decode;
  logic [POS_W-1:0] row_x;
  logic row_seq;
  logic [POS_W-1:0] row_pos;
  logic [POS_W-1:0] block_row;
  logic block_seq;
  logic [BCOUNT_W-1:0] block_split;
  logic [POS_W-1:0] block_row1;
  logic second;
  logic fill_seq;
  logic spill_first;
  logic spill_second;
  logic head_pair;
  logic [BCOUNT_W-1:0] range_rows;

  // Pending completions
  logic [PEND_W-1:0] pend_wld;
  logic [PEND_W-1:0] pend_tmx;
  logic [PEND_W-1:0] pend_nrm;
  logic [PEND_W-1:0] pend_att;
  logic [PEND_W-1:0] pend_head;
  logic [PEND_W-1:0] pend_kv;
  logic [PEND_W-1:0] pend_ffn;
  logic [PEND_W-1:0] pend_fill;
  logic [PEND_W-1:0] pend_spill;
  logic [PEND_W-1:0] pend_wld_next;
  logic [PEND_W-1:0] pend_tmx_next;
  logic [PEND_W-1:0] pend_nrm_next;
  logic [PEND_W-1:0] pend_att_next;
  logic [PEND_W-1:0] pend_head_next;
  logic [PEND_W-1:0] pend_kv_next;
  logic [PEND_W-1:0] pend_ffn_next;
  logic [PEND_W-1:0] pend_fill_next;
  logic [PEND_W-1:0] pend_spill_next;
  logic all_idle;
  logic vector_idle;
  logic spill_idle;
  logic spill_written;

  logic wld_take;
  logic tmx_take;
  logic nrm_take;
  logic att_take;
  logic head_take;
  logic spm_take;
  logic tmx_to_kv;
  logic matmul_taken;
  logic [COUNT_W-1:0] phase_rows;
  logic last_layer;

  assign wld_take = wld_valid && wld_ready;
  assign tmx_take = tmx_valid && tmx_ready;
  assign nrm_take = nrm_valid && nrm_ready;
  assign att_take = att_valid && att_ready;
  assign head_take = head_valid && head_ready;
  assign spm_take = spm_valid && spm_ready;
  assign tmx_to_kv = (op.matrix == MAT_K) || (op.matrix == MAT_V);
  assign matmul_taken = (wld_taken || wld_take) && (tmx_taken || tmx_take);
  assign last_layer = ({1'b0, layer} == layers - 1'b1);

  always_comb begin
    case (phase)
      PHASE_KV:  phase_rows = COUNT_W'(KV_ROWS);
      PHASE_ATT: phase_rows = COUNT_W'(ATT_ROWS);
      default:   phase_rows = COUNT_W'(FFN_ROWS);
    endcase
  end

  // Pending counts
  assign pend_wld_next = pend_wld + PEND_W'(wld_take) - PEND_W'(wld_done);
  assign pend_tmx_next = pend_tmx + PEND_W'(tmx_take) - PEND_W'(tmx_done);
  assign pend_nrm_next = pend_nrm + PEND_W'(nrm_take) - PEND_W'(nrm_done);
  assign pend_att_next = pend_att + PEND_W'(att_take) - PEND_W'(att_done);
  assign pend_head_next = pend_head + PEND_W'(head_take) - PEND_W'(head_op_done);
  assign pend_kv_next = pend_kv + PEND_W'(tmx_take && tmx_to_kv) - PEND_W'(sink_kv_done);
  assign pend_ffn_next = pend_ffn + PEND_W'(tmx_take && !tmx_to_kv) - PEND_W'(sink_ffn_done);

  // Spills and fills are never open together, so a done belongs to the kind
  // that is open
  assign pend_fill_next = pend_fill + PEND_W'(spm_take && state == S_FILL) -
      PEND_W'(spm_done && pend_fill != '0);
  assign pend_spill_next = pend_spill + PEND_W'(spm_take && state == S_KV_SPILL) -
      PEND_W'(spm_done && pend_fill == '0);

  always_ff @(posedge clk) begin
    if (!rst_n || halt) begin
      pend_wld <= '0;
      pend_tmx <= '0;
      pend_nrm <= '0;
      pend_att <= '0;
      pend_head <= '0;
      pend_kv <= '0;
      pend_ffn <= '0;
      pend_fill <= '0;
      pend_spill <= '0;
      all_idle <= 1'b1;
      vector_idle <= 1'b1;
      spill_idle <= 1'b1;
      spill_written <= 1'b0;
    end else begin
      pend_wld <= pend_wld_next;
      pend_tmx <= pend_tmx_next;
      pend_nrm <= pend_nrm_next;
      pend_att <= pend_att_next;
      pend_head <= pend_head_next;
      pend_kv <= pend_kv_next;
      pend_ffn <= pend_ffn_next;
      pend_fill <= pend_fill_next;
      pend_spill <= pend_spill_next;
      vector_idle <= (pend_nrm_next == '0) && (pend_att_next == '0) && (pend_head_next == '0);
      all_idle <= (pend_nrm_next == '0) && (pend_att_next == '0) && (pend_head_next == '0) &&
          (pend_wld_next == '0) && (pend_tmx_next == '0) && (pend_kv_next == '0) &&
          (pend_ffn_next == '0) && (pend_fill_next == '0);
      spill_idle <= (pend_spill_next == '0);

      // We sample wr_idle a cycle late to keep it off the op valids, so the
      // spill count is taken from that same cycle. The last spill was then
      // handed over at least two cycles before the fill, and sn_dma has
      // already lowered wr_idle for it.
      spill_written <= bus_wr_idle && spill_idle;
    end
  end

  // Operation of the current state
  always_comb begin
    op = '0;
    op.layer = layer;
    op.row = block_first[POS_W-1:0];
    op.count = block_rows;
    if (batched) begin
      op.row   = block_row;
      op.seq   = block_seq;
      op.split = block_split;
      op.row1  = block_split != '0 ? block_row1 : '0;
    end
    wld_valid  = 1'b0;
    tmx_valid  = 1'b0;
    nrm_valid  = 1'b0;
    att_valid  = 1'b0;
    head_valid = 1'b0;
    spm_valid  = 1'b0;
    case (state)
      S_TABLES: begin
        op = '0;
        op.kind = OP_TBL_JOB;
        wld_valid = all_idle;
      end
      S_EMBED: begin
        op = '0;
        op.kind = OP_EMBED;
        op.row = batched ? row_x : row[POS_W-1:0];
        op.seq = batched && row_seq;
        op.token = token;
        head_valid = all_idle || !first;
      end
      S_NORMS_ATT, S_NORMS_FFN, S_FINAL_NORM: begin
        op = '0;
        op.kind = OP_TBL_NORM;
        op.norm_sel = (state == S_FINAL_NORM) ? NORM_SEL_W'({layers, 1'b0}) :
            NORM_SEL_W'({layer, state == S_NORMS_FFN});
        op.wsel = (state == S_NORMS_FFN);
        wld_valid = all_idle || (state == S_NORMS_FFN);
      end
      // The F store lies over the bank, so the FFN phase waits for the spills.
      // A block of two ranges takes a norm for each, into the slots that
      // follow on.
      S_KV_NORM, S_ATT_NORM, S_FFN_NORM: begin
        op.layer = '0;
        op.kind  = OP_NORM;
        op.wsel  = (state == S_FFN_NORM);
        op.split = '0;
        op.row1  = '0;
        if (batched && block_split != '0) begin
          op.count = second ? block_rows - block_split : block_split;
          op.slot  = second ? SLOT_W'(block_split) : '0;
          op.row   = second ? block_row1 : block_row;
          op.seq   = second;
        end
        nrm_valid = all_idle && (spill_idle || state != S_FFN_NORM);
      end

      // Spill of a K/V block once its stores are in the bank. We also wait
      // for the previous spill's count to clear, because sn_spm is ready
      // again in the cycle of its done and must not take an operation then.
      S_KV_SPILL: begin
        op.kind  = OP_SPILL;
        op.split = '0;
        op.row1  = '0;
        if (batched) begin
          op.count = second ? block_rows - block_split : range_rows;
          op.row   = second ? block_row1 : block_row;
          op.seq   = second || block_seq;
        end
        spm_valid = all_idle && spill_idle;
      end

      // Fill of earlier positions once every spill write has been answered
      S_FILL: begin
        op = '0;
        op.kind = OP_FILL;
        op.layer = layer;
        op.row = fill_row[POS_W-1:0];
        op.count = fill_rows;
        op.seq = fill_seq;
        spm_valid = all_idle && spill_idle && spill_written;
      end
      S_KV_K, S_KV_V, S_ATT_Q, S_ATT_O, S_FFN_GATE, S_FFN_DOWN: begin
        op.kind = OP_MATMUL;
        case (state)
          S_KV_K: op.matrix = MAT_K;
          S_KV_V: op.matrix = MAT_V;
          S_ATT_Q: op.matrix = MAT_Q;
          S_ATT_O: op.matrix = MAT_O;
          S_FFN_GATE: op.matrix = MAT_GATE;
          default: op.matrix = MAT_DOWN;
        endcase
        op.codes  = (state == S_FFN_DOWN) ? CREG_FCODES : CREG_CODEBUF;
        wld_valid = !wld_taken;
        tmx_valid = !tmx_taken && vector_idle;
      end
      S_ATT_ATTEND: begin
        op = '0;
        op.kind = OP_ATTEND;
        op.row = batched ? row_x : row[POS_W-1:0];
        op.seq = batched && row_seq;
        op.slot = slot;
        att_valid = all_idle || !first;
      end
      S_ATT_A8, S_FFN_A8: begin
        op.layer = '0;
        op.row = '0;
        op.seq = 1'b0;
        op.split = '0;
        op.row1 = '0;
        op.kind = OP_A8;
        op.src = (state == S_FFN_A8) ? VREG_F : VREG_A;
        op.codes = (state == S_FFN_A8) ? CREG_FCODES : CREG_CODEBUF;
        nrm_valid = all_idle;
      end
      S_HEAD_NORM: begin
        op = '0;
        op.kind = OP_NORM;
        op.row = batched ? row_x : row[POS_W-1:0];
        op.seq = batched && row_seq;
        op.slot = SLOT_W'(second);
        op.count = BCOUNT_W'(1);
        nrm_valid = all_idle;
      end
      S_HEAD: begin
        op = '0;
        op.kind = OP_HEAD;
        op.addr = logit_addr;
        op.rand_word = rand_word;
        if (batched) begin
          op.count = head_pair ? BCOUNT_W'(2) : BCOUNT_W'(1);
          op.seq = !seq_live[0];
          op.addr = seq_live[0] ? logit_addr : logit_addr1;
          op.rand_word = seq_live[0] ? rand_word : rand_word1;
          op.addr1 = head_pair ? logit_addr1 : '0;
          op.rand_word1 = head_pair ? rand_word1 : '0;
        end
        head_valid = all_idle;
      end
      default: op = '0;
    endcase
    if (halt) begin
      wld_valid  = 1'b0;
      tmx_valid  = 1'b0;
      nrm_valid  = 1'b0;
      att_valid  = 1'b0;
      head_valid = 1'b0;
      spm_valid  = 1'b0;
    end
  end

  // Boundary: everything completed and every spill write answered
  assign bnd_req = (state == S_BOUNDARY) && all_idle && spill_idle && spill_written;
  assign park_ctx = batched ? {
    seq_rows[1],
    seq_spill[1],
    seq_decode[1],
    seq_live,
    1'b1,
    final_next,
    seq_decode[0],
    seq_spill[0],
    layer,
    head_first,
    seq_rows[0]
  } : {
    COUNT_W'(0), 2'b00, 2'b01, 1'b0, final_next, decode, spill_en, layer, head_first, rows
  };

  // Fills go in blocks of at most BLOCK_MAX positions
  assign fill_rows = (fill_left > COUNT_W'(BLOCK_MAX)) ? BCOUNT_W'(BLOCK_MAX) : BCOUNT_W'(fill_left);
  assign phase_first = decode ? last_row : '0;

  // Window tokens for the embeds
  assign tok_rd = (state == S_EMBED_READ);
  assign tok_rd_row = batched ? row_pos : row[POS_W-1:0];
  assign tok_rd_seq = batched && row_seq;

  // Batched run shape, from the run request or a parked context
  assign rows_load = (state == S_IDLE) && ((run_valid && run_prefill) || resume_valid);
  always_comb begin
    if (run_valid) begin
      load_live   = run_live;
      load_decode = {run_decode1, run_decode};
      load_spill  = {run_spill1, run_spill};
      load_rows   = {run_rows1, run_rows};
    end else begin
      load_live   = resume_ctx[CTX_LIVE+:SEQS];
      load_decode = {resume_ctx[CTX_DECODE1], resume_ctx[CTX_DECODE]};
      load_spill  = {resume_ctx[CTX_SPILL1], resume_ctx[CTX_SPILL]};
      load_rows   = {resume_ctx[CTX_ROWS1+:COUNT_W], resume_ctx[COUNT_W-1:0]};
    end
  end

  sn_cmd_rows u_rows (
      .clk(clk),
      .rst_n(rst_n),
      .load(rows_load),
      .window(window),
      .live_in(load_live),
      .decode_in(load_decode),
      .spill_in(load_spill),
      .rows_in(load_rows),
      .live(seq_live),
      .decode(seq_decode),
      .spill(seq_spill),
      .rows(seq_rows),
      .total(list_total),
      .last(list_last),
      .first_rows(list_first),
      .base1(list_base1),
      .any_decode(list_decode),
      .index(row),
      .index_row(row_x),
      .index_seq(row_seq),
      .index_pos(row_pos),
      .block_first(block_first),
      .block_rows(block_rows),
      .block_row(block_row),
      .block_seq(block_seq),
      .block_split(block_split),
      .block_row1(block_row1)
  );

  assign head_pair = seq_live == 2'b11;
  assign range_rows = (block_split != '0) ? block_split : block_rows;
  assign spill_first = seq_spill[block_seq];
  assign spill_second = (block_split != '0) && seq_spill[1];

  // Loop state
  always_ff @(posedge clk) begin
    if (!rst_n || halt) begin
      state <= S_IDLE;
      phase <= PHASE_KV;
      layer <= '0;
      first <= 1'b0;
      wld_taken <= 1'b0;
      tmx_taken <= 1'b0;
      decode <= 1'b0;
      spill_en <= 1'b0;
      run_done <= 1'b0;
      head_done <= 1'b0;
      batched <= 1'b0;
      second <= 1'b0;
    end else begin
      run_done  <= 1'b0;
      head_done <= 1'b0;
      case (state)
        S_IDLE:
        if (run_valid) begin
          row <= (run_prefill && run_decode && !run_batched) ? run_rows - 1'b1 : '0;
          first <= 1'b1;
          decode <= run_prefill && run_decode && !run_batched;
          spill_en <= run_prefill && run_spill && !run_batched;
          batched <= run_prefill && run_batched;
          state <= run_prefill ? S_EMBED_READ : S_TABLES;
        end else if (resume_valid) begin
          final_next <= resume_ctx[CTX_FINAL];
          decode <= resume_ctx[CTX_DECODE] && !resume_ctx[CTX_BATCHED];
          spill_en <= resume_ctx[CTX_SPILL] && !resume_ctx[CTX_BATCHED];
          batched <= resume_ctx[CTX_BATCHED];
          layer <= resume_ctx[2*COUNT_W+:LAYER_W];
          phase <= PHASE_KV;
          state <= resume_ctx[CTX_FINAL] ? S_FINAL_NORM : S_NORMS_ATT;
        end

        // Layer boundary of a job with LAYER_SWITCH set
        S_BOUNDARY:
        if (bnd_req && bnd_go) begin
          state <= final_next ? S_FINAL_NORM : S_NORMS_ATT;
        end else if (bnd_req && bnd_park) begin
          state <= S_IDLE;
        end
        S_TABLES: if (wld_take) state <= S_TABLES_WAIT;
        S_TABLES_WAIT:
        if (all_idle) begin
          run_done <= 1'b1;
          state <= S_IDLE;
        end

        // Embed every window row
        S_EMBED_READ: state <= S_EMBED_TOKEN;
        S_EMBED_TOKEN:
        if (tok_rd_valid) begin
          token <= tok_rd_token;
          state <= S_EMBED;
        end
        S_EMBED:
        if (head_take) begin
          first <= 1'b0;
          row   <= row + 1'b1;
          layer <= '0;
          if (batched) state <= (row == list_last) ? S_NORMS_ATT : S_EMBED_READ;
          else state <= (row == last_row) ? S_NORMS_ATT : S_EMBED_READ;
        end

        // Layer norms, then the three phases
        S_NORMS_ATT: if (wld_take) state <= S_NORMS_FFN;
        S_NORMS_FFN:
        if (wld_take) begin
          phase <= PHASE_KV;
          block_first <= phase_first;
          fill_row <= '0;
          fill_left <= last_row;
          fill_seq <= 1'b0;
          if (batched) begin
            fill_seq <= !seq_decode[0];
            fill_row <= seq_decode[0] ? '0 : COUNT_W'(list_base1);
            fill_left <= seq_decode[0] ? seq_rows[0] - 1'b1 : seq_rows[1] - 1'b1;
            state <= list_decode ? S_FILL : S_BLOCK;
          end else begin
            state <= decode ? S_FILL : S_BLOCK;
          end
        end

        // Sequence 1's fills follow sequence 0's in a batched run
        S_FILL:
        if (spm_take) begin
          fill_row  <= fill_row + COUNT_W'(fill_rows);
          fill_left <= fill_left - COUNT_W'(fill_rows);
          if (fill_left <= COUNT_W'(BLOCK_MAX)) begin
            if (batched && !fill_seq && seq_decode[1]) begin
              fill_seq  <= 1'b1;
              fill_row  <= COUNT_W'(list_base1);
              fill_left <= seq_rows[1] - 1'b1;
            end else begin
              state <= S_BLOCK;
            end
          end
        end
        S_BLOCK: begin
          remaining <= (batched ? list_total : rows) - block_first;
          state <= S_BLOCK_SIZE;
        end
        S_BLOCK_SIZE: begin
          last_block <= (remaining <= phase_rows);
          block_rows <= (remaining <= phase_rows) ? BCOUNT_W'(remaining) : BCOUNT_W'(phase_rows);
          wld_taken  <= 1'b0;
          tmx_taken  <= 1'b0;
          case (phase)
            PHASE_KV:  state <= S_KV_NORM;
            PHASE_ATT: state <= S_ATT_NORM;
            default:   state <= S_FFN_NORM;
          endcase
        end

        // KV phase
        S_KV_NORM:
        if (nrm_take) begin
          second <= batched && (block_split != '0) && !second;
          if (!batched || block_split == '0 || second) state <= S_KV_K;
        end
        S_KV_K: begin
          wld_taken <= wld_taken || wld_take;
          tmx_taken <= tmx_taken || tmx_take;
          if (matmul_taken) begin
            wld_taken <= 1'b0;
            tmx_taken <= 1'b0;
            state <= S_KV_V;
          end
        end

        // Attention phase
        S_ATT_NORM:
        if (nrm_take) begin
          second <= batched && (block_split != '0) && !second;
          if (!batched || block_split == '0 || second) state <= S_ATT_Q;
        end
        S_ATT_ATTEND:
        if (att_take) begin
          first <= 1'b0;
          row   <= row + 1'b1;
          slot  <= slot + 1'b1;
          if (BCOUNT_W'(slot) == block_rows - 1'b1) state <= S_ATT_A8;
        end
        S_ATT_A8: if (nrm_take) state <= S_ATT_O;

        // FFN phase
        S_FFN_NORM:
        if (nrm_take) begin
          second <= batched && (block_split != '0) && !second;
          if (!batched || block_split == '0 || second) state <= S_FFN_GATE;
        end
        S_FFN_A8: if (nrm_take) state <= S_FFN_DOWN;

        // Matmuls that end a group
        S_KV_V, S_ATT_Q, S_ATT_O, S_FFN_GATE, S_FFN_DOWN: begin
          wld_taken <= wld_taken || wld_take;
          tmx_taken <= tmx_taken || tmx_take;
          if (matmul_taken) begin
            wld_taken <= 1'b0;
            tmx_taken <= 1'b0;
            case (state)
              S_ATT_Q: begin
                row   <= block_first;
                slot  <= '0;
                first <= 1'b1;
                state <= S_ATT_ATTEND;
              end
              S_FFN_GATE: state <= S_FFN_A8;
              S_KV_V: begin
                second <= batched && !spill_first && spill_second;
                if (batched) state <= (spill_first || spill_second) ? S_KV_SPILL : S_BLOCK_NEXT;
                else state <= spill_en ? S_KV_SPILL : S_BLOCK_NEXT;
              end
              default: state <= S_BLOCK_NEXT;
            endcase
          end
        end

        // A batched block spills each of its ranges whose sequence spills
        S_KV_SPILL:
        if (spm_take) begin
          second <= 1'b0;
          if (batched && !second && spill_second) second <= 1'b1;
          else state <= S_BLOCK_NEXT;
        end

        S_BLOCK_NEXT: begin
          block_first <= block_first + COUNT_W'(block_rows);
          state <= S_BLOCK;
          if (last_block) begin
            block_first <= phase_first;
            case (phase)
              PHASE_KV:  phase <= PHASE_ATT;
              PHASE_ATT: phase <= PHASE_FFN;
              default: begin
                phase <= PHASE_KV;
                layer <= layer + 1'b1;
                final_next <= last_layer;
                if (layer_switch) state <= S_BOUNDARY;
                else state <= last_layer ? S_FINAL_NORM : S_NORMS_ATT;
              end
            endcase
          end
        end

        // Final norm and head rows
        S_FINAL_NORM:
        if (wld_take) begin
          row <= head_first;
          if (batched) row <= seq_live[0] ? list_first - 1'b1 : list_last;
          second <= 1'b0;
          state  <= S_HEAD_NORM;
        end

        // A batched run norms the last row of each live sequence, then takes
        // both from one head operation
        S_HEAD_NORM:
        if (nrm_take) begin
          if (batched && head_pair && !second) begin
            second <= 1'b1;
            row <= list_last;
          end else begin
            second <= 1'b0;
            state  <= S_HEAD;
          end
        end
        S_HEAD:  if (head_take) state <= S_HEAD_WAIT;
        S_HEAD_WAIT:
        if (head_op_done) begin
          head_done <= 1'b1;
          head_token <= head_data;
          head_token1 <= head_pair ? head_data1 : head_data;
          state <= S_HEAD_NEXT;
        end
        S_HEAD_NEXT: begin
          row <= row + 1'b1;
          if (batched || row == last_row) begin
            run_done <= 1'b1;
            state <= S_IDLE;
          end else begin
            state <= S_HEAD_NORM;
          end
        end
        default: state <= S_IDLE;
      endcase
    end
  end

  // Run shape, from the run request or from a parked context
  always_ff @(posedge clk) begin
    if (state == S_IDLE && run_valid) begin
      rows <= run_rows;
      last_row <= run_rows - 1'b1;
      head_first <= run_last_only ? run_rows - 1'b1 : run_head_first;
    end else if (state == S_IDLE && resume_valid) begin
      rows <= resume_ctx[COUNT_W-1:0];
      last_row <= resume_ctx[COUNT_W-1:0] - 1'b1;
      head_first <= resume_ctx[COUNT_W+:COUNT_W];
    end
  end

endmodule
