// K/V spill and fill between the bank and the cache in memory. A spill reads
// each record's K and V code beats from the bank, appends the maxima it
// picked up on the way, and hands sn_dma one write request per record. A
// fill reads each record with two requests, the codes with the K maxima and
// then the V maxima, so every maxima beat arrives aligned to a head group,
// and writes the beats straight into the bank. Bank slots are the op's rows,
// and cache positions count from the first slot of the op's sequence.
module sn_spm_spill
  import sn_pkg::*;
#(
    parameter int C_CAP = C_MAX,
    parameter int H_CAP = H_MAX,
    localparam int AMAX_BITS = ATT_HEADS * AMAX_W
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Job shape
    input logic [ADDR_W-1:0] kv_base,
    input logic [ADDR_W-1:0] kv_base1,
    input logic [COUNT_W-1:0] context_rows,
    input logic [HEAD_W:0] heads,

    // Operation
    input  logic op_valid,
    output logic op_ready,
    input  op_t  op,
    output logic op_done,

    // Bank reads of the spill
    output logic rd_valid,
    input logic rd_ready,
    output logic rd_is_v,
    output logic [POS_W-1:0] rd_pos,
    output logic [VWORD_W-1:0] rd_index,
    input logic [BEAT_W-1:0] rsp_code,
    input logic [AMAX_BITS-1:0] rsp_amax,

    // Bank writes of the fill
    output logic wr_valid,
    output logic wr_max,
    output logic wr_is_v,
    output logic [POS_W-1:0] wr_pos,
    output logic [VWORD_W-1:0] wr_index,
    output logic [BEAT_W-1:0] wr_data,

    // Cache reads
    output logic dma_rd_valid,
    input logic dma_rd_ready,
    output logic [ADDR_W-1:0] dma_rd_addr,
    output logic [DMA_WORDS_W-1:0] dma_rd_words,
    output src_e dma_rd_src,
    input logic dma_data_valid,
    input logic [BEAT_W-1:0] dma_data,
    input logic dma_data_err,

    // Cache writes
    output logic dma_wr_valid,
    input logic dma_wr_ready,
    output logic [ADDR_W-1:0] dma_wr_addr,
    output logic [DMA_BEATS_W-1:0] dma_wr_beats,
    output src_e dma_wr_src,
    output logic dma_wr_data_valid,
    input logic dma_wr_data_ready,
    output logic [BEAT_W-1:0] dma_wr_data,
    output logic [BEAT_BYTES-1:0] dma_wr_strb,
    output logic dma_wr_data_last
);

  localparam int WORD_BITS = 32;
  localparam int BEAT_WORDS = BEAT_W / WORD_BITS;
  localparam int GROUP_BEATS = ATT_LANES * CODE_W / BEAT_W;
  localparam int INDEX_W = LAYER_W + POS_W;
  localparam int RECORD_W = 8;
  localparam int READ_LATENCY = 3;
  localparam int OUT_DEPTH = 8;
  localparam int OUT_CW = $clog2(OUT_DEPTH + 1);

  typedef enum logic [2:0] {
    S_IDLE,
    S_INDEX,
    S_ADDRESS,
    S_SPILL,
    S_FILL
  } state_e;

  // Parts of a record in stream order
  typedef enum logic [1:0] {
    PART_K,
    PART_V,
    PART_K_MAX,
    PART_V_MAX
  } part_e;

  typedef struct packed {
    logic valid;
    logic is_max;
    logic [RECORD_W-1:0] beat;
    logic capture;
    logic is_v;
    logic [1:0] group;
    logic record_last;
    logic op_last;
  } slot_t;

  typedef struct packed {
    logic [BEAT_W-1:0] data;
    logic record_last;
    logic op_last;
  } out_t;

  state_e state;
  logic is_fill;
  logic seq;
  logic [POS_W-1:0] first_pos;
  logic [BCOUNT_W-1:0] records;

  // Record shape, from H
  logic [RECORD_W-1:0] record_beats;
  logic [RECORD_W-1:0] code_beats;
  logic [RECORD_W-1:0] tail_beats;
  logic [RECORD_W-1:0] max_beats;
  logic [ADDR_W-1:0] record_bytes;
  logic [DMA_WORDS_W-1:0] k_words;
  logic [DMA_WORDS_W-1:0] v_words;
  logic [ADDR_W-1:0] v_max_offset;

  logic [RECORD_W-1:0] head_count;

  assign head_count = RECORD_W'(heads);

  // Serial multiplier for the first record address
  logic [ ADDR_W-1:0] product;
  logic [ ADDR_W-1:0] mul_a;
  logic [INDEX_W-1:0] mul_b;

  // An operation taken in the flush cycle is dropped by the flush itself, so
  // ready leaves flush out and no path runs from the job port to the op port
  assign op_ready = (state == S_IDLE);

  // Control
  logic spill_end;
  logic fill_end;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state <= S_IDLE;
    end else begin
      case (state)
        S_IDLE: if (op_valid && op_ready) state <= S_INDEX;
        S_INDEX: if (mul_b == '0) state <= S_ADDRESS;
        S_ADDRESS: if (mul_b == '0) state <= is_fill ? S_FILL : S_SPILL;
        S_SPILL: if (spill_end) state <= S_IDLE;
        S_FILL: if (fill_end) state <= S_IDLE;
        default: state <= S_IDLE;
      endcase
    end
  end

  // Record address (layer C + position) S, one multiplier bit per cycle.
  // Sequence 1 starts its positions at bank slot C, and C is at most 128 in
  // a batched job, so the position fits in POS_W bits.
  logic [POS_W-1:0] op_position;

  assign op_position = op.row - (op.seq ? POS_W'(context_rows) : '0);

  always_ff @(posedge clk) begin
    case (state)
      S_IDLE:
      if (op_valid && op_ready) begin
        is_fill <= (op.kind == OP_FILL);
        seq <= op.seq;
        first_pos <= op.row;
        records <= op.count;
        product <= ADDR_W'(op_position);
        mul_a <= ADDR_W'(context_rows);
        mul_b <= INDEX_W'(op.layer);
        code_beats <= head_count << 1;
        tail_beats <= (head_count + RECORD_W'(1)) >> 1;
        max_beats <= (head_count + RECORD_W'(3)) >> 2;
        record_beats <= (head_count << 2) + ((head_count + RECORD_W'(1)) >> 1);
        k_words <= (DMA_WORDS_W'(heads) << 4) + DMA_WORDS_W'(heads);
        v_words <= DMA_WORDS_W'(heads);
        v_max_offset <= (ADDR_W'(heads) << 6) + (ADDR_W'(heads) << 2);
      end
      S_INDEX, S_ADDRESS:
      if (mul_b == '0) begin
        if (state == S_INDEX) begin
          mul_a   <= record_bytes;
          mul_b   <= INDEX_W'(product);
          product <= seq ? kv_base1 : kv_base;
        end
      end else begin
        if (mul_b[0]) product <= product + mul_a;
        mul_a <= mul_a << 1;
        mul_b <= mul_b >> 1;
      end
      default: ;
    endcase
  end

  assign record_bytes = ADDR_W'({record_beats, 4'b0});

  logic start;
  assign start = (state == S_ADDRESS) && (mul_b == '0);

  // Spill: bank reads, one beat per cycle while the output has room. After
  // the V codes the spill sends every maxima and padding beat as PART_K_MAX.
  logic issue_active;
  part_e issue_part;
  logic [RECORD_W-1:0] issue_beat;
  logic [POS_W-1:0] issue_pos;
  logic [BCOUNT_W-1:0] issue_left;
  logic [RECORD_W-1:0] part_beats;
  logic part_last;
  logic record_last;
  logic issue_room;
  logic issue_code;
  logic issue;
  slot_t [READ_LATENCY-1:0] pipe;
  slot_t entry;
  logic [OUT_CW-1:0] out_count;
  logic [OUT_CW-1:0] in_flight;

  always_comb begin
    in_flight = '0;
    for (int i = 0; i < READ_LATENCY; i++) begin
      in_flight = in_flight + OUT_CW'(pipe[i].valid);
    end
  end

  assign part_beats = (issue_part == PART_K_MAX) ? tail_beats : code_beats;
  assign part_last = (issue_beat == part_beats - 1'b1);
  assign record_last = part_last && (issue_part == PART_K_MAX);
  assign issue_room = issue_active && (out_count + in_flight < OUT_CW'(OUT_DEPTH));
  assign issue_code = issue_part != PART_K_MAX;

  assign rd_valid = issue_room && issue_code;
  assign rd_is_v = (issue_part == PART_V);
  assign rd_pos = issue_pos;
  assign rd_index = VWORD_W'(issue_beat);
  assign issue = issue_code ? (rd_valid && rd_ready) : issue_room;

  always_comb begin
    entry = '0;
    entry.valid = issue;
    entry.is_max = !issue_code;
    entry.beat = issue_beat;
    entry.capture = issue_code && (issue_beat[2:0] == 3'd0);
    entry.is_v = (issue_part == PART_V);
    entry.group = 2'(issue_beat >> $clog2(GROUP_BEATS));
    entry.record_last = record_last;
    entry.op_last = record_last && (issue_left == BCOUNT_W'(1));
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      issue_active <= 1'b0;
      pipe <= '0;
    end else begin
      pipe <= {pipe[READ_LATENCY-2:0], entry};
      if (start && !is_fill) begin
        issue_active <= 1'b1;
      end else if (issue && entry.op_last) begin
        issue_active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      issue_part <= PART_K;
      issue_beat <= '0;
      issue_pos  <= first_pos;
      issue_left <= records;
    end else if (issue) begin
      issue_beat <= part_last ? '0 : issue_beat + 1'b1;
      if (part_last) begin
        case (issue_part)
          PART_K: issue_part <= PART_V;
          PART_V: issue_part <= PART_K_MAX;
          default: begin
            issue_part <= PART_K;
            issue_pos  <= issue_pos + 1'b1;
            issue_left <= issue_left - 1'b1;
          end
        endcase
      end
    end
  end

  // Maxima of the record, taken from the first read of each head group
  slot_t landing;
  logic [H_CAP-1:0][AMAX_W-1:0] k_max;
  logic [H_CAP-1:0][AMAX_W-1:0] v_max;
  logic [BEAT_WORDS-1:0][WORD_BITS-1:0] max_beat;

  assign landing = pipe[READ_LATENCY-1];

  always_ff @(posedge clk) begin
    if (landing.valid && landing.capture) begin
      for (int head = 0; head < ATT_HEADS; head++) begin
        if (landing.is_v) begin
          v_max[ATT_HEADS*landing.group+head] <= rsp_amax[head*AMAX_W+:AMAX_W];
        end else begin
          k_max[ATT_HEADS*landing.group+head] <= rsp_amax[head*AMAX_W+:AMAX_W];
        end
      end
    end
  end

  // Maxima words in record order: K maxima, V maxima, then zero padding
  always_comb begin
    for (int lane = 0; lane < BEAT_WORDS; lane++) begin
      int word;
      word = BEAT_WORDS * int'(landing.beat) + lane;
      max_beat[lane] = '0;
      for (int head = 0; head < H_CAP; head++) begin
        if (word == head && head < int'(heads)) begin
          max_beat[lane] = WORD_BITS'(k_max[head]);
        end
        if (word == int'(heads) + head && head < int'(heads)) begin
          max_beat[lane] = WORD_BITS'(v_max[head]);
        end
      end
    end
  end

  // Output beats towards sn_dma
  out_t out_in;
  out_t out_head;
  logic out_room;
  logic out_valid;
  logic out_ready;
  logic out_taken;
  logic spill_request;
  logic spill_data;
  logic [ADDR_W-1:0] spill_addr;

  assign out_in = '{
          data: landing.is_max ? max_beat : rsp_code,
          record_last: landing.record_last,
          op_last: landing.op_last
      };

  sn_fifo #(
      .WIDTH($bits(out_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(landing.valid),
      .in_ready(out_room),
      .in_data(out_in),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_head),
      .count(out_count)
  );

  // One write request per record, its beats only after it was accepted
  assign dma_wr_valid = spill_request;
  assign dma_wr_addr = spill_addr;
  assign dma_wr_beats = DMA_BEATS_W'(record_beats);
  assign dma_wr_src = seq ? SRC_SEQ1 : SRC_SEQ0;
  assign dma_wr_data_valid = spill_data && out_valid;
  assign dma_wr_data = out_head.data;
  assign dma_wr_strb = '1;
  // The FIFO head is unknown until the first beat lands, so the last flag
  // is kept low without a beat.
  assign dma_wr_data_last = out_valid && out_head.record_last;
  assign out_ready = spill_data && dma_wr_data_ready;
  assign out_taken = out_valid && out_ready;
  assign spill_end = out_taken && out_head.op_last;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      spill_request <= 1'b0;
      spill_data <= 1'b0;
    end else begin
      if (start && !is_fill) begin
        spill_request <= 1'b1;
      end else if (dma_wr_valid && dma_wr_ready) begin
        spill_request <= 1'b0;
        spill_data <= 1'b1;
      end else if (out_taken && out_head.record_last) begin
        spill_data <= 1'b0;
        spill_request <= !out_head.op_last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      spill_addr <= product;
    end else if (out_taken && out_head.record_last) begin
      spill_addr <= spill_addr + record_bytes;
    end
  end

  // Fill requests. The bank positions of the operation are its room, so
  // the requests go out as fast as sn_dma takes them.
  logic request_active;
  logic request_v_max;
  logic [BCOUNT_W-1:0] request_left;
  logic [ADDR_W-1:0] request_addr;

  assign dma_rd_valid = request_active;
  assign dma_rd_addr  = request_v_max ? request_addr + v_max_offset : request_addr;
  assign dma_rd_words = request_v_max ? v_words : k_words;
  assign dma_rd_src   = seq ? SRC_SEQ1 : SRC_SEQ0;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      request_active <= 1'b0;
    end else if (start && is_fill) begin
      request_active <= 1'b1;
    end else if (dma_rd_valid && dma_rd_ready && request_v_max &&
                 request_left == BCOUNT_W'(1)) begin
      request_active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      request_v_max <= 1'b0;
      request_left  <= records;
      request_addr  <= product;
    end else if (dma_rd_valid && dma_rd_ready) begin
      request_v_max <= !request_v_max;
      if (request_v_max) begin
        request_left <= request_left - 1'b1;
        request_addr <= request_addr + record_bytes;
      end
    end
  end

  // Fill data, one register stage into the bank
  part_e fill_part;
  logic [RECORD_W-1:0] fill_beat;
  logic [POS_W-1:0] fill_pos;
  logic [BCOUNT_W-1:0] fill_left;
  logic fill_part_last;
  logic fill_last;
  logic [BEAT_W-1:0] fill_max;

  assign fill_part_last = (fill_beat == ((fill_part == PART_K || fill_part == PART_V) ?
      code_beats : max_beats) - 1'b1);
  assign fill_last = fill_part_last && (fill_part == PART_V_MAX) && (fill_left == BCOUNT_W'(1));

  always_comb begin
    fill_max = '0;
    for (int head = 0; head < ATT_HEADS; head++) begin
      fill_max[head*AMAX_W+:AMAX_W] = dma_data[head*WORD_BITS+:AMAX_W];
    end
  end

  logic fill_take;
  logic wr_last;

  assign fill_take = (state == S_FILL) && dma_data_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      wr_valid <= 1'b0;
      wr_last  <= 1'b0;
      op_done  <= 1'b0;
    end else begin
      wr_valid <= fill_take && !dma_data_err;
      wr_last  <= fill_take && fill_last;
      op_done  <= spill_end || wr_last;
    end
  end

  assign fill_end = wr_last;

  always_ff @(posedge clk) begin
    if (fill_take) begin
      wr_max   <= (fill_part == PART_K_MAX) || (fill_part == PART_V_MAX);
      wr_is_v  <= (fill_part == PART_V) || (fill_part == PART_V_MAX);
      wr_pos   <= fill_pos;
      wr_index <= VWORD_W'(fill_beat);
      wr_data  <= (fill_part == PART_K || fill_part == PART_V) ? dma_data : fill_max;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      fill_part <= PART_K;
      fill_beat <= '0;
      fill_pos  <= first_pos;
      fill_left <= records;
    end else if (fill_take) begin
      fill_beat <= fill_part_last ? '0 : fill_beat + 1'b1;
      if (fill_part_last) begin
        case (fill_part)
          PART_K: fill_part <= PART_V;
          PART_V: fill_part <= PART_K_MAX;
          PART_K_MAX: fill_part <= PART_V_MAX;
          default: begin
            fill_part <= PART_K;
            fill_pos  <= fill_pos + 1'b1;
            fill_left <= fill_left - 1'b1;
          end
        endcase
      end
    end
  end

endmodule
