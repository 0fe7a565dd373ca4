// Ring walk of one session: descriptor fetch and checks, then the status
// block and the completion that advances the head.
// A slot is taken when the ring is enabled and head differs from tail. A
// checked descriptor waits for the scheduler's start grant. The job of the
// session that holds the units drains as in 1.0: its status block goes out
// only once both bus directions are idle, so it lands behind every data write
// of the job. A job that ends without the units (a fault in the fetch, a bad
// descriptor, an abort of a parked or waiting job) has no traffic of its own
// outstanding and goes to its status write without a flush. The ring bus
// clients are shared with the other walker, one transfer at a time, and the
// completion waits for the status write's own response. A batched job (modes
// 3 and 4) also reads its sequence block right after the descriptor, with the
// same error handling, and reports the fault source and both token counts in
// its status block.
module sn_cmd_ring
  import sn_pkg::*;
#(
    parameter int C_CAP = C_MAX,
    parameter int H_CAP = H_MAX,
    parameter int F_CAP = F_MAX,
    parameter int P_ROPE_CAP = P_ROPE_MAX
) (
    input logic clk,
    input logic rst_n,

    // Ring registers and completion
    input logic ring_enable,
    input logic ring_layer_switch,
    input logic [ADDR_W-1:6] ring_base,
    input logic [15:0] ring_head,
    input logic [15:0] ring_tail,
    output logic busy,
    output logic complete,
    output code_e complete_code,
    output logic [31:0] complete_detail,
    output logic complete_ring_err,

    // Ring bus clients, granted by the ring arbiter. bus_block holds back new
    // requests while a flush is pending or raised.
    output logic bus_want,
    input  logic bus_gnt,
    input  logic bus_block,
    output logic bus_open,

    // Descriptor read
    output logic rd_req_valid,
    input logic rd_req_ready,
    output logic [ADDR_W-1:0] rd_req_addr,
    output logic [DMA_WORDS_W-1:0] rd_req_words,
    input logic rd_data_valid,
    input logic [BEAT_W-1:0] rd_data,
    input logic rd_data_last,
    input logic rd_data_err,

    // Status write
    output logic wr_req_valid,
    input logic wr_req_ready,
    output logic [ADDR_W-1:0] wr_req_addr,
    output logic [DMA_BEATS_W-1:0] wr_req_beats,
    output logic wr_data_valid,
    input logic wr_data_ready,
    output logic [BEAT_W-1:0] wr_data,
    output logic [BEAT_BYTES-1:0] wr_strb,
    output logic wr_data_last,
    input logic wr_resp,
    input logic wr_resp_ok,

    // Bus state
    input logic dma_rd_idle,
    input logic dma_wr_idle,

    // Fault collector
    output logic arm,
    output logic arm_bus,
    output logic clear,
    output logic fetching,
    output logic [ADDR_W-1:0] slot_addr,
    input logic fault,
    input logic flush_pending,
    input logic code_open,
    input code_e fault_code,
    input logic [31:0] fault_detail,
    input logic fault_ring_err,
    input src_e fault_src,

    // Descriptor fields
    output mode_e mode,
    output logic kv_en,
    output logic [LAYER_W:0] layers,
    output logic [HEAD_W:0] heads,
    output logic [FDIM_W-1:0] ffn,
    output logic [VOCAB_W-1:0] vocab,
    output logic [COUNT_W-1:0] window_cap,
    output logic [COUNT_W-1:0] p_rope,
    output logic [SEQ_W-1:0] prompt,
    output logic [SEQ_W-1:0] count,
    output logic [ADDR_W-1:0] image,
    output logic [ADDR_W-1:0] tokens,
    output logic [ADDR_W-1:0] logits,
    output logic [ADDR_W-1:0] kv,
    output logic [ADDR_W-1:0] random,
    output logic layer_switch,
    output logic [ADDR_W-1:0] save_addr,

    // Sequence 1 of a batched job, from the sequence block
    output logic batched,
    output logic [SEQ_W-1:0] prompt1,
    output logic [SEQ_W-1:0] count1,
    output logic [ADDR_W-1:0] tokens1,
    output logic [ADDR_W-1:0] logits1,
    output logic [ADDR_W-1:0] kv1,
    output logic [ADDR_W-1:0] random1,

    // Scheduler: start request and grant, ownership of the units, and the
    // end of the owner's drain that frees them
    output logic start_req,
    input  logic start_gnt,
    input  logic own,
    output logic release_units,

    // Job
    output logic job_start,
    input logic job_done,
    input logic [SEQ_W-1:0] generated,
    input logic [SEQ_W-1:0] generated1,
    input logic [SEQ_W-1:0] scored
);

  localparam int DESC_WORDS = 12;
  localparam int DESC_BEATS = 3;
  localparam int SETTLE = 4;
  localparam int STATUS_OFFSET = 48;
  localparam int SEQ_WORDS = SEQ_BLOCK_BYTES / 4;
  localparam int SEQ_BEATS = SEQ_BLOCK_BYTES / BEAT_BYTES;
  localparam int MODE_TOP = 4;

  typedef enum logic [4:0] {
    R_IDLE,
    R_ADDR,
    R_FETCH_REQ,
    R_FETCH_DATA,
    R_FETCH_END,
    R_CHECK,
    R_DECIDE,
    R_WAIT,
    R_RUN,
    R_DRAIN,
    R_STATUS_REQ,
    R_STATUS_DATA,
    R_STATUS_GAP,
    R_STATUS_WAIT,
    R_STATUS_ERR,
    R_STATUS_ERR2,
    R_COMPLETE,
    R_GAP,
    R_SEQ_REQ,
    R_SEQ_DATA,
    R_SEQ_END
  } state_e;

  state_e state;
  logic [1:0] beat;
  logic [DESC_BEATS-1:0][BEAT_W-1:0] desc;
  logic [BEAT_W+31:0] seq_block;
  logic [ADDR_W-1:0] seq_addr;
  logic seq_read;
  logic seq_aligned;
  src_e complete_src;
  logic [7:0] mode_raw;
  logic [7:0] layers_raw;
  logic [7:0] heads_raw;
  logic [15:0] ffn_raw;
  logic [15:0] vocab_raw;
  logic [15:0] window_raw;
  logic [15:0] p_rope_raw;
  logic [SEQ_W:0] total;
  logic [SEQ_W:0] total1;
  logic [2:0] settle;
  code_e code;
  logic fetch_stopped;
  logic drain_owner;
  logic drain_ready;
  logic status_resp;

  // Checks
  logic ok_mode;
  logic ok_layers;
  logic ok_heads;
  logic ok_ffn;
  logic ok_vocab;
  logic ok_window;
  logic ok_p_rope;
  logic ok_prompt;
  logic ok_addr;
  logic ok_seq;
  logic desc_ok;

  // Fields
  assign mode_raw = desc[0][7:0];
  assign kv_en = desc[0][8];
  assign layers_raw = desc[0][39:32];
  assign heads_raw = desc[0][47:40];
  assign ffn_raw = desc[0][63:48];
  assign vocab_raw = desc[0][79:64];
  assign window_raw = desc[0][95:80];
  assign p_rope_raw = desc[0][111:96];
  assign prompt = desc[1][15:0];
  assign count = desc[1][31:16];
  assign image = desc[1][63:32];
  assign tokens = desc[1][95:64];
  assign logits = desc[1][127:96];
  assign kv = desc[2][31:0];
  assign random = desc[2][63:32];
  assign seq_addr = desc[2][127:96];
  assign prompt1 = seq_block[15:0];
  assign count1 = seq_block[31:16];
  assign tokens1 = seq_block[63:32];
  assign logits1 = seq_block[95:64];
  assign kv1 = seq_block[127:96];
  assign random1 = seq_block[159:128];

  // LAYER_SWITCH as it stands in the cycle the slot is taken, and SAVE kept
  // only for a job taken with it set
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      layer_switch <= 1'b0;
    end else if (clear) begin
      layer_switch <= ring_layer_switch;
    end
  end

  always_ff @(posedge clk) begin
    if (state == R_FETCH_DATA && rd_data_valid && beat == 2'd2 && layer_switch) begin
      save_addr <= {rd_data[95:68], 4'b0};
    end
  end

  assign mode = mode_e'(mode_raw[2:0]);
  assign batched = (mode_raw == 8'(MODE_BATCH_GREEDY)) || (mode_raw == 8'(MODE_BATCH_SAMPLED));
  assign seq_read = batched && (seq_addr[3:0] == '0);
  assign layers = (LAYER_W + 1)'(layers_raw);
  assign heads = (HEAD_W + 1)'(heads_raw);
  assign ffn = FDIM_W'(ffn_raw);
  assign vocab = VOCAB_W'(vocab_raw);
  assign window_cap = COUNT_W'(window_raw);
  assign p_rope = COUNT_W'(p_rope_raw);

  assign desc_ok = ok_mode && ok_layers && ok_heads && ok_ffn && ok_vocab && ok_window &&
      ok_p_rope && ok_prompt && ok_addr && ok_seq;

  always_ff @(posedge clk) begin
    if (state == R_FETCH_END) begin
      ok_mode <= (mode_raw <= 8'(MODE_TOP));
      ok_layers <= (layers_raw >= 8'd1) && (layers_raw <= 8'(L_MAX));
      ok_heads <= (heads_raw >= 8'd1) && (heads_raw <= 8'(H_MAX)) && (heads_raw <= 8'(H_CAP));
      ok_ffn <= (ffn_raw >= 16'd16) && (ffn_raw <= 16'(F_MAX)) && (ffn_raw[3:0] == '0) &&
          (ffn_raw <= 16'(F_CAP));
      ok_vocab <= (vocab_raw >= 16'd64) && (vocab_raw <= 16'(V_MAX)) && (vocab_raw[1:0] == '0);
      ok_window <= (window_raw >= 16'd2) && !window_raw[0] && (batched ?
          ((window_raw <= 16'(C_MAX / 2)) && (window_raw <= 16'(C_CAP / 2))) :
          ((window_raw <= 16'(C_MAX)) && (window_raw <= 16'(C_CAP))));
      ok_p_rope <= (p_rope_raw <= 16'(P_ROPE_MAX)) && (p_rope_raw <= 16'(P_ROPE_CAP));
      ok_addr <= (image[3:0] == '0) && (tokens[3:0] == '0) && (logits[3:0] == '0) &&
          (kv[3:0] == '0) && (random[3:0] == '0);
      total <= {1'b0, prompt} + {1'b0, count};
      seq_aligned <= (seq_addr[3:0] == '0);
    end
    if (state == R_SEQ_END) total1 <= {1'b0, prompt1} + {1'b0, count1};
    if (state == R_CHECK) begin
      ok_p_rope <= ok_p_rope && (p_rope_raw >= window_raw);
      if (mode_raw == 8'(MODE_SCORING)) begin
        ok_prompt <= (prompt >= 16'd2);
      end else begin
        ok_prompt <= (prompt != '0) && (count != '0) && !total[SEQ_W];
      end
      ok_seq <= !batched || (seq_aligned && (prompt1 != '0) && (count1 != '0) && !total1[SEQ_W] &&
          (tokens1[3:0] == '0) && (logits1[3:0] == '0) && (kv1[3:0] == '0) &&
          (random1[3:0] == '0));
    end
  end

  // Bus requests. The ring arbiter grants at once when the other walker
  // holds no transfer, so the 1.0 timing of the fetch and status write holds
  // while the other ring is idle.
  assign fetching = (state == R_FETCH_REQ) || (state == R_FETCH_DATA) || (state == R_SEQ_REQ) ||
      (state == R_SEQ_DATA);
  assign bus_want = (((state == R_FETCH_REQ) || (state == R_SEQ_REQ)) && !fault) ||
      (state == R_FETCH_DATA) || (state == R_SEQ_DATA) || (state == R_STATUS_REQ) ||
      (state == R_STATUS_DATA) || (state == R_STATUS_GAP) || (state == R_STATUS_WAIT);
  assign bus_open = (state == R_FETCH_DATA) || (state == R_SEQ_DATA) ||
      (state == R_STATUS_DATA) || (state == R_STATUS_GAP) || (state == R_STATUS_WAIT);
  assign rd_req_valid = ((state == R_FETCH_REQ) || (state == R_SEQ_REQ)) && !fault && bus_gnt &&
      !bus_block;
  assign rd_req_addr = (state == R_SEQ_REQ) ? seq_addr : slot_addr;
  assign rd_req_words = (state == R_SEQ_REQ) ? DMA_WORDS_W'(SEQ_WORDS) : DMA_WORDS_W'(DESC_WORDS);

  assign wr_req_valid = (state == R_STATUS_REQ) && bus_gnt && !bus_block;
  assign wr_req_addr = {slot_addr[ADDR_W-1:6], 6'(STATUS_OFFSET)};
  assign wr_req_beats = DMA_BEATS_W'(1);
  assign wr_data_valid = (state == R_STATUS_DATA);
  assign wr_data = {
    complete_detail, 16'b0, scored, generated1, generated, 22'b0, complete_src, complete_code
  };
  assign wr_strb = '1;
  assign wr_data_last = 1'b1;

  // Ring state
  assign busy = (state != R_IDLE) && (state != R_GAP);
  assign clear = (state == R_IDLE) && ring_enable && (ring_head != ring_tail);
  assign arm = ((state == R_ADDR) || fetching || (state == R_FETCH_END) ||
      (state == R_SEQ_END) || (state == R_CHECK) ||
      ((state == R_DECIDE) && desc_ok) || (state == R_WAIT) || ((state == R_RUN) && !job_done));
  assign arm_bus = arm || (state == R_DRAIN);
  assign start_req = (((state == R_DECIDE) && desc_ok) || (state == R_WAIT)) && !fault;
  assign job_start = start_req && start_gnt;
  assign complete = (state == R_COMPLETE);
  assign status_resp = ((state == R_STATUS_GAP) || (state == R_STATUS_WAIT)) && wr_resp;

  // The owner drains as in 1.0. A walker without the units has no job
  // traffic of its own to wait for, only the bus code of a failed fetch.
  assign drain_ready = drain_owner ?
      ((settle == '0) && dma_rd_idle && dma_wr_idle) :
      ((settle == '0 || fetch_stopped) && !code_open);
  assign release_units = (state == R_DRAIN) && drain_owner && drain_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= R_IDLE;
      code <= CODE_NONE;
      fetch_stopped <= 1'b0;
      drain_owner <= 1'b0;
      complete_ring_err <= 1'b0;
    end else begin
      case (state)
        R_IDLE:
        if (clear) begin
          fetch_stopped <= 1'b0;
          drain_owner <= 1'b0;
          state <= R_ADDR;
        end
        R_ADDR: state <= R_FETCH_REQ;

        // A fault before the request withdraws it. Once the read is taken we
        // let it end, because a flush would drop the other ring's traffic.
        R_FETCH_REQ: begin
          if (fault) begin
            fetch_stopped <= 1'b1;
            state <= R_DRAIN;
          end else if (rd_req_valid && rd_req_ready) begin
            state <= R_FETCH_DATA;
          end
        end
        R_FETCH_DATA:
        if (rd_data_valid && rd_data_last) begin
          fetch_stopped <= fault || rd_data_err;
          state <= (fault || rd_data_err) ? R_DRAIN : R_FETCH_END;
        end
        R_FETCH_END:
        if (fault) state <= R_DRAIN;
        else state <= seq_read ? R_SEQ_REQ : R_CHECK;

        // Sequence block of a batched job, read and dropped as the descriptor
        R_SEQ_REQ: begin
          if (fault) begin
            fetch_stopped <= 1'b1;
            state <= R_DRAIN;
          end else if (rd_req_valid && rd_req_ready) begin
            state <= R_SEQ_DATA;
          end
        end
        R_SEQ_DATA:
        if (rd_data_valid && rd_data_last) begin
          fetch_stopped <= fault || rd_data_err;
          state <= (fault || rd_data_err) ? R_DRAIN : R_SEQ_END;
        end
        R_SEQ_END: state <= fault ? R_DRAIN : R_CHECK;

        R_CHECK: state <= R_DECIDE;
        R_DECIDE: begin
          code <= CODE_BAD_DESCRIPTOR;
          if (job_start) state <= R_RUN;
          else if (start_req) state <= R_WAIT;
          else state <= R_DRAIN;
        end
        R_WAIT: begin
          if (job_start) state <= R_RUN;
          else if (fault) state <= R_DRAIN;
        end
        R_RUN: begin
          code <= CODE_OK;
          if (job_done || fault) begin
            drain_owner <= own;
            state <= R_DRAIN;
          end
        end

        R_DRAIN: if (drain_ready) state <= R_STATUS_REQ;
        R_STATUS_REQ: if (wr_req_valid && wr_req_ready) state <= R_STATUS_DATA;
        R_STATUS_DATA: if (wr_data_ready) state <= R_STATUS_GAP;
        R_STATUS_GAP: begin
          state <= R_STATUS_WAIT;
          if (status_resp) state <= wr_resp_ok ? R_COMPLETE : R_STATUS_ERR;
        end
        R_STATUS_WAIT: if (status_resp) state <= wr_resp_ok ? R_COMPLETE : R_STATUS_ERR;

        // A failed status write completes two cycles later, as in 1.0, where
        // the error report held the write path busy
        R_STATUS_ERR: state <= R_STATUS_ERR2;
        R_STATUS_ERR2: state <= R_COMPLETE;
        R_COMPLETE: state <= R_GAP;
        default: state <= R_IDLE;
      endcase

      if (status_resp) complete_ring_err <= fault_ring_err || !wr_resp_ok;
    end
  end

  // Drain settle time after a flush
  always_ff @(posedge clk) begin
    if (state != R_DRAIN || (drain_owner && flush_pending)) begin
      settle <= 3'(SETTLE - 1);
    end else if (settle != '0) begin
      settle <= settle - 1'b1;
    end
  end

  // Final code and detail. A bus error can still arrive while we drain the
  // job's last writes, so we keep following the collector until the status
  // beat goes out.
  always_ff @(posedge clk) begin
    if (state == R_DRAIN || state == R_STATUS_REQ) begin
      complete_code   <= fault ? fault_code : code;
      complete_detail <= fault ? fault_detail : '0;
      complete_src    <= (fault && batched) ? fault_src : SRC_SHARED;
    end
  end

  // Slot address and descriptor capture
  always_ff @(posedge clk) begin
    if (state == R_ADDR) slot_addr <= {ring_base + (ADDR_W - 6)'(ring_head), 6'b0};
    if (state == R_FETCH_REQ) beat <= '0;
    if (state == R_FETCH_DATA && rd_data_valid) begin
      if (beat < 2'(DESC_BEATS)) desc[beat] <= rd_data;
      beat <= beat + 1'b1;
    end
    if (state == R_SEQ_REQ) beat <= '0;
    if (state == R_SEQ_DATA && rd_data_valid) begin
      if (beat == '0) seq_block[BEAT_W-1:0] <= rd_data;
      if (beat == 2'(SEQ_BEATS - 1)) seq_block[BEAT_W+:32] <= rd_data[31:0];
      beat <= beat + 1'b1;
    end
  end

endmodule
