// Formal top for the read path of sn_dma
module dma_rd_formal
  import sn_pkg::*;
#(
    parameter  int CLIENTS   = 2,
    parameter  int WORDS_MAX = 128,
    localparam int CLIENT_W  = $clog2(CLIENTS)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic [CLIENTS-1:0] req_valid,
    input logic [CLIENTS-1:0][ADDR_W-1:0] req_addr,
    input logic [CLIENTS-1:0][DMA_WORDS_W-1:0] req_words,

    input logic ar_ready,
    input logic r_valid,
    input logic [BEAT_W-1:0] r_data,
    input logic [1:0] r_resp,
    input logic r_last,

    input logic pick
);

  localparam int TAG_LSB = ADDR_W - CLIENT_W;
  localparam int COUNT_W = 8;
  localparam int OPEN_W = 6;
  localparam int SPAN_W = OPEN_W + 1;
  localparam int LOW_BITS = 16;
  localparam int WORDS_SUM_W = DMA_WORDS_W + 1;

  logic [CLIENTS-1:0] req_ready;
  logic ar_valid;
  logic [ADDR_W-1:0] ar_addr;
  logic [7:0] ar_len;
  logic beat_valid;
  logic [CLIENT_W-1:0] beat_client;
  logic beat_last;
  logic beat_err;
  logic err;
  logic idle;

  sn_dma_rd #(
      .CLIENTS(CLIENTS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req_addr(req_addr),
      .req_words(req_words),
      .req_src({CLIENTS{SRC_SHARED}}),
      .ar_valid(ar_valid),
      .ar_ready(ar_ready),
      .ar_addr(ar_addr),
      .ar_len(ar_len),
      .r_valid(r_valid),
      .r_data(r_data),
      .r_resp(r_resp),
      .r_last(r_last),
      .beat_valid(beat_valid),
      .beat_client(beat_client),
      .beat_first(),
      .beat_last(beat_last),
      .beat_offset(),
      .beat_extra(),
      .beat_tail(),
      .beat_data(),
      .beat_err(beat_err),
      .err(err),
      .ring_err(),
      .err_code(),
      .err_addr(),
      .err_src(),
      .rd_beat(),
      .idle(idle)
  );

  // Reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assume property (@(posedge clk) started || !rst_n);

  // AR channel events
  logic ar_held;
  logic ar_new;
  logic ar_take;
  logic [CLIENT_W-1:0] ar_client;
  logic [4:0] ar_beats;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_held <= 1'b0;
    end else begin
      ar_held <= ar_valid && !ar_ready;
    end
  end

  assign ar_new = ar_valid && !ar_held;
  assign ar_take = ar_valid && ar_ready;
  assign ar_client = ar_addr[ADDR_W-1:TAG_LSB];
  assign ar_beats = 5'(ar_len) + 5'd1;

  // Bursts taken on AR and not yet ended by RLAST
  logic [OPEN_W-1:0] reads_open;
  logic r_end;

  assign r_end = r_valid && r_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_open <= '0;
    end else begin
      reads_open <= reads_open + OPEN_W'(ar_take) - OPEN_W'(r_end);
    end
  end

  // Slave: R only for an open burst, and held in reset with the engine
  assume property (@(posedge clk) !r_valid || (rst_n && (reads_open != '0)));

  // Clients: a request holds until taken or flushed, and its top address bits
  // name the client. Routing never looks above the page offset, so the tag
  // only lets the harness tell the bursts apart on AR.
  logic [CLIENTS-1:0] req_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_wait <= '0;
    end else begin
      req_wait <= req_valid & ~req_ready;
    end
  end

  logic [CLIENTS-1:0][ADDR_W-1:0] req_addr_q;
  logic [CLIENTS-1:0][DMA_WORDS_W-1:0] req_words_q;

  always_ff @(posedge clk) begin
    req_addr_q  <= req_addr;
    req_words_q <= req_words;
  end

  for (genvar c = 0; c < CLIENTS; c++) begin : g_client_rules
    assume property (@(posedge clk) !req_wait[c] || flush ||
        (req_valid[c] && (req_addr[c] == req_addr_q[c]) && (req_words[c] == req_words_q[c])));
    assume property (@(posedge clk) !req_valid[c] ||
        ((req_words[c] != '0) && (req_words[c] <= DMA_WORDS_W'(WORDS_MAX)) &&
         (req_addr[c][1:0] == 2'd0) && (req_addr[c][ADDR_W-1:TAG_LSB] == CLIENT_W'(c)) &&
         (req_addr[c][TAG_LSB-1:LOW_BITS] == '0)));
  end

  // Bus beats still owed to each client: its accepted requests less the
  // bursts presented on AR for it. A flush drops the request slots.
  logic [CLIENTS-1:0][COUNT_W-1:0] owed;
  logic [CLIENTS-1:0][COUNT_W-1:0] req_bus_beats;
  logic [CLIENTS-1:0][COUNT_W-1:0] ar_charge;

  for (genvar c = 0; c < CLIENTS; c++) begin : g_owed
    assign req_bus_beats[c] = COUNT_W'((WORDS_SUM_W'(req_words[c]) + WORDS_SUM_W'(req_addr[c][3:2]) +
                                        WORDS_SUM_W'(3)) >> 2);
    assign ar_charge[c] = (ar_new && (ar_client == CLIENT_W'(c))) ? COUNT_W'(ar_beats) : '0;

    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        owed[c] <= '0;
      end else begin
        owed[c] <= owed[c] + ((req_valid[c] && req_ready[c]) ? req_bus_beats[c] : '0) -
            ar_charge[c];
      end
    end

    a_credit :
    assert property (@(posedge clk) !rst_n || (ar_charge[c] <= owed[c]));

    a_credit_spent :
    assert property (@(posedge clk) !rst_n || !req_ready[c] || (owed[c] == ar_charge[c]));
  end

  // Bursts in flight, including one presented and not yet taken
  a_outstanding :
  assert property (@(posedge clk) !rst_n ||
      ((SPAN_W'(reads_open) + SPAN_W'(ar_valid)) <= SPAN_W'(16)));

  // Tracked burst. A solver-chosen AR that was presented after the last flush
  // is followed through the bursts ahead of it to its own beats.
  logic ar_live;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      ar_live <= 1'b0;
    end else if (ar_new) begin
      ar_live <= 1'b1;
    end
  end

  logic arm;
  logic track_valid;
  logic [CLIENT_W-1:0] track_client;
  logic [3:0] track_len;
  logic [OPEN_W-1:0] track_ahead;
  logic [3:0] track_count;
  logic track_done;
  logic track_beat;
  logic track_beat_q;

  assign arm = pick && ar_take && (ar_live || ar_new) && !flush && !track_valid && !track_done;
  assign track_beat = track_valid && (track_ahead == '0) && r_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      track_valid  <= 1'b0;
      track_done   <= 1'b0;
      track_beat_q <= 1'b0;
    end else begin
      track_beat_q <= track_beat;
      if (arm) begin
        track_valid <= 1'b1;
      end else if (track_beat && r_last) begin
        track_valid <= 1'b0;
        track_done  <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (arm) begin
      track_client <= ar_client;
      track_len <= ar_len[3:0];
      track_ahead <= reads_open - OPEN_W'(r_end);
      track_count <= '0;
    end else begin
      if (track_valid && (track_ahead != '0) && r_end) begin
        track_ahead <= track_ahead - OPEN_W'(1);
      end
      if (track_beat) begin
        track_count <= track_count + 4'd1;
      end
    end
  end

  // Slave: the tracked burst returns exactly LEN+1 beats, RLAST on the last
  assume property (@(posedge clk) !track_beat || (r_last == (track_count == track_len)));

  // Every beat of the tracked burst reaches the client named on its AR
  a_route :
  assert property (@(posedge clk) !rst_n || !track_beat_q ||
      (beat_valid && (beat_client == track_client)));

  // Client beats come only from R beats, and a request ends only on RLAST
  logic r_valid_q;
  logic r_last_q;
  logic r_err_q;
  logic r_first_err_q;
  logic r_first_err_qq;
  logic burst_err_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid_q      <= 1'b0;
      r_err_q        <= 1'b0;
      r_first_err_q  <= 1'b0;
      r_first_err_qq <= 1'b0;
      burst_err_seen <= 1'b0;
    end else begin
      r_valid_q      <= r_valid;
      r_err_q        <= r_valid && r_resp[1];
      r_first_err_q  <= r_valid && r_resp[1] && !burst_err_seen;
      r_first_err_qq <= r_first_err_q;
      if (r_valid) begin
        burst_err_seen <= !r_last && (burst_err_seen || r_resp[1]);
      end
    end
  end

  always_ff @(posedge clk) begin
    r_last_q <= r_last;
  end

  a_beat_from_r :
  assert property (@(posedge clk) !rst_n || !beat_valid || r_valid_q);

  a_last_on_rlast :
  assert property (@(posedge clk) !rst_n || !(beat_valid && beat_last) || r_last_q);

  // The first error beat of each burst raises err once, two cycles later
  a_err_once :
  assert property (@(posedge clk) !rst_n || (err == r_first_err_qq));

  a_err_to_client :
  assert property (@(posedge clk) !rst_n || !beat_valid || (beat_err == r_err_q));

  // Idle only with nothing owed and nothing on the bus
  a_idle :
  assert property (@(posedge clk) !rst_n || !idle ||
      ((reads_open == '0) && !ar_valid && !r_valid_q && (owed == '0)));

  c_track_end :
  cover property (@(posedge clk) rst_n && track_beat && r_last && (track_len != '0));

  c_split :
  cover property (@(posedge clk) rst_n && (ar_charge[0] != '0) && (ar_charge[0] < owed[0]));

  c_full :
  cover property (@(posedge clk) rst_n && (reads_open == OPEN_W'(16)));

  // Induction helpers. They name the burst queue and request slots of
  // sn_dma_rd, so they must follow those names when the RTL changes.
  localparam int BEAT_ADDR_W = ADDR_W - 4;
  localparam int QUEUE_PTR_W = 4;
  localparam int SUM_W = BEAT_ADDR_W + 1;
  // Width of burst_t in sn_dma_rd, whose client field is on top
  localparam int ENTRY_W = CLIENT_W + 7 + BEAT_ADDR_W;

  // Entries are read at fixed indices, so their unused fields drop out
  logic [15:0][CLIENT_W-1:0] entry_client;

  for (genvar i = 0; i < 16; i++) begin : g_entry
    assign entry_client[i] = dut.u_bursts.mem[i][ENTRY_W-1-:CLIENT_W];
  end

  logic pop_pending;
  logic [QUEUE_PTR_W-1:0] head_ptr;
  logic [QUEUE_PTR_W-1:0] newest_ptr;
  logic [QUEUE_PTR_W-1:0] track_ptr;

  assign pop_pending = r_valid_q && r_last_q;
  assign head_ptr = dut.u_bursts.rd_ptr;
  assign newest_ptr = dut.u_bursts.wr_ptr - QUEUE_PTR_W'(1);
  assign track_ptr = head_ptr + QUEUE_PTR_W'(pop_pending) + QUEUE_PTR_W'(track_ahead);

  a_queue_count :
  assert property (@(posedge clk) !rst_n ||
      (SPAN_W'(dut.burst_count) ==
       (SPAN_W'(reads_open) + SPAN_W'(ar_valid) + SPAN_W'(pop_pending))));

  // The design's per-burst error flag trails ours by its input stage
  logic burst_err_seen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_err_seen_q <= 1'b0;
    end else begin
      burst_err_seen_q <= burst_err_seen;
    end
  end

  a_err_seen :
  assert property (@(posedge clk) !rst_n || (dut.burst_err_seen == burst_err_seen_q));

  a_queue_depth :
  assert property (@(posedge clk) !rst_n || (dut.burst_count <= 5'd16));

  a_queue_ptr :
  assert property (@(posedge clk) !rst_n ||
      (dut.u_bursts.wr_ptr == (head_ptr + QUEUE_PTR_W'(dut.burst_count))));

  a_ar_entry :
  assert property (@(posedge clk) !rst_n || !ar_valid || (entry_client[newest_ptr] == ar_client));

  a_track_entry :
  assert property (@(posedge clk) !rst_n || !track_valid ||
      ((entry_client[track_ptr] == track_client) &&
       (track_ahead < reads_open) && (track_count <= track_len) &&
       ((track_count == '0) || (track_ahead == '0)) && !dut.draining));

  a_ar_fresh :
  assert property (@(posedge clk) !rst_n || ((!ar_held || ar_valid) &&
      (!(ar_new || ar_live) || !dut.draining)));

  for (genvar c = 0; c < CLIENTS; c++) begin : g_slot
    a_slot :
    assert property (@(posedge clk) !rst_n || !dut.slot_valid[c] ||
        ((dut.slot_beats[c] != '0) && (dut.slot_addr[c][BEAT_ADDR_W-1-:CLIENT_W] == CLIENT_W'(c)) &&
         ((SUM_W'(dut.slot_addr[c][BEAT_ADDR_W-CLIENT_W-1:0]) + SUM_W'(dut.slot_beats[c])) <=
          SUM_W'(2 ** (LOW_BITS - 3)))));

    a_owed :
    assert property (@(posedge clk) !rst_n || (SUM_W'(owed[c]) ==
        ((dut.slot_valid[c] ? SUM_W'(dut.slot_beats[c]) : '0) + SUM_W'(ar_charge[c]))));
  end

endmodule
