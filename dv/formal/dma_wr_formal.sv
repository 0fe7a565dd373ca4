// Formal top for the write path of sn_dma
module dma_wr_formal
  import sn_pkg::*;
#(
    parameter  int CLIENTS   = 2,
    parameter  int BEATS_MAX = 40,
    localparam int CLIENT_W  = $clog2(CLIENTS)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic [CLIENTS-1:0] req_valid,
    input logic [CLIENTS-1:0][ADDR_W-1:0] req_addr,
    input logic [CLIENTS-1:0][DMA_BEATS_W-1:0] req_beats,
    input logic [CLIENTS-1:0] req_token,
    input logic [CLIENTS-1:0] data_valid,
    input logic [CLIENTS-1:0][BEAT_W-1:0] data,
    input logic [CLIENTS-1:0][BEAT_BYTES-1:0] strb,

    input logic aw_ready,
    input logic w_ready,
    input logic b_valid,
    input logic [1:0] b_resp,

    input logic pick
);

  localparam int TAG_LSB = ADDR_W - CLIENT_W;
  localparam int TOKEN_BIT = TAG_LSB - 1;
  localparam int OPEN_W = 6;
  localparam int FILL_W = 7;
  localparam int SPAN_W = OPEN_W + 1;
  localparam int LOW_BITS = 16;

  // Client 1 stands for the head, whose every write is a row
  localparam logic [CLIENTS-1:0] ROW_CLIENTS = CLIENTS'(2);

  logic [CLIENTS-1:0] req_ready;
  logic [CLIENTS-1:0] data_ready;
  logic aw_valid;
  logic [ADDR_W-1:0] aw_addr;
  logic [7:0] aw_len;
  logic w_valid;
  logic w_last;
  logic resp_token;
  logic resp_row;
  logic resp_ok;
  logic idle;

  sn_dma_wr #(
      .CLIENTS(CLIENTS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req_addr(req_addr),
      .req_beats(req_beats),
      .req_src({CLIENTS{SRC_SHARED}}),
      .data_valid(data_valid),
      .data_ready(data_ready),
      .data(data),
      .strb(strb),
      .req_token(req_token),
      .req_row(ROW_CLIENTS),
      .aw_valid(aw_valid),
      .aw_ready(aw_ready),
      .aw_addr(aw_addr),
      .aw_len(aw_len),
      .w_valid(w_valid),
      .w_ready(w_ready),
      .w_data(),
      .w_strb(),
      .w_last(w_last),
      .b_valid(b_valid),
      .b_resp(b_resp),
      .err(),
      .ring_err(),
      .err_code(),
      .err_addr(),
      .err_src(),
      .resp_token(resp_token),
      .resp_row(resp_row),
      .resp_ring(),
      .resp_last(),
      .resp_ok(resp_ok),
      .resp_src(),
      .wr_beat(),
      .idle(idle)
  );

  // Reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assume property (@(posedge clk) started || !rst_n);

  // Clients: a request holds until taken or flushed. The top address bit
  // names the client and the next one marks a token write, so the harness
  // can tell the bursts apart on AW. A token write is one beat.
  logic [CLIENTS-1:0] req_wait;
  logic [CLIENTS-1:0][ADDR_W-1:0] req_addr_q;
  logic [CLIENTS-1:0][DMA_BEATS_W-1:0] req_beats_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_wait <= '0;
    end else begin
      req_wait <= req_valid & ~req_ready;
    end
  end

  always_ff @(posedge clk) begin
    req_addr_q  <= req_addr;
    req_beats_q <= req_beats;
  end

  for (genvar c = 0; c < CLIENTS; c++) begin : g_client_rules
    assume property (@(posedge clk) !req_wait[c] || flush ||
        (req_valid[c] && (req_addr[c] == req_addr_q[c]) && (req_beats[c] == req_beats_q[c])));
    assume property (@(posedge clk) !req_valid[c] ||
        ((req_beats[c] != '0) && (req_beats[c] <= DMA_BEATS_W'(BEATS_MAX)) &&
         (req_addr[c][3:0] == 4'h0) && (req_addr[c][ADDR_W-1:TAG_LSB] == CLIENT_W'(c)) &&
         (req_addr[c][TOKEN_BIT] == req_token[c]) && (req_addr[c][TOKEN_BIT-1:LOW_BITS] == '0)));
    assume property (@(posedge clk) !req_token[c] ||
        (!ROW_CLIENTS[c] && (req_beats[c] == DMA_BEATS_W'(1))));
  end

  // AW, W and B events
  logic aw_held;
  logic aw_new;
  logic aw_take;
  logic [4:0] aw_beats;
  logic w_take;
  logic w_end;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
    end else begin
      aw_held <= aw_valid && !aw_ready;
    end
  end

  assign aw_new = aw_valid && !aw_held;
  assign aw_take = aw_valid && aw_ready;
  assign aw_beats = 5'(aw_len) + 5'd1;
  assign w_take = w_valid && w_ready;
  assign w_end = w_take && w_last;

  // Client beats taken and not yet covered by a presented AW. A flush drops
  // them along with the bursts still queued.
  logic [FILL_W-1:0] buffered;
  logic beat_take;

  assign beat_take = (data_valid & data_ready) != '0;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      buffered <= '0;
    end else begin
      buffered <= buffered + FILL_W'(beat_take) - (aw_new ? FILL_W'(aw_beats) : '0);
    end
  end

  // AW only once its whole burst is buffered
  a_aw_buffered :
  assert property (@(posedge clk) !rst_n || !aw_new || (FILL_W'(aw_beats) <= buffered));

  // Bursts taken on AW whose W has not ended, and bursts still owed a B
  logic [OPEN_W-1:0] w_open;
  logic [OPEN_W-1:0] b_open;
  logic [OPEN_W-1:0] b_ready_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_open <= '0;
      b_open <= '0;
      b_ready_count <= '0;
    end else begin
      w_open <= w_open + OPEN_W'(aw_take) - OPEN_W'(w_end);
      b_open <= b_open + OPEN_W'(aw_take) - OPEN_W'(b_valid);
      b_ready_count <= b_ready_count + OPEN_W'(w_end) - OPEN_W'(b_valid);
    end
  end

  // Slave: B only for a burst whose last W beat has gone
  assume property (@(posedge clk) !b_valid || (rst_n && (b_ready_count != '0)));

  a_w_after_aw :
  assert property (@(posedge clk) !rst_n || !w_valid || (w_open != '0));

  // Tracked burst, chosen by the solver at its AW handshake
  logic arm;
  logic track_valid;
  logic track_done;
  logic track_row;
  logic track_token;
  logic [3:0] track_len;
  logic [4:0] track_count;
  logic track_w_done;
  logic [OPEN_W-1:0] track_w_ahead;
  logic [OPEN_W-1:0] track_b_ahead;
  logic track_w;
  logic track_b;
  logic track_b_q;
  logic track_ok_q;

  assign arm = pick && aw_take && !track_valid && !track_done;
  assign track_w = track_valid && !track_w_done && (track_w_ahead == '0) && w_take;
  assign track_b = track_valid && (track_b_ahead == '0) && b_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_valid <= 1'b0;
      track_done  <= 1'b0;
      track_b_q   <= 1'b0;
    end else begin
      track_b_q <= track_b;
      if (arm) begin
        track_valid <= 1'b1;
      end else if (track_b) begin
        track_valid <= 1'b0;
        track_done  <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    track_ok_q <= !b_resp[1];
    if (arm) begin
      track_row <= aw_addr[TAG_LSB];
      track_token <= aw_addr[TOKEN_BIT];
      track_len <= aw_len[3:0];
      track_count <= '0;
      track_w_done <= 1'b0;
      track_w_ahead <= w_open - OPEN_W'(w_end);
      track_b_ahead <= b_open - OPEN_W'(b_valid);
    end else begin
      if (track_valid && (track_w_ahead != '0) && w_end) begin
        track_w_ahead <= track_w_ahead - OPEN_W'(1);
      end
      if (track_valid && (track_b_ahead != '0) && b_valid) begin
        track_b_ahead <= track_b_ahead - OPEN_W'(1);
      end
      if (track_w) begin
        track_count  <= track_count + 4'd1;
        track_w_done <= w_last;
      end
    end
  end

  // LEN+1 W beats, WLAST on the last
  a_w_last :
  assert property (@(posedge clk) !rst_n || !track_w || (w_last == (track_count == 5'(track_len))));

  a_w_done_before_b :
  assert property (@(posedge clk) !rst_n || !track_b || track_w_done);

  // Its B is reported once, with the kind of its request
  a_b_report :
  assert property (@(posedge clk) !rst_n || !track_b_q ||
      ((resp_row == track_row) && (resp_token == track_token) &&
       (!(track_row || track_token) || (resp_ok == track_ok_q))));

  logic b_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= b_valid;
    end
  end

  a_report_after_b :
  assert property (@(posedge clk) !rst_n || !(resp_row || resp_token) || b_valid_q);

  // Idle only once every B is back and nothing is left to write
  a_idle :
  assert property (@(posedge clk) !rst_n || !idle ||
      ((b_open == '0) && (w_open == '0) && !aw_valid && !w_valid && (buffered == '0)));

  c_track_b :
  cover property (@(posedge clk) rst_n && track_b && (track_len != '0) && track_row);

  logic track_flushed;

  always_ff @(posedge clk) begin
    if (!rst_n || arm) begin
      track_flushed <= 1'b0;
    end else if (flush && track_valid) begin
      track_flushed <= 1'b1;
    end
  end

  c_track_b_flushed :
  cover property (@(posedge clk) rst_n && track_b && track_flushed && track_token);

  c_buffered_ahead :
  cover property (@(posedge clk) rst_n && aw_new && (buffered > FILL_W'(aw_beats)));

  // Induction helpers on the harness counters alone
  a_counts :
  assert property (@(posedge clk) !rst_n ||
      (SPAN_W'(b_open) == (SPAN_W'(w_open) + SPAN_W'(b_ready_count))));

  a_track_order :
  assert property (@(posedge clk) !rst_n || !track_valid ||
      ((track_b_ahead < b_open) && (track_w_ahead <= track_b_ahead) &&
       (track_w_done ? (track_count == (5'(track_len) + 5'd1)) : (track_count <= 5'(track_len))) &&
       ((track_count == '0) || (track_w_ahead == '0)) &&
       (track_w_done ? ((b_ready_count > track_b_ahead) && (track_w_ahead == '0)) :
                       (b_ready_count == (track_b_ahead - track_w_ahead)))));

  // Induction helpers on the queues of sn_dma_wr. They name its internal
  // state, so they must follow those names when the RTL changes.
  localparam int BEAT_ADDR_W = ADDR_W - 4;
  localparam int SUM_W = BEAT_ADDR_W + 1;
  localparam int QUEUE_DEPTH = 4;
  localparam int RESP_PTR_W = 4;
  localparam int TAG_W = 3;

  // Queue entries are read at fixed indices, so the unused fields of each
  // entry drop out of the model
  localparam int RESP_DEPTH = 16;
  localparam int ENTRY_ADDR_LSB = TAG_W + 4;

  logic [QUEUE_DEPTH-1:0][3:0] queue_len;
  logic [QUEUE_DEPTH-1:0] queue_row;
  logic [QUEUE_DEPTH-1:0] queue_token;
  logic [QUEUE_DEPTH-1:0] queue_addr_row;
  logic [QUEUE_DEPTH-1:0] queue_addr_token;
  logic [RESP_DEPTH-1:0] pending_row;
  logic [RESP_DEPTH-1:0] pending_token;

  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_queue_entry
    assign queue_len[i] = dut.u_queue.mem[i][TAG_W+:4];
    assign queue_row[i] = dut.u_queue.mem[i][1];
    assign queue_token[i] = dut.u_queue.mem[i][2];
    assign queue_addr_row[i] = dut.u_queue.mem[i][ENTRY_ADDR_LSB+BEAT_ADDR_W-1];
    assign queue_addr_token[i] = dut.u_queue.mem[i][ENTRY_ADDR_LSB+BEAT_ADDR_W-2];
  end

  for (genvar i = 0; i < RESP_DEPTH; i++) begin : g_resp_entry
    assign pending_row[i]   = dut.u_resp.mem[i][1];
    assign pending_token[i] = dut.u_resp.mem[i][2];
  end

  // Beats in the collect queue, oldest first
  logic [FILL_W-1:0] queued_beats;

  always_comb begin
    queued_beats = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (i < int'(dut.queue_count)) begin
        queued_beats = queued_beats + FILL_W'(queue_len[2'(dut.u_queue.rd_ptr+2'(i))]) + FILL_W'(1);
      end
    end
  end

  a_buffer :
  assert property (@(posedge clk) !rst_n || (buffered ==
      (queued_beats + (dut.req_active ? FILL_W'(dut.cur_count) : '0) +
       (aw_new ? FILL_W'(aw_beats) : '0))));

  a_collect :
  assert property (@(posedge clk) !rst_n || !dut.req_active ||
      ((dut.cur_count < dut.cur_len) && (dut.cur_rem != '0) &&
       (dut.cur_addr[BEAT_ADDR_W-1-:CLIENT_W] == dut.req_client) &&
       (dut.cur_addr[BEAT_ADDR_W-1-CLIENT_W] == dut.req_token_q) &&
       (dut.req_row_q == ROW_CLIENTS[dut.req_client]) &&
       ((SUM_W'(dut.cur_addr[BEAT_ADDR_W-CLIENT_W-2:0]) + SUM_W'(dut.cur_rem)) <=
        SUM_W'(2 ** (LOW_BITS - 3)))));

  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_queue
    logic [1:0] index;

    assign index = dut.u_queue.rd_ptr + 2'(i);

    a_queue_tag :
    assert property (@(posedge clk) !rst_n || (i >= int'(dut.queue_count)) ||
        ((queue_row[index] == queue_addr_row[index]) &&
         (queue_token[index] == queue_addr_token[index])));
  end

  a_queue_ptr :
  assert property (@(posedge clk) !rst_n ||
      ((dut.queue_count <= 3'(QUEUE_DEPTH)) &&
       (dut.u_queue.wr_ptr == 2'(dut.u_queue.rd_ptr + 2'(dut.queue_count)))));

  // Bursts awaiting B: the newest entry is the AW on the bus, and the tracked
  // one sits as far from the head as the B responses ahead of it
  logic [RESP_PTR_W-1:0] resp_newest;
  logic [RESP_PTR_W-1:0] resp_track;

  assign resp_newest = dut.u_resp.wr_ptr - RESP_PTR_W'(1);
  assign resp_track  = dut.u_resp.rd_ptr + RESP_PTR_W'(track_b_ahead);

  a_resp_count :
  assert property (@(posedge clk) !rst_n ||
      ((SPAN_W'(dut.resp_count) == (SPAN_W'(b_open) + SPAN_W'(aw_valid))) &&
       (dut.resp_count <= 5'd16) &&
       (dut.u_resp.wr_ptr == (dut.u_resp.rd_ptr + RESP_PTR_W'(dut.resp_count)))));

  a_aw_entry :
  assert property (@(posedge clk) !rst_n || !aw_valid ||
      ((pending_row[resp_newest] == aw_addr[ADDR_W-1]) &&
       (pending_token[resp_newest] == aw_addr[TOKEN_BIT])));

  a_track_entry :
  assert property (@(posedge clk) !rst_n || !track_valid ||
      ((pending_row[resp_track] == track_row) && (pending_token[resp_track] == track_token)));

  // W pipeline. Beats read from the buffer wait in the W output FIFO and in
  // the read stage, oldest first. A burst whose last beat has been read has
  // left the length queue, so the bursts still open on W are those in the
  // length queue plus one for every last flag in the pipeline.
  localparam int WOUT_DEPTH = 4;
  localparam int PIPE_MAX = WOUT_DEPTH + 1;
  localparam int PIPE_W = 3;

  logic [WOUT_DEPTH-1:0] wout_last;
  logic [15:0][3:0] wlen_entry;

  for (genvar i = 0; i < WOUT_DEPTH; i++) begin : g_wout_entry
    assign wout_last[i] = dut.u_wout.mem[i][0];
  end

  for (genvar i = 0; i < 16; i++) begin : g_wlen_entry
    assign wlen_entry[i] = dut.u_wlen.mem[i][3:0];
  end

  logic [PIPE_W-1:0] pipe_beats;
  logic [PIPE_W-1:0] pipe_lasts;
  logic [PIPE_W-1:0] pipe_tail;
  logic [PIPE_W-1:0] pipe_track;
  logic [3:0] wlen_track;
  logic [3:0] wlen_head;
  logic [OPEN_W-1:0] wlen_index;

  assign pipe_beats = PIPE_W'(dut.wout_count) + PIPE_W'(dut.read_pending);

  always_comb begin
    logic last;
    pipe_lasts = '0;
    pipe_tail  = '0;
    pipe_track = '0;
    for (int k = 0; k < PIPE_MAX; k++) begin
      if (k < int'(pipe_beats)) begin
        if (k < int'(dut.wout_count)) begin
          last = wout_last[2'(dut.u_wout.rd_ptr+2'(k))];
        end else begin
          last = dut.read_pending_last;
        end
        if (OPEN_W'(pipe_lasts) == track_w_ahead) begin
          pipe_track = pipe_track + PIPE_W'(1);
        end
        if (last) begin
          pipe_lasts = pipe_lasts + PIPE_W'(1);
          pipe_tail  = '0;
        end else begin
          pipe_tail = pipe_tail + PIPE_W'(1);
        end
      end
    end
  end

  assign wlen_index = track_w_ahead - OPEN_W'(pipe_lasts);
  assign wlen_head  = wlen_entry[dut.u_wlen.rd_ptr];
  assign wlen_track = wlen_entry[4'(dut.u_wlen.rd_ptr+4'(wlen_index))];

  a_wout :
  assert property (@(posedge clk) !rst_n ||
      ((dut.wout_count <= 3'(WOUT_DEPTH)) &&
       (dut.u_wout.wr_ptr == 2'(dut.u_wout.rd_ptr + 2'(dut.wout_count))) &&
       (dut.wlen_count <= 5'd16) &&
       (dut.u_wlen.wr_ptr == 4'(dut.u_wlen.rd_ptr + 4'(dut.wlen_count)))));

  a_w_open :
  assert property (@(posedge clk) !rst_n ||
      ((SPAN_W'(w_open) == (SPAN_W'(dut.wlen_count) + SPAN_W'(pipe_lasts))) &&
       ((dut.wlen_count == '0) ? ((dut.wbeat_index == '0) && (pipe_tail == '0)) :
                                 ((dut.wbeat_index <= wlen_head) &&
                                  (4'(pipe_tail) <= dut.wbeat_index)))));

  a_w_track :
  assert property (@(posedge clk) !rst_n || !track_valid || track_w_done ||
      ((track_w_ahead < OPEN_W'(pipe_lasts)) ?
           ((track_count + 5'(pipe_track)) == (5'(track_len) + 5'd1)) :
       (track_w_ahead == OPEN_W'(pipe_lasts)) ?
           ((dut.wlen_count != '0) && (wlen_head == track_len) &&
            (5'(dut.wbeat_index) == (track_count + 5'(pipe_track)))) :
           ((wlen_index < OPEN_W'(dut.wlen_count)) && (wlen_track == track_len) &&
            (track_count == '0) && (pipe_track == '0))));

  a_aw_held :
  assert property (@(posedge clk) !rst_n || !aw_held || aw_valid);

endmodule
