// Spill ownership of the K/V arrays in sn_spm, and the client rules it rests on
module spill_track
  import sn_pkg::*;
#(
    parameter  int C_CAP          = 32,
    parameter  int H_CAP          = 4,
    localparam int READERS        = 7,
    localparam int WRITERS        = 7,
    localparam int CLIENT_WRITERS = 6,
    localparam int F_WRITERS      = 5
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic [HEAD_W:0] heads,
    input logic op_valid,
    input logic op_ready,
    input op_t op,
    input logic op_done,
    input logic [READERS-1:0] rd_fire,
    input logic [READERS-1:0][POS_W-1:0] rd_row,
    input logic [READERS-1:0] rsp_stage1,
    input logic [READERS-1:0] rsp_stage2,
    input logic [READERS-1:0] rsp_valid,
    input logic [WRITERS-1:0] wr_fire,
    input logic [WRITERS-1:0][2:0] wr_target,
    input logic [WRITERS-1:0][POS_W-1:0] wr_row,
    input logic [CLIENT_WRITERS-1:0] client_valid,
    input logic [CLIENT_WRITERS-1:0] client_ready,
    input logic [F_WRITERS-1:0] client_f_store,
    input logic [POS_W-1:0] client_kv_pos
);

  localparam int RD_SPILL = 6;
  localparam int WR_KV = 5;
  localparam int WR_FILL = 6;
  localparam logic [2:0] TARGET_KV = 3'd4;
  localparam int READS_W = $clog2(C_CAP * H_CAP * 4 + 1);

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // Open operation, from its take to its done
  logic take;
  logic spill_open;
  logic fill_open;
  logic [POS_W-1:0] first_row;
  logic [BCOUNT_W-1:0] rows;
  logic [READS_W-1:0] reads_left;
  logic [1:0] answers_left;

  assign take = op_valid && op_ready;

  // Reads of a spill: the K and V codes of every head, two beats each, for
  // each of its rows
  logic [READS_W-1:0] spill_reads;

  assign spill_reads = READS_W'(op.count) * (READS_W'(heads) << 2);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      spill_open   <= 1'b0;
      fill_open    <= 1'b0;
      reads_left   <= '0;
      answers_left <= '0;
    end else begin
      if (take) begin
        spill_open <= (op.kind == OP_SPILL);
        fill_open  <= (op.kind == OP_FILL);
        first_row  <= op.row;
        rows       <= op.count;
      end else if (op_done) begin
        spill_open <= 1'b0;
        fill_open  <= 1'b0;
      end
      if (take && op.kind == OP_SPILL) begin
        reads_left <= spill_reads;
      end else if (rd_fire[RD_SPILL] && reads_left != '0) begin
        reads_left <= reads_left - 1'b1;
      end
      answers_left <= answers_left + 2'(rd_fire[RD_SPILL]) - 2'(rsp_valid[RD_SPILL]);
    end
  end

  // The spill owns the K/V arrays until its last read is answered
  logic owned;
  logic [F_WRITERS-1:0] f_store_grant;
  logic kv_fire_owned;
  logic read_owned;

  function automatic logic in_rows(input logic [POS_W-1:0] row, input logic [POS_W-1:0] first,
                                   input logic [BCOUNT_W-1:0] count);
    return (int'(row) >= int'(first)) && (int'(row) < int'(first) + int'(count));
  endfunction

  assign owned = (reads_left != '0) || (answers_left != '0);

  always_comb begin
    for (int port = 0; port < F_WRITERS; port++) begin
      f_store_grant[port] = wr_fire[port] && (wr_target[port] == TARGET_KV);
    end
  end

  assign kv_fire_owned = wr_fire[WR_KV] && in_rows(wr_row[WR_KV], first_row, rows);
  assign read_owned = spill_open && (reads_left != '0) && in_rows(
      rd_row[RD_SPILL], first_row, rows
  );

  // Client writes at the ports of sn_spm, ahead of its hold stage
  logic [CLIENT_WRITERS-1:0] client_take;
  logic [F_WRITERS-1:0] f_store_offered;
  logic kv_offered_owned;

  assign client_take = client_valid & client_ready;
  assign f_store_offered = client_valid[F_WRITERS-1:0] & client_f_store;
  assign kv_offered_owned = client_valid[WR_KV] && in_rows(client_kv_pos, first_row, rows);

  // Writes taken at a port and not yet granted, with the kind of each
  logic [CLIENT_WRITERS-1:0] waiting;
  logic [F_WRITERS-1:0] waiting_kind;
  logic [POS_W-1:0] waiting_kv_pos;
  logic [F_WRITERS-1:0] f_store_waiting;
  logic kv_waiting_owned;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      waiting <= '0;
    end else begin
      waiting <= (waiting | client_take) & ~wr_fire[CLIENT_WRITERS-1:0];
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < F_WRITERS; port++) begin
      if (!waiting[port]) begin
        waiting_kind[port] <= client_f_store[port];
      end
    end
    if (!waiting[WR_KV]) begin
      waiting_kv_pos <= client_kv_pos;
    end
  end

  assign f_store_waiting  = waiting[F_WRITERS-1:0] & waiting_kind;
  assign kv_waiting_owned = waiting[WR_KV] && in_rows(waiting_kv_pos, first_row, rows);

  // Client rules, as sn_cmd keeps them at the ports: one operation at a
  // time, a shape that fits the bank, a job shape that holds still, and no
  // F store write or K/V store into the spill's rows offered while the spill
  // is open
  logic [HEAD_W:0] heads_prev;

  always_ff @(posedge clk) begin
    heads_prev <= heads;
  end

  assume property (@(posedge clk) !op_valid || (!spill_open && !fill_open));
  assume property (@(posedge clk) !op_valid ||
      (((op.kind == OP_SPILL) || (op.kind == OP_FILL)) && (op.count != '0) &&
       (int'(op.row) + int'(op.count) <= C_CAP) && (heads != '0) && (int'(heads) <= H_CAP)));
  assume property (@(posedge clk) !started || !(spill_open || fill_open) || (heads == heads_prev));
  assume property (@(posedge clk) !(spill_open && (f_store_offered != '0)));
  assume property (@(posedge clk) !(spill_open && kv_offered_owned));

  // Ownership: no fill, no F store write and no K/V store into the spill's
  // rows while one of its reads is pending, and no done before the last
  // answer. A write taken up to the take of the spill may still be waiting
  // in the hold stage. It may be granted after the take, but only ahead of
  // the spill's first read.
  a_fill_excluded :
  assert property (@(posedge clk) !started || !(owned && wr_fire[WR_FILL]));

  a_f_store_excluded :
  assert property (@(posedge clk) !started || !(owned && ((f_store_grant & ~f_store_waiting) != '0)));

  a_kv_store_excluded :
  assert property (@(posedge clk) !started || !(owned && kv_fire_owned && !kv_waiting_owned));

  a_f_store_before_reads :
  assert property (@(posedge clk) !started || !(rd_fire[RD_SPILL] && (f_store_waiting != '0)));

  a_kv_store_before_reads :
  assert property (@(posedge clk) !started || !(rd_fire[RD_SPILL] && kv_waiting_owned));

  a_done_after_reads :
  assert property (@(posedge clk) !started || !(op_done && owned));

  a_read_in_spill :
  assert property (@(posedge clk) !started || !rd_fire[RD_SPILL] || read_owned);

  c_spill_done :
  cover property (@(posedge clk) started && spill_open && op_done);

  c_fill_done :
  cover property (@(posedge clk) started && fill_open && op_done);

  c_f_store_after_take :
  cover property (@(posedge clk) started && owned && ((f_store_grant & f_store_waiting) != '0));

  c_kv_store_after_take :
  cover property (@(posedge clk) started && owned && kv_fire_owned && kv_waiting_owned);

`ifndef NO_INVARIANTS
  // Induction invariants, tied to the spill's own state. They copy its state
  // and part encodings (S_IDLE 0, S_INDEX 1, S_ADDRESS 2, S_SPILL 3, S_FILL 4,
  // PART_K 0, PART_V 1), so they must change when sn_spm_spill does. The
  // bounded run leaves them out, so that a fault shows up on the properties.
  localparam logic [2:0] S_IDLE = 3'd0;
  localparam logic [2:0] S_INDEX = 3'd1;
  localparam logic [2:0] S_ADDRESS = 3'd2;
  localparam logic [2:0] S_SPILL = 3'd3;
  localparam logic [2:0] S_FILL = 3'd4;
  localparam logic [1:0] PART_K = 2'd0;
  localparam logic [1:0] PART_V = 2'd1;
  localparam logic [1:0] PART_V_MAX = 2'd3;

  logic [2:0] state;
  logic busy;
  logic pipe_empty;
  logic [1:0] pipe_reads;
  int record_reads;
  int record_left;
  int reads_expected;
  logic pipe_last_ok;

  assign state = u_spill.state;
  assign busy  = (state != S_IDLE) || op_done;

  always_comb begin
    pipe_empty   = 1'b1;
    pipe_reads   = '0;
    pipe_last_ok = 1'b1;
    for (int i = 0; i < 3; i++) begin
      pipe_empty = pipe_empty && !u_spill.pipe[i].valid;
      pipe_reads = pipe_reads + 2'(u_spill.pipe[i].valid && !u_spill.pipe[i].is_max);
      if (u_spill.pipe[i].valid && u_spill.pipe[i].op_last) begin
        pipe_last_ok = pipe_last_ok && !u_spill.issue_active;
        for (int j = 0; j < i; j++) begin
          pipe_last_ok = pipe_last_ok && !u_spill.pipe[j].valid;
        end
      end
    end
  end

  always_comb begin
    record_reads = 2 * int'(u_spill.code_beats);
    case (u_spill.issue_part)
      PART_K:  record_left = record_reads - int'(u_spill.issue_beat);
      PART_V:  record_left = int'(u_spill.code_beats) - int'(u_spill.issue_beat);
      default: record_left = 0;
    endcase
    if (state == S_INDEX || state == S_ADDRESS) begin
      reads_expected = int'(u_spill.records) * record_reads;
    end else if (u_spill.issue_active) begin
      reads_expected = (int'(u_spill.issue_left) - 1) * record_reads + record_left;
    end else begin
      reads_expected = 0;
    end
  end

  i_open :
  assert property (@(posedge clk) !started ||
      ((spill_open == (!u_spill.is_fill && busy)) && (fill_open == (u_spill.is_fill && busy))));

  i_done_idle :
  assert property (@(posedge clk) !started || !op_done || (state == S_IDLE));

  i_state :
  assert property (@(posedge clk) !started || ((int'(state) <= int'(S_FILL)) &&
      ((state != S_FILL) || u_spill.is_fill) && ((state != S_SPILL) || !u_spill.is_fill) &&
      (!u_spill.wr_last || (state == S_FILL))));

  i_shape :
  assert property (@(posedge clk) !started || !(spill_open || fill_open) ||
      ((heads != '0) && (int'(heads) <= H_CAP) && (u_spill.code_beats == 8'(heads) << 1) &&
       (u_spill.tail_beats == (8'(heads) + 8'd1) >> 1) && (u_spill.records == rows) &&
       (u_spill.first_pos == first_row) && (rows != '0) &&
       (int'(first_row) + int'(rows) <= C_CAP)));

  i_reads :
  assert property (@(posedge clk) !started ||
      (int'(reads_left) == (spill_open ? reads_expected : 0)));

  i_issue :
  assert property (@(posedge clk) !started || !u_spill.issue_active ||
      ((state == S_SPILL) && !u_spill.is_fill && (u_spill.issue_left != '0) &&
       (u_spill.issue_left <= u_spill.records) && (u_spill.issue_part != PART_V_MAX) &&
       (u_spill.issue_beat < u_spill.part_beats) &&
       (int'(u_spill.issue_pos) == int'(u_spill.first_pos) + int'(u_spill.records) -
        int'(u_spill.issue_left))));

  i_pipe :
  assert property (@(posedge clk) !started || pipe_empty ||
      ((state == S_SPILL) && !u_spill.is_fill && pipe_last_ok));

  i_answers :
  assert property (@(posedge clk) !started || ((answers_left == pipe_reads) &&
      (rsp_stage1[RD_SPILL] == (u_spill.pipe[0].valid && !u_spill.pipe[0].is_max)) &&
      (rsp_stage2[RD_SPILL] == (u_spill.pipe[1].valid && !u_spill.pipe[1].is_max)) &&
      (rsp_valid[RD_SPILL] == (u_spill.pipe[2].valid && !u_spill.pipe[2].is_max))));

  i_output_idle :
  assert property (@(posedge clk) !started || (state == S_SPILL) ||
      ((u_spill.out_count == '0) && !u_spill.issue_active && pipe_empty));

  // The hold stage keeps exactly the waiting writes, and takes clients only
  // with nothing held
  logic [F_WRITERS-1:0] held_f_store;

  always_comb begin
    for (int port = 0; port < F_WRITERS; port++) begin
      held_f_store[port] = sn_spm.u_arb.wr_held[port] && (sn_spm.u_arb.wr_held_target[port] == TARGET_KV);
    end
  end

  i_held :
  assert property (@(posedge clk) !started ||
      ((waiting == sn_spm.u_arb.wr_held[CLIENT_WRITERS-1:0]) && (f_store_waiting == held_f_store) &&
       (!waiting[WR_KV] || (waiting_kv_pos == sn_spm.u_arb.wr_held_row[WR_KV]))));

  i_accept :
  assert property (@(posedge clk) !started || !sn_spm.accept ||
      ((sn_spm.u_arb.rd_held == '0) && (sn_spm.u_arb.wr_held == '0)));

  i_fill_write :
  assert property (@(posedge clk) !started || !u_spill.wr_valid ||
      (u_spill.is_fill && ((state == S_FILL) || op_done)));

  // Only spills and fills are offered here, so the save and restore stay idle
  i_save_idle :
  assert property (@(posedge clk) !started ||
      (!u_save.active && !u_save.wr_valid && !u_save.wr_last && !u_save.save_done));

`endif

endmodule
