// Assertions for sn_spm: request ranges, fixed response latency,
// write-then-read ordering on the vector regions, the fill's write port, the
// spill's ownership of the K/V arrays and the save's ownership of X
module sn_spm_chk #(
    parameter int C_CAP = sn_pkg::C_MAX,
    parameter int H_CAP = sn_pkg::H_MAX,
    parameter int F_CAP = sn_pkg::F_MAX,
    localparam int READERS = 7,
    localparam int WRITERS = 7,
    localparam int CLIENT_WRITERS = 6,
    localparam int F_WRITERS = 5,
    localparam int VEC_BITS = sn_pkg::LANES * sn_pkg::ACT_W
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic op_valid,
    input logic op_ready,
    input sn_pkg::op_t op_request,
    input logic op_done,
    input logic [sn_pkg::HEAD_W:0] heads,

    input logic [READERS-1:0] rd_fire,
    input logic [READERS-1:0][2:0] rd_target,
    input logic [READERS-1:0][sn_pkg::POS_W-1:0] rd_row,
    input logic [READERS-1:0][sn_pkg::VWORD_W-1:0] rd_index,
    input logic [READERS-1:0] rsp_valid,

    input logic [WRITERS-1:0] wr_valid,
    input logic [WRITERS-1:0] wr_ready,
    input logic [WRITERS-1:0] wr_fire,
    input logic [WRITERS-1:0][2:0] wr_target,
    input logic [WRITERS-1:0][sn_pkg::POS_W-1:0] wr_row,
    input logic [WRITERS-1:0][sn_pkg::VWORD_W-1:0] wr_index,
    input logic [WRITERS-1:0][VEC_BITS-1:0] wr_data,

    input logic [CLIENT_WRITERS-1:0] client_valid,
    input logic [CLIENT_WRITERS-1:0] client_ready,
    input logic [F_WRITERS-1:0] client_f_store,
    input logic [sn_pkg::POS_W-1:0] client_kv_pos,

    input logic [VEC_BITS-1:0] rsp_nrm_data,
    input logic [VEC_BITS-1:0] rsp_att_data,
    input logic [VEC_BITS-1:0] rsp_ffn_data
);
  import sn_pkg::*;

  localparam int D_CAP = HEAD_DIM * H_CAP;
  localparam int D_WORDS = D_CAP / LANES;
  localparam int F_ROWS = ffn_block_rows(C_CAP, D_CAP, F_CAP);
  localparam int F_WORDS = F_CAP / LANES;
  localparam int F_SLICES = (F_CAP + TILE_COLS - 1) / TILE_COLS;
  localparam int LATENCY = 3;
  localparam int VEC_READERS = 3;
  localparam int VEC_WRITERS = 4;
  localparam int CODE_WRITER = 4;
  localparam int KV_WRITER = 5;
  localparam int FILL_WRITER = 6;
  localparam int KV_READER = 5;
  localparam int BEATS = 2 * H_CAP;

  // Region codes of spm_array_e
  localparam logic [2:0] TARGET_X = 3'd0;
  localparam logic [2:0] TARGET_H = 3'd1;
  localparam logic [2:0] TARGET_A = 3'd2;
  localparam logic [2:0] TARGET_CODE = 3'd3;
  localparam logic [2:0] TARGET_KV = 3'd4;

  function automatic logic vec_in_range(input logic [2:0] target, input int row, input int word);
    case (target)
      TARGET_X: return (row < C_CAP) && (word < D_WORDS);
      TARGET_H: return (row < 2) && (word < D_WORDS);
      TARGET_A: return (row < ATT_BLOCK_MAX) && (word < D_WORDS);
      default:  return (row < F_ROWS) && (word < F_WORDS);
    endcase
  endfunction

  // Request ranges
  logic [READERS-1:0] rd_in_range;
  logic [WRITERS-1:0] wr_in_range;

  always_comb begin
    for (int port = 0; port < READERS; port++) begin
      if (port < VEC_READERS) begin
        rd_in_range[port] = vec_in_range(rd_target[port], int'(rd_row[port]), int'(rd_index[port]));
      end else if (port < KV_READER) begin
        rd_in_range[port] = (rd_target[port] == TARGET_CODE) ?
            (int'(rd_row[port]) < BLOCK_MAX) && (int'(rd_index[port]) < H_CAP) :
            (int'(rd_row[port]) < F_ROWS) && (int'(rd_index[port]) < F_SLICES);
      end else if (port == KV_READER) begin
        rd_in_range[port] = (int'(rd_row[port]) < C_CAP) &&
            (int'(rd_index[port]) < H_CAP / ATT_HEADS);
      end else if (rd_target[port] == TARGET_X) begin
        rd_in_range[port] = (int'(rd_row[port]) < C_CAP) && (int'(rd_index[port]) < D_WORDS);
      end else begin
        rd_in_range[port] = (int'(rd_row[port]) < C_CAP) && (int'(rd_index[port]) < BEATS);
      end
    end
    for (int port = 0; port < WRITERS; port++) begin
      if (port < VEC_WRITERS) begin
        wr_in_range[port] = vec_in_range(wr_target[port], int'(wr_row[port]), int'(wr_index[port]));
      end else if (port == CODE_WRITER) begin
        wr_in_range[port] = (wr_target[port] == TARGET_CODE) ?
            (int'(wr_row[port]) < BLOCK_MAX) && (int'(wr_index[port]) < D_WORDS) :
            (int'(wr_row[port]) < F_ROWS) && (int'(wr_index[port]) < F_WORDS);
      end else if (port == KV_WRITER || wr_target[port] == TARGET_X) begin
        wr_in_range[port] = (int'(wr_row[port]) < C_CAP) && (int'(wr_index[port]) < D_WORDS);
      end else begin
        wr_in_range[port] = (int'(wr_row[port]) < C_CAP) && (int'(wr_index[port]) < BEATS);
      end
    end
  end

  // Flushes of the last LATENCY cycles, which drop responses in flight
  logic [LATENCY-1:0] flush_history;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_history <= '0;
    end else begin
      flush_history <= {flush_history[LATENCY-2:0], flush};
    end
  end

  for (genvar port = 0; port < READERS; port++) begin : g_reader
    a_rd_range :
    assert property (@(posedge clk) disable iff (!rst_n) rd_fire[port] |-> rd_in_range[port]);

    a_rsp_follows :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_fire[port] |-> ##LATENCY (rsp_valid[port] || (flush_history != '0)));

    a_rsp_requested :
    assert property (@(posedge clk) disable iff (!rst_n) rsp_valid[port] |-> $past(
        rd_fire[port], LATENCY
    ));
  end

  for (genvar port = 0; port < WRITERS; port++) begin : g_writer
    a_wr_range :
    assert property (@(posedge clk) disable iff (!rst_n) wr_fire[port] |-> wr_in_range[port]);
  end

  // Fill beats have no ready, so the K/V array must always take them
  a_fill_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid[FILL_WRITER] |-> wr_ready[FILL_WRITER]);

  // Last vector write, forgotten when codes may land over the F store
  logic last_valid;
  logic [2:0] last_target;
  logic [POS_W-1:0] last_row;
  logic [VWORD_W-1:0] last_index;
  logic [VEC_BITS-1:0] last_data;
  logic vec_write;
  int vec_writer;

  always_comb begin
    vec_write  = 1'b0;
    vec_writer = 0;
    for (int port = VEC_WRITERS - 1; port >= 0; port--) begin
      if (wr_fire[port]) begin
        vec_write  = 1'b1;
        vec_writer = port;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || wr_fire[CODE_WRITER] || wr_fire[KV_WRITER] || wr_fire[FILL_WRITER]) begin
      last_valid <= 1'b0;
    end else if (vec_write) begin
      last_valid <= 1'b1;
      last_target <= wr_target[vec_writer];
      last_row <= wr_row[vec_writer];
      last_index <= wr_index[vec_writer];
      last_data <= wr_data[vec_writer];
    end
  end

  // A read of that word must return the written data
  logic [VEC_READERS-1:0][LATENCY-1:0] expect_valid;
  logic [VEC_READERS-1:0][LATENCY-1:0][VEC_BITS-1:0] expect_data;
  logic [VEC_READERS-1:0][VEC_BITS-1:0] rsp_data;

  assign rsp_data[0] = rsp_nrm_data;
  assign rsp_data[1] = rsp_att_data;
  assign rsp_data[2] = rsp_ffn_data;

  for (genvar port = 0; port < VEC_READERS; port++) begin : g_order
    logic match;

    assign match = last_valid && !vec_write && (rd_target[port] == last_target) &&
        (rd_row[port] == last_row) && (rd_index[port] == last_index);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        expect_valid[port] <= '0;
      end else begin
        expect_valid[port] <= {expect_valid[port][LATENCY-2:0], rd_fire[port] && match};
      end
      expect_data[port] <= {expect_data[port][LATENCY-2:0], last_data};
    end

    a_read_after_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        (expect_valid[port][LATENCY-1] && rsp_valid[port]) |->
        (rsp_data[port] == expect_data[port][LATENCY-1]));
  end

  // Spill ownership. From its take until its last bank read is answered, a
  // spill owns the K/V arrays: no fill write, no F store write and no K/V
  // store into its rows. A write taken at the ports up to the take may still
  // be held, and must then be granted ahead of the spill's first read.
  localparam int SPILL_READER = 6;
  localparam int READS_W = $clog2(C_CAP * H_CAP * 4 + 1);

  logic op_take;
  logic spill_open;
  logic fill_open;
  logic save_open;
  logic restore_open;
  logic [LATENCY-1:0] bank_reads;
  logic [POS_W-1:0] spill_first;
  logic [BCOUNT_W-1:0] spill_rows;
  logic [READS_W-1:0] spill_reads;
  logic [READS_W-1:0] reads_left;
  logic [1:0] answers_left;
  logic spill_owned;
  logic [F_WRITERS-1:0] f_store_grant;
  logic kv_fire_owned;
  logic read_owned;

  function automatic logic in_rows(input logic [POS_W-1:0] row, input logic [POS_W-1:0] first,
                                   input logic [BCOUNT_W-1:0] count);
    return (int'(row) >= int'(first)) && (int'(row) < int'(first) + int'(count));
  endfunction

  assign op_take = op_valid && op_ready;

  // Bank reads of a spill: two beats of K codes and two of V codes per head
  // and row
  assign spill_reads = READS_W'(op_request.count) * (READS_W'(heads) << 2);

  // The save shares the spill's read port, so only bank reads are answers
  // the spill waits for
  logic bank_read;
  logic bank_answer;

  assign bank_read   = rd_fire[SPILL_READER] && (rd_target[SPILL_READER] == TARGET_KV);
  assign bank_answer = rsp_valid[SPILL_READER] && bank_reads[LATENCY-1];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      spill_open   <= 1'b0;
      fill_open    <= 1'b0;
      save_open    <= 1'b0;
      restore_open <= 1'b0;
      reads_left   <= '0;
      answers_left <= '0;
      bank_reads   <= '0;
    end else begin
      if (op_take) begin
        spill_open   <= (op_request.kind == OP_SPILL);
        fill_open    <= (op_request.kind == OP_FILL);
        save_open    <= (op_request.kind == OP_SAVE);
        restore_open <= (op_request.kind == OP_RESTORE);
        spill_first  <= op_request.row;
        spill_rows   <= op_request.count;
      end else if (op_done) begin
        spill_open   <= 1'b0;
        fill_open    <= 1'b0;
        save_open    <= 1'b0;
        restore_open <= 1'b0;
      end
      if (op_take && op_request.kind == OP_SPILL) begin
        reads_left <= spill_reads;
      end else if (bank_read && reads_left != '0) begin
        reads_left <= reads_left - 1'b1;
      end
      answers_left <= answers_left + 2'(bank_read) - 2'(bank_answer);
      bank_reads   <= {bank_reads[LATENCY-2:0], bank_read};
    end
  end

  always_comb begin
    for (int port = 0; port < F_WRITERS; port++) begin
      f_store_grant[port] = wr_fire[port] && (wr_target[port] == TARGET_KV);
    end
  end

  assign spill_owned = (reads_left != '0) || (answers_left != '0);
  assign kv_fire_owned = wr_fire[KV_WRITER] && in_rows(wr_row[KV_WRITER], spill_first, spill_rows);
  assign read_owned = spill_open && (reads_left != '0) && in_rows(
      rd_row[SPILL_READER], spill_first, spill_rows
  );

  // Client writes at the ports, and those taken but not yet granted
  logic [F_WRITERS-1:0] f_store_offered;
  logic kv_offered_owned;
  logic [CLIENT_WRITERS-1:0] waiting;
  logic [F_WRITERS-1:0] waiting_kind;
  logic [POS_W-1:0] waiting_kv_pos;
  logic [F_WRITERS-1:0] f_store_waiting;
  logic kv_waiting_owned;

  assign f_store_offered = client_valid[F_WRITERS-1:0] & client_f_store;
  assign kv_offered_owned = client_valid[KV_WRITER] && in_rows(
      client_kv_pos, spill_first, spill_rows
  );

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      waiting <= '0;
    end else begin
      waiting <= (waiting | (client_valid & client_ready)) & ~wr_fire[CLIENT_WRITERS-1:0];
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < F_WRITERS; port++) begin
      if (!waiting[port]) begin
        waiting_kind[port] <= client_f_store[port];
      end
    end
    if (!waiting[KV_WRITER]) begin
      waiting_kv_pos <= client_kv_pos;
    end
  end

  assign f_store_waiting  = waiting[F_WRITERS-1:0] & waiting_kind;
  assign kv_waiting_owned = waiting[KV_WRITER] && in_rows(waiting_kv_pos, spill_first, spill_rows);

  a_spill_fill_excluded :
  assert property (@(posedge clk) disable iff (!rst_n) spill_owned |-> !wr_fire[FILL_WRITER]);

  a_spill_f_store_excluded :
  assert property (@(posedge clk) disable iff (!rst_n)
      spill_owned |-> (f_store_grant & ~f_store_waiting) == '0);

  a_spill_kv_store_excluded :
  assert property (@(posedge clk) disable iff (!rst_n)
      spill_owned |-> !(kv_fire_owned && !kv_waiting_owned));

  a_spill_f_store_before_reads :
  assert property (@(posedge clk) disable iff (!rst_n) bank_read |-> f_store_waiting == '0);

  a_spill_kv_store_before_reads :
  assert property (@(posedge clk) disable iff (!rst_n) bank_read |-> !kv_waiting_owned);

  a_spill_done_after_reads :
  assert property (@(posedge clk) disable iff (!rst_n) (op_done && spill_open) |-> !spill_owned);

  a_spill_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n) bank_read |-> read_owned);

  // Save and restore ownership of X. The spill's read port and the fill's
  // write port reach X only for an open save or restore and inside its rows,
  // and they leave the K/V arrays alone meanwhile. No client reaches X
  // either, because a restore write cannot wait.
  logic x_read;
  logic x_write;
  logic fill_bank_write;
  logic [FILL_WRITER-1:0] client_x_write;
  logic [SPILL_READER-1:0] client_x_read;

  assign x_read = rd_fire[SPILL_READER] && (rd_target[SPILL_READER] == TARGET_X);
  assign x_write = wr_fire[FILL_WRITER] && (wr_target[FILL_WRITER] == TARGET_X);
  assign fill_bank_write = wr_fire[FILL_WRITER] && (wr_target[FILL_WRITER] == TARGET_KV);

  always_comb begin
    for (int port = 0; port < SPILL_READER; port++) begin
      client_x_read[port] = rd_fire[port] && (rd_target[port] == TARGET_X);
    end
    for (int port = 0; port < FILL_WRITER; port++) begin
      client_x_write[port] = wr_fire[port] && (wr_target[port] == TARGET_X);
    end
  end

  a_save_x_read :
  assert property (@(posedge clk) disable iff (!rst_n) x_read |-> save_open && in_rows(
      rd_row[SPILL_READER], spill_first, spill_rows
  ));

  a_restore_x_write :
  assert property (@(posedge clk) disable iff (!rst_n) x_write |-> restore_open && in_rows(
      wr_row[FILL_WRITER], spill_first, spill_rows
  ));

  a_save_bank_excluded :
  assert property (@(posedge clk) disable iff (!rst_n)
      (save_open || restore_open) |-> !bank_read && !fill_bank_write);

  a_save_clients_excluded :
  assert property (@(posedge clk) disable iff (!rst_n)
      (save_open || restore_open) |-> (client_x_read == '0) && (client_x_write == '0));

  // Every done closes exactly one open operation
  a_done_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_done |-> (spill_open || fill_open || save_open || restore_open) && !op_take);

  // Client rules the formal proof of the above assumes, kept by sn_cmd at
  // the ports of sn_spm
  a_client_one_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid |-> !spill_open && !fill_open && !save_open && !restore_open);

  a_client_op_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid |-> (op_request.kind == OP_SPILL || op_request.kind == OP_FILL ||
      op_request.kind == OP_SAVE || op_request.kind == OP_RESTORE) && (op_request.count != '0) &&
      (int'(op_request.row) + int'(op_request.count) <= C_CAP) && (heads != '0) &&
      (int'(heads) <= H_CAP));

  a_client_save_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      (op_valid && (op_request.kind == OP_SAVE || op_request.kind == OP_RESTORE)) |->
      (int'(op_request.count) <= BLOCK_MAX));

  a_client_heads_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (spill_open || fill_open || save_open || restore_open) |-> $stable(
      heads
  ));

  a_client_f_store :
  assert property (@(posedge clk) disable iff (!rst_n) spill_open |-> f_store_offered == '0);

  a_client_kv_rows :
  assert property (@(posedge clk) disable iff (!rst_n) spill_open |-> !kv_offered_owned);

endmodule

bind sn_spm sn_spm_chk #(
    .C_CAP(C_CAP),
    .H_CAP(H_CAP),
    .F_CAP(F_CAP)
) u_sn_spm_chk (
    .op_valid(op.valid),
    .op_ready(op.ready),
    .op_request(op.op),
    .op_done(op.done),
    .heads(job.job.heads),
    .client_valid({
      kv_wr.valid,
      code_wr_nrm.valid,
      vec_wr_head.valid,
      vec_wr_ffn.valid,
      vec_wr_att.valid,
      vec_wr_nrm.valid
    }),
    .client_ready({
      kv_wr.ready,
      code_wr_nrm.ready,
      vec_wr_head.ready,
      vec_wr_ffn.ready,
      vec_wr_att.ready,
      vec_wr_nrm.ready
    }),
    .client_f_store({
      code_wr_nrm.region == sn_pkg::CREG_FCODES,
      vec_wr_head.region == sn_pkg::VREG_F,
      vec_wr_ffn.region == sn_pkg::VREG_F,
      vec_wr_att.region == sn_pkg::VREG_F,
      vec_wr_nrm.region == sn_pkg::VREG_F
    }),
    .client_kv_pos(kv_wr.pos),
    .rd_row(u_arb.rd_row),
    .rd_index(u_arb.rd_index),
    .wr_valid(u_arb.wr_valid),
    .wr_ready(u_arb.wr_ready),
    .wr_fire(u_arb.wr_fire),
    .wr_target(u_arb.wr_target),
    .wr_row(u_arb.wr_row),
    .wr_index(u_arb.wr_index),
    .wr_data(u_arb.wr_data),
    .*
);
