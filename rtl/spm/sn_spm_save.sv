// Save and restore of X rows at a session switch. A save reads each row's
// 4 H words from the X array, packs their 20-bit values without gaps into
// 5 H beats and hands sn_dma one write request per row. A restore reads each
// row back with one request and unpacks the beats into X words, which go in
// through the fill's write port the cycle after they are complete. The unit
// owns the op port and both bus clients of sn_spm and passes the spill's
// side through while it is idle.
module sn_spm_save
  import sn_pkg::*;
#(
    parameter  int C_CAP     = C_MAX,
    parameter  int H_CAP     = H_MAX,
    // Lanes of X built in the layout build. Masking the others here lets
    // synthesis drop their queue and write flops, because the module keeps
    // its own hierarchy.
    parameter  int VEC_LANES = LANES,
    localparam int VEC_BITS  = LANES * ACT_W
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Job shape
    input logic [HEAD_W:0] heads,

    // Operation port, and the spill's side of it
    sn_op_if.unit op,
    output logic spill_op_valid,
    input logic spill_op_ready,
    input logic spill_op_done,
    output logic active,

    // X reads of the save
    output logic rd_valid,
    input logic rd_ready,
    output logic [POS_W-1:0] rd_row,
    output logic [VWORD_W-1:0] rd_word,
    input logic rsp_valid,
    input logic [VEC_BITS-1:0] rsp_data,

    // X writes of the restore
    output logic wr_valid,
    output logic [POS_W-1:0] wr_row,
    output logic [VWORD_W-1:0] wr_word,
    output logic [VEC_BITS-1:0] wr_data,

    // Bus clients, and the spill's requests and beats
    sn_dma_rd_if.client dma_rd,
    sn_dma_wr_if.client dma_wr,
    input logic spill_rd_valid,
    input logic [ADDR_W-1:0] spill_rd_addr,
    input logic [DMA_WORDS_W-1:0] spill_rd_words,
    input src_e spill_rd_src,
    input logic spill_wr_valid,
    input logic [ADDR_W-1:0] spill_wr_addr,
    input logic [DMA_BEATS_W-1:0] spill_wr_beats,
    input src_e spill_wr_src,
    input logic spill_wr_data_valid,
    input logic [BEAT_W-1:0] spill_wr_data,
    input logic [BEAT_BYTES-1:0] spill_wr_strb,
    input logic spill_wr_data_last
);

  // Values move in 32-bit chunks: five to an X word, four to a beat
  localparam int CHUNK_BITS = 32;
  localparam int WORD_CHUNKS = VEC_BITS / CHUNK_BITS;
  localparam int BEAT_CHUNKS = BEAT_W / CHUNK_BITS;
  localparam int PACK_CHUNKS = 2 * BEAT_CHUNKS;
  localparam int PACK_BITS = PACK_CHUNKS * CHUNK_BITS;
  localparam int PACK_CW = $clog2(PACK_CHUNKS + 1);
  localparam int ROW_BEATS_W = 8;
  localparam int QUEUE_DEPTH = 6;
  localparam int QUEUE_CW = $clog2(QUEUE_DEPTH + 1);
  localparam int CREDIT_W = QUEUE_CW + 1;
  localparam int FLIGHT_W = 2;
  localparam logic [VEC_BITS-1:0] VEC_MASK = {VEC_BITS{1'b1}} >> (VEC_BITS - VEC_LANES * ACT_W);

  typedef enum logic [1:0] {
    S_IDLE,
    S_ADDRESS,
    S_SAVE,
    S_RESTORE
  } state_e;

  state_e state;
  logic is_restore;
  logic [POS_W-1:0] first_row;
  logic [BCOUNT_W-1:0] rows;

  // Row shape, from H
  logic [ROW_BEATS_W-1:0] row_beats;
  logic [VWORD_W-1:0] row_words;
  logic [DMA_WORDS_W-1:0] row_bus_words;
  logic [ADDR_W-1:0] row_bytes;

  // Serial multiplier for the first row address
  logic [ADDR_W-1:0] product;
  logic [ADDR_W-1:0] mul_a;
  logic [POS_W-1:0] mul_b;

  // Operation port. Ready leaves the offered kind out, as for every unit.
  logic save_kind;
  logic take;
  logic save_done;

  assign save_kind = (op.op.kind == OP_SAVE) || (op.op.kind == OP_RESTORE);
  assign spill_op_valid = op.valid && !save_kind;
  assign op.ready = spill_op_ready && (state == S_IDLE);
  assign take = op.valid && op.ready && save_kind;
  assign op.done = spill_op_done || save_done;
  assign active = (state != S_IDLE);

  // Faults of all four operations are bus errors, which sn_dma reports
  assign op.done_data = '0;
  assign op.fault = 1'b0;
  assign op.fault_code = CODE_NONE;
  assign op.fault_data = '0;

  // Control
  logic save_end;
  logic restore_end;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state <= S_IDLE;
    end else begin
      case (state)
        S_IDLE: if (take) state <= S_ADDRESS;
        S_ADDRESS: if (mul_b == '0) state <= is_restore ? S_RESTORE : S_SAVE;
        S_SAVE: if (save_end) state <= S_IDLE;
        S_RESTORE: if (restore_end) state <= S_IDLE;
        default: state <= S_IDLE;
      endcase
    end
  end

  // Save area base plus 80 H times the first row, one multiplier bit per cycle
  always_ff @(posedge clk) begin
    case (state)
      S_IDLE:
      if (take) begin
        is_restore <= (op.op.kind == OP_RESTORE);
        first_row <= op.op.row;
        rows <= op.op.count;
        row_beats <= (ROW_BEATS_W'(heads) << 2) + ROW_BEATS_W'(heads);
        row_words <= VWORD_W'(heads) << 2;
        row_bus_words <= (DMA_WORDS_W'(heads) << 4) + (DMA_WORDS_W'(heads) << 2);
        row_bytes <= (ADDR_W'(heads) << 6) + (ADDR_W'(heads) << 4);
        product <= {op.op.addr[ADDR_W-1:4], 4'b0};
        mul_a <= (ADDR_W'(heads) << 6) + (ADDR_W'(heads) << 4);
        mul_b <= op.op.row;
      end
      S_ADDRESS:
      if (mul_b != '0) begin
        if (mul_b[0]) product <= product + mul_a;
        mul_a <= mul_a << 1;
        mul_b <= mul_b >> 1;
      end
      default: ;
    endcase
  end

  logic start;
  assign start = (state == S_ADDRESS) && (mul_b == '0);

  // Bus requests, one per row, for the save and the restore alike
  logic [BCOUNT_W-1:0] request_left;
  logic [ADDR_W-1:0] request_addr;
  logic save_wr_valid;
  logic restore_rd_valid;
  logic request_taken;

  assign request_taken = (save_wr_valid && dma_wr.req_ready) ||
      (restore_rd_valid && dma_rd.req_ready);

  always_ff @(posedge clk) begin
    if (start) begin
      request_left <= rows;
      request_addr <= product;
    end else if (request_taken) begin
      request_left <= request_left - 1'b1;
      request_addr <= request_addr + row_bytes;
    end
  end

  // Save: X reads, one word per cycle while the queue has room for its answer
  logic [POS_W-1:0] issue_row;
  logic [VWORD_W-1:0] issue_word;
  logic [BCOUNT_W-1:0] issue_left;
  logic [FLIGHT_W-1:0] in_flight;
  logic [QUEUE_CW-1:0] queue_count;
  logic issue;
  logic issue_row_last;

  assign rd_valid = (state == S_SAVE) && (issue_left != '0) &&
      (CREDIT_W'(queue_count) + CREDIT_W'(in_flight) < CREDIT_W'(QUEUE_DEPTH));
  assign rd_row = issue_row;
  assign rd_word = issue_word;
  assign issue = rd_valid && rd_ready;
  assign issue_row_last = (issue_word == row_words - 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + FLIGHT_W'(issue) - FLIGHT_W'(rsp_valid && (state == S_SAVE));
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      issue_row  <= first_row;
      issue_word <= '0;
      issue_left <= rows;
    end else if (issue) begin
      issue_word <= issue_row_last ? '0 : issue_word + 1'b1;
      if (issue_row_last) begin
        issue_row  <= issue_row + 1'b1;
        issue_left <= issue_left - 1'b1;
      end
    end
  end

  // Answers wait in a short queue. The spill shares the read port, so its
  // answers are kept out here and in the count above.
  logic queue_valid;
  logic queue_room;
  logic queue_pop;
  logic [WORD_CHUNKS-1:0][CHUNK_BITS-1:0] queue_word;

  sn_fifo #(
      .WIDTH(VEC_BITS),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(rsp_valid && (state == S_SAVE)),
      .in_ready(queue_room),
      .in_data(rsp_data & VEC_MASK),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data(queue_word),
      .count(queue_count)
  );

  // Packer: chunks below pack_count are held, the beat is the lowest four
  logic [PACK_CHUNKS-1:0][CHUNK_BITS-1:0] pack;
  logic [PACK_CHUNKS-1:0][CHUNK_BITS-1:0] pack_next;
  logic [PACK_CW-1:0] pack_count;
  logic [PACK_CW-1:0] pack_kept;
  logic beat_take;

  assign pack_kept = pack_count - (beat_take ? PACK_CW'(BEAT_CHUNKS) : '0);
  assign queue_pop = queue_valid && (pack_kept <= PACK_CW'(PACK_CHUNKS - WORD_CHUNKS));

  always_comb begin
    pack_next = beat_take ? (PACK_BITS'(pack) >> BEAT_W) : pack;
    if (queue_pop) begin
      for (int chunk = 0; chunk < PACK_CHUNKS; chunk++) begin
        for (int part = 0; part < WORD_CHUNKS; part++) begin
          if (chunk == int'(pack_kept) + part) begin
            pack_next[chunk] = queue_word[part];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      pack_count <= '0;
    end else begin
      pack_count <= pack_kept + (queue_pop ? PACK_CW'(WORD_CHUNKS) : '0);
    end
  end

  always_ff @(posedge clk) begin
    pack <= pack_next;
  end

  // Save beats. The next row's request may go out while the beats of the
  // current one still flow, and beats only follow a request that was taken.
  logic [1:0] open_rows;
  logic [BCOUNT_W-1:0] send_left;
  logic [ROW_BEATS_W-1:0] send_beat;
  logic save_data_valid;
  logic send_row_last;
  logic row_sent;

  assign save_wr_valid = (state == S_SAVE) && (request_left != '0) && (open_rows != 2'd2);
  assign save_data_valid = (state == S_SAVE) && (open_rows != '0) &&
      (pack_count >= PACK_CW'(BEAT_CHUNKS));
  assign send_row_last = (send_beat == row_beats - 1'b1);
  assign beat_take = save_data_valid && dma_wr.data_ready;
  assign row_sent = beat_take && send_row_last;
  assign save_end = row_sent && (send_left == BCOUNT_W'(1));

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      open_rows <= '0;
    end else begin
      open_rows <= open_rows + 2'(save_wr_valid && dma_wr.req_ready) - 2'(row_sent);
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      send_left <= rows;
      send_beat <= '0;
    end else if (beat_take) begin
      send_beat <= send_row_last ? '0 : send_beat + 1'b1;
      if (send_row_last) begin
        send_left <= send_left - 1'b1;
      end
    end
  end

  // Restore requests. The operation's X rows are their room, because no
  // other client touches X during a switch and the fill port never waits.
  assign restore_rd_valid = (state == S_RESTORE) && (request_left != '0);

  // Unpacker: chunks held from earlier beats with the new beat above them
  logic [BEAT_CHUNKS-1:0][CHUNK_BITS-1:0] unpack;
  logic [PACK_CHUNKS-1:0][CHUNK_BITS-1:0] unpack_all;
  logic [PACK_CW-1:0] unpack_count;
  logic [BEAT_CHUNKS-1:0][CHUNK_BITS-1:0] beat_chunks;
  logic beat_in;
  logic word_out;

  assign beat_chunks = dma_rd.data;
  assign beat_in = (state == S_RESTORE) && dma_rd.data_valid;
  assign word_out = beat_in && (unpack_count != '0);

  always_comb begin
    unpack_all = PACK_BITS'(unpack);
    for (int chunk = 0; chunk < PACK_CHUNKS; chunk++) begin
      for (int part = 0; part < BEAT_CHUNKS; part++) begin
        if (chunk == int'(unpack_count) + part) begin
          unpack_all[chunk] = beat_chunks[part];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      unpack_count <= '0;
    end else if (beat_in) begin
      unpack_count <= word_out ? unpack_count - 1'b1 : PACK_CW'(BEAT_CHUNKS);
    end
  end

  always_ff @(posedge clk) begin
    if (beat_in) begin
      unpack <= word_out ? BEAT_W'(unpack_all[PACK_CHUNKS-1:WORD_CHUNKS]) :
          unpack_all[BEAT_CHUNKS-1:0];
    end
  end

  // Restored words, one register stage into X. After a bus error the rest
  // of the operation writes nothing, and sn_dma reports the fault.
  logic [POS_W-1:0] put_row;
  logic [VWORD_W-1:0] put_word;
  logic [BCOUNT_W-1:0] put_left;
  logic put_row_last;
  logic bus_error;
  logic wr_last;

  assign put_row_last = (put_word == row_words - 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      bus_error <= 1'b0;
    end else if (beat_in && dma_rd.data_err) begin
      bus_error <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      put_row  <= first_row;
      put_word <= '0;
      put_left <= rows;
    end else if (word_out) begin
      put_word <= put_row_last ? '0 : put_word + 1'b1;
      if (put_row_last) begin
        put_row  <= put_row + 1'b1;
        put_left <= put_left - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      wr_valid  <= 1'b0;
      wr_last   <= 1'b0;
      save_done <= 1'b0;
    end else begin
      wr_valid  <= word_out && !bus_error && !dma_rd.data_err;
      wr_last   <= word_out && put_row_last && (put_left == BCOUNT_W'(1));
      save_done <= save_end || wr_last;
    end
  end

  assign restore_end = wr_last;

  always_ff @(posedge clk) begin
    if (word_out) begin
      wr_row  <= put_row;
      wr_word <= put_word;
      wr_data <= unpack_all[WORD_CHUNKS-1:0] & VEC_MASK;
    end
  end

  // Bus clients. The idle side drives no valid, so the valids are merged.
  assign dma_rd.req_valid = spill_rd_valid || restore_rd_valid;
  assign dma_rd.req_addr = active ? request_addr : spill_rd_addr;
  assign dma_rd.req_src = active ? SRC_SHARED : spill_rd_src;
  assign dma_rd.req_words = active ? row_bus_words : spill_rd_words;

  assign dma_wr.req_valid = spill_wr_valid || save_wr_valid;
  assign dma_wr.req_addr = active ? request_addr : spill_wr_addr;
  assign dma_wr.req_src = active ? SRC_SHARED : spill_wr_src;
  assign dma_wr.req_beats = active ? DMA_BEATS_W'(row_beats) : spill_wr_beats;
  assign dma_wr.data_valid = spill_wr_data_valid || save_data_valid;
  assign dma_wr.data = active ? pack[BEAT_CHUNKS-1:0] : spill_wr_data;
  assign dma_wr.strb = active ? '1 : spill_wr_strb;
  assign dma_wr.data_last = spill_wr_data_last || (save_data_valid && send_row_last);

endmodule
