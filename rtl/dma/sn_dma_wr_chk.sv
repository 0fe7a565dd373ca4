// Assertions for sn_dma_wr
module sn_dma_wr_chk
  import sn_pkg::*;
#(
    parameter int CLIENTS = 3,
    parameter int CLIENT_W = 2,
    parameter int PTR_W = 6,
    parameter bit HAS_RING = 1'b0,
    localparam int QUEUE_ENTRY_W = 2 + ADDR_W - 4 + 4 + 3
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic beat_take,
    input logic buffer_space,
    input logic read_issue,
    input logic read_ram,
    input logic [PTR_W-1:0] write_ptr,
    input logic [PTR_W-1:0] read_ptr,
    input logic [PTR_W-1:0] commit_ptr,
    input logic aw_load,
    input logic draining,
    input logic req_active,
    input logic req_accept,
    input logic [CLIENTS-1:0] req_valid,
    input logic [CLIENTS-1:0] req_ready,
    input logic [CLIENTS-1:0][DMA_BEATS_W-1:0] req_beats,
    input logic [CLIENTS-1:0] req_token,
    input logic [CLIENTS-1:0] req_row,
    input src_e [CLIENTS-1:0] req_src,
    input logic [CLIENT_W-1:0] accept_index,
    input logic b_valid,
    input logic resp_valid,
    input logic resp_token,
    input logic resp_row,
    input logic resp_ring,
    input src_e resp_src,
    input logic err,
    input src_e err_src,
    input logic ring_err,
    input logic idle,

    input logic ring_accept,
    input logic ring_take,
    input logic ring_waiting,
    input logic ring_loaded,
    input logic ring_load,
    input logic aw_ring_q,

    input logic [CLIENTS-1:0] data_valid,
    input logic [CLIENTS-1:0] data_ready,
    input logic aw_valid,
    input logic aw_ready,
    input logic [7:0] aw_len,
    input logic w_valid,
    input logic w_ready,
    input logic w_last,
    input logic [QUEUE_ENTRY_W-1:0] queue_head
);

  logic [PTR_W-1:0] filled;
  logic [PTR_W-1:0] committed;

  assign filled = write_ptr - read_ptr;
  assign committed = commit_ptr - read_ptr;

  a_buffer_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) filled <= PTR_W'(32));

  a_commit_inside :
  assert property (@(posedge clk) disable iff (!rst_n) committed <= filled);

  a_take_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) beat_take |-> buffer_space);

  a_read_committed :
  assert property (@(posedge clk) disable iff (!rst_n) read_ram |-> (committed != '0));

  // Write kinds and their response reports
  for (genvar c = 0; c < CLIENTS; c++) begin : g_kind
    a_kind_held :
    assert property (@(posedge clk) disable iff (!rst_n) (req_valid[c] && !req_ready[c]) |=>
        (!req_valid[c] || ($stable(
        req_token[c]
    ) && $stable(
        req_row[c]
    ))));
  end

  a_token_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n) (req_accept && req_token[accept_index]) |->
      (req_beats[accept_index] == DMA_BEATS_W'(1) && !req_row[accept_index]));

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> resp_valid);

  a_report_after_b :
  assert property (@(posedge clk) disable iff (!rst_n) (resp_token || resp_row || resp_ring) |->
      $past(
      b_valid
  ) && $onehot(
      {resp_token, resp_row, resp_ring}
  ));

  // sn_cmd reads the counts once the path is idle
  a_report_before_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (resp_token || resp_row || resp_ring) |->
      !idle);

  a_err_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(err && ring_err));

  if (!HAS_RING) begin : g_no_ring
    a_no_ring :
    assert property (@(posedge clk) disable iff (!rst_n) !(ring_accept || resp_ring || ring_err));
  end

  // AW, W and B on the bus
  localparam int QUEUE_DEPTH = 32;
  localparam int QUEUE_AW = $clog2(QUEUE_DEPTH);
  localparam int OPEN_W = 7;
  localparam int FILL_W = 8;

  logic aw_held;
  logic aw_new;
  logic aw_take;
  logic w_take;
  logic [4:0] aw_beats;
  logic [FILL_W-1:0] beats_taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
    end else begin
      aw_held <= aw_valid && !aw_ready;
    end
  end

  assign aw_new   = aw_valid && !aw_held;
  assign aw_take  = aw_valid && aw_ready;
  assign w_take   = w_valid && w_ready;
  assign aw_beats = 5'(aw_len[3:0]) + 5'd1;

  // Client beats not yet covered by an AW. A flush drops them. A job beat and
  // a ring beat can be taken in the same cycle.
  logic [FILL_W-1:0] buffered;

  assign beats_taken = FILL_W'($countones(data_valid & data_ready));

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      buffered <= '0;
    end else begin
      buffered <= buffered + beats_taken - (aw_new ? FILL_W'(aw_beats) : '0);
    end
  end

  a_aw_buffered :
  assert property (@(posedge clk) disable iff (!rst_n) aw_new |-> (FILL_W'(aw_beats) <= buffered));

  // Lengths and kinds of the bursts on AW, in order
  logic [3:0] taken_len[QUEUE_DEPTH];
  logic [2:0] taken_kind[QUEUE_DEPTH];
  logic [2:0] loaded_kind;
  logic [QUEUE_AW-1:0] take_ptr;
  logic [QUEUE_AW-1:0] w_ptr;
  logic [QUEUE_AW-1:0] b_ptr;
  logic [3:0] w_index;
  logic [OPEN_W-1:0] w_open;
  logic [OPEN_W-1:0] b_open;

  // The kind (ring, token, row) is read from the burst queue, so this follows
  // it through the response path but cannot catch a wrong tag. The formal
  // harness checks the tags against the request.
  always_ff @(posedge clk) begin
    if (ring_load) begin
      loaded_kind <= 3'b100;
    end else if (aw_load) begin
      loaded_kind <= {1'b0, queue_head[2], queue_head[1]};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_ptr <= '0;
      w_ptr <= '0;
      b_ptr <= '0;
      w_index <= '0;
      w_open <= '0;
      b_open <= '0;
    end else begin
      if (aw_take) begin
        taken_len[take_ptr] <= aw_len[3:0];
        taken_kind[take_ptr] <= loaded_kind;
        take_ptr <= take_ptr + QUEUE_AW'(1);
      end
      if (w_take) begin
        w_index <= w_last ? 4'd0 : w_index + 4'd1;
        if (w_last) begin
          w_ptr <= w_ptr + QUEUE_AW'(1);
        end
      end
      if (b_valid) begin
        b_ptr <= b_ptr + QUEUE_AW'(1);
      end
      w_open <= w_open + OPEN_W'(aw_take) - OPEN_W'(w_take && w_last);
      b_open <= b_open + OPEN_W'(aw_take) - OPEN_W'(b_valid);
    end
  end

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid |-> (w_open != '0));

  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n) w_take |->
      (w_last == (w_index == taken_len[w_ptr])));

  // Every B is reported once, with the kind of its burst
  logic [2:0] answered_kind;

  always_ff @(posedge clk) begin
    if (b_valid) begin
      answered_kind <= taken_kind[b_ptr];
    end
  end

  a_b_report :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      b_valid
  ) |-> ({resp_ring, resp_token, resp_row} == answered_kind));

  // Source of every job burst on AW, from the job requests in the order they
  // were taken. A flush drops every request but the one whose burst is
  // presented on AW, which still goes out.
  localparam int REQUESTS = 8;
  localparam int REQUEST_AW = $clog2(REQUESTS);
  localparam logic [CLIENTS-1:0] RING_MASK = HAS_RING ? (CLIENTS'(1) << (CLIENTS - 1)) : '0;

  src_e request_src[REQUESTS];
  int request_beats[REQUESTS];
  logic [REQUEST_AW-1:0] request_head;
  logic [REQUEST_AW-1:0] request_tail;
  int request_count;
  logic [CLIENTS-1:0] job_take;
  logic job_burst_taken;
  src_e taken_src[QUEUE_DEPTH];
  src_e answered_src;

  assign job_take = req_valid & req_ready & ~RING_MASK & {CLIENTS{!flush}};
  assign job_burst_taken = aw_take && !aw_ring_q;

  always_ff @(posedge clk) begin
    int count;
    int head_beats;
    logic [REQUEST_AW-1:0] head;
    logic [REQUEST_AW-1:0] tail;
    if (!rst_n) begin
      request_head  <= '0;
      request_tail  <= '0;
      request_count <= 0;
    end else begin
      head = request_head;
      tail = request_tail;
      count = request_count;
      head_beats = request_beats[head];
      if (job_burst_taken && count != 0) begin
        head_beats = head_beats - (int'(aw_len[3:0]) + 1);
        request_beats[head] <= head_beats;
        if (head_beats <= 0) begin
          head = head + REQUEST_AW'(1);
          count = count - 1;
          head_beats = request_beats[head];
        end
      end
      if (flush) begin
        if (aw_valid && !aw_ready && !aw_ring_q && count != 0) begin
          request_beats[head] <= int'(aw_len[3:0]) + 1;
          tail  = head + REQUEST_AW'(1);
          count = 1;
        end else begin
          tail  = head;
          count = 0;
        end
      end
      for (int c = 0; c < CLIENTS; c++) begin
        if (job_take[c]) begin
          request_src[tail]   <= req_src[c];
          request_beats[tail] <= int'(req_beats[c]);
          tail  = tail + REQUEST_AW'(1);
          count = count + 1;
        end
      end
      request_head  <= head;
      request_tail  <= tail;
      request_count <= count;
    end
  end

  a_job_take_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(job_take));

  a_requests_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) request_count < REQUESTS);

  a_aw_request :
  assert property (@(posedge clk) disable iff (!rst_n) job_burst_taken |->
      (request_count != 0) && (int'(aw_len[3:0]) + 1 <= request_beats[request_head]));

  always_ff @(posedge clk) begin
    if (aw_take) begin
      taken_src[take_ptr] <= aw_ring_q ? SRC_SHARED : request_src[request_head];
    end
    if (b_valid) begin
      answered_src <= taken_src[b_ptr];
    end
  end

  // Errors and counted responses name the source of their burst's request
  a_err_src :
  assert property (@(posedge clk) disable iff (!rst_n) (err || ring_err) |->
      (err_src == answered_src));

  a_resp_src :
  assert property (@(posedge clk) disable iff (!rst_n) (resp_token || resp_row) |->
      (resp_src == answered_src));

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) idle |->
      ((b_open == '0) && (w_open == '0) && !aw_valid && !w_valid && (buffered == '0)));

  c_report_in_drain :
  cover property (@(posedge clk) disable iff (!rst_n) draining && (resp_token || resp_row));

  a_quiet_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n) (flush || draining) |->
      !(beat_take || aw_load || req_accept || ring_accept || ring_take || ring_load));

  // A request or beat offered in the flush cycle sees ready but leaves nothing
  a_flush_drops :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=>
      (!req_active && (write_ptr == commit_ptr) && !ring_waiting && !ring_loaded));

  // A held ring beat goes out on AW before any queued burst
  a_ring_first :
  assert property (@(posedge clk) disable iff (!rst_n) ring_loaded |-> !aw_load);

  a_ring_aw :
  assert property (@(posedge clk) disable iff (!rst_n) (aw_valid && aw_ring_q) |->
      (aw_len == 8'd0));

endmodule

bind sn_dma_wr sn_dma_wr_chk #(
    .CLIENTS (CLIENTS),
    .CLIENT_W(CLIENT_W),
    .PTR_W   (PTR_W),
    .HAS_RING(HAS_RING)
) u_sn_dma_wr_chk (.*);
