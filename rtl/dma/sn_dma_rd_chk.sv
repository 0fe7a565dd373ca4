// Assertions for sn_dma_rd
module sn_dma_rd_chk #(
    parameter int CLIENTS = 4,
    parameter bit HAS_RING = 1'b0,
    localparam int COUNT_W = 5,
    localparam int CLIENT_W = $clog2(CLIENTS),
    localparam int ADDR_W = sn_pkg::ADDR_W,
    localparam int DMA_WORDS_W = sn_pkg::DMA_WORDS_W
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic issue,
    input logic [CLIENTS-1:0] grant,
    input logic [CLIENTS-1:0] slot_valid,
    input logic [CLIENTS-1:0] slot_done,
    input logic [CLIENTS-1:0][4:0] slot_cap,
    input logic r_valid_q,
    input logic burst_head_valid,
    input logic [COUNT_W-1:0] burst_count,
    input logic draining,

    input logic [CLIENTS-1:0] req_valid,
    input logic [CLIENTS-1:0] req_ready,
    input logic [CLIENTS-1:0][ADDR_W-1:0] req_addr,
    input logic [CLIENTS-1:0][DMA_WORDS_W-1:0] req_words,
    input sn_pkg::src_e [CLIENTS-1:0] req_src,
    input logic [CLIENT_W-1:0] grant_index,
    input logic [4:0] grant_len,
    input logic ar_valid,
    input logic ar_ready,
    input logic [7:0] ar_len,
    input logic r_valid,
    input logic [1:0] r_resp,
    input logic r_last,
    input logic beat_valid,
    input logic [CLIENT_W-1:0] beat_client,
    input logic beat_last,
    input logic err,
    input logic ring_err,
    input sn_pkg::src_e err_src,
    input logic idle
);

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> ($onehot(
      grant
  ) && ((grant & slot_valid) != '0)));

  a_beat_has_burst :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid_q |-> burst_head_valid);

  a_no_issue_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n) (flush || draining) |-> !issue);

  // A request offered in the flush cycle sees ready but holds no slot
  a_flush_drops :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> (slot_valid == '0));

  a_bursts_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) burst_count <= COUNT_W'(16));

  // Source of each client's request, kept from its handshake
  sn_pkg::src_e [CLIENTS-1:0] request_src;

  for (genvar c = 0; c < CLIENTS; c++) begin : g_request_src
    always_ff @(posedge clk) begin
      if (req_valid[c] && req_ready[c] && !flush) begin
        request_src[c] <= req_src[c];
      end
    end
  end

  // Bursts in AR order with their client, source and length
  localparam int QUEUE_DEPTH = 32;
  localparam int QUEUE_AW = $clog2(QUEUE_DEPTH);
  localparam int OPEN_W = 7;
  localparam int OWED_W = DMA_WORDS_W + 1;

  logic [CLIENT_W-1:0] issued_client[QUEUE_DEPTH];
  sn_pkg::src_e issued_src[QUEUE_DEPTH];
  logic [3:0] taken_len[QUEUE_DEPTH];
  logic [QUEUE_AW-1:0] issue_ptr;
  logic [QUEUE_AW-1:0] take_ptr;
  logic [QUEUE_AW-1:0] answer_ptr;
  logic [OPEN_W-1:0] reads_open;
  logic [3:0] beat_index;
  logic ar_take;

  assign ar_take = ar_valid && ar_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_ptr  <= '0;
      take_ptr   <= '0;
      answer_ptr <= '0;
      reads_open <= '0;
      beat_index <= '0;
    end else begin
      if (issue) begin
        issued_client[issue_ptr] <= grant_index;
        issued_src[issue_ptr] <= request_src[grant_index];
        issue_ptr <= issue_ptr + QUEUE_AW'(1);
      end
      if (ar_take) begin
        taken_len[take_ptr] <= ar_len[3:0];
        take_ptr <= take_ptr + QUEUE_AW'(1);
      end
      if (r_valid) begin
        beat_index <= r_last ? 4'd0 : beat_index + 4'd1;
        if (r_last) begin
          answer_ptr <= answer_ptr + QUEUE_AW'(1);
        end
      end
      reads_open <= reads_open + OPEN_W'(ar_take) - OPEN_W'(r_valid && r_last);
    end
  end

  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      (reads_open + OPEN_W'(ar_valid)) <= OPEN_W'(16));

  // Every R beat belongs to an open burst, which ends with RLAST after LEN+1
  // beats. This checks the slave as much as the engine.
  a_r_open :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid |-> (reads_open != '0));

  a_r_length :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid |->
      (r_last == (beat_index == taken_len[answer_ptr])));

  // Each beat reaches the client of the burst it answers
  logic [CLIENT_W-1:0] answer_client;
  sn_pkg::src_e answer_src;
  logic answer_last;

  always_ff @(posedge clk) begin
    if (r_valid) begin
      answer_client <= issued_client[answer_ptr];
      answer_src    <= issued_src[answer_ptr];
      answer_last   <= r_last;
    end
  end

  a_route :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> ($past(
      r_valid
  ) && (beat_client == answer_client)));

  a_last_on_rlast :
  assert property (@(posedge clk) disable iff (!rst_n) (beat_valid && beat_last) |-> answer_last);

  // The first error beat of each burst reaches the fault path, later ones not
  logic burst_err_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_err_seen <= 1'b0;
    end else if (r_valid) begin
      burst_err_seen <= !r_last && (burst_err_seen || r_resp[1]);
    end
  end

  // Both past edges must be out of reset, because after a reset of one edge
  // the two-cycle $past still reads a beat from before it
  a_err_once :
  assert property (@(posedge clk) disable iff (!rst_n) ($past(
      rst_n
  ) && $past(
      rst_n, 2
  )) |-> ((err || ring_err) == $past(
      r_valid && r_resp[1] && !burst_err_seen, 2
  )));

  // An error belongs to the ring exactly when its burst does
  logic answer_ring;

  assign answer_ring = HAS_RING && (answer_client == CLIENT_W'(CLIENTS - 1));

  a_err_kind :
  assert property (@(posedge clk) disable iff (!rst_n) (err || ring_err) |->
      (!(err && ring_err) && (ring_err == $past(
      answer_ring
  ))));

  // Every error names the source of the request its burst came from
  a_err_src :
  assert property (@(posedge clk) disable iff (!rst_n) (err || ring_err) |-> (err_src == $past(
      answer_src
  )));

  // Ring bursts go first, so a ring slot never waits behind a job grant
  if (HAS_RING) begin : g_ring
    a_ring_first :
    assert property (@(posedge clk) disable iff (!rst_n) (issue && slot_valid[CLIENTS-1]) |->
        grant[CLIENTS-1]);
  end

  // Bus beats owed to each client, so no burst outruns the room it asked for
  logic [CLIENTS-1:0][OWED_W-1:0] owed;

  for (genvar c = 0; c < CLIENTS; c++) begin : g_owed
    logic [OWED_W-1:0] asked;
    logic [OWED_W-1:0] granted;

    assign asked = (req_valid[c] && req_ready[c]) ?
        ((OWED_W'(req_words[c]) + OWED_W'(req_addr[c][3:2]) + OWED_W'(3)) >> 2) : '0;
    assign granted = (issue && (grant_index == CLIENT_W'(c))) ? OWED_W'(grant_len) : '0;

    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        owed[c] <= '0;
      end else begin
        owed[c] <= owed[c] + asked - granted;
      end
    end

    a_credit :
    assert property (@(posedge clk) disable iff (!rst_n) granted <= owed[c]);

    a_credit_spent :
    assert property (@(posedge clk) disable iff (!rst_n) req_ready[c] |-> (owed[c] == '0));
  end

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) idle |->
      ((reads_open == '0) && !ar_valid && (owed == '0)));

  // A request cut at a 4 KiB page with more beats to follow
  logic [CLIENTS-1:0] page_cut;

  for (genvar c = 0; c < CLIENTS; c++) begin : g_cut
    assign page_cut[c] = (slot_cap[c] != 5'd16) && !slot_done[c];
  end

  c_page_split :
  cover property (@(posedge clk) disable iff (!rst_n || flush) issue && ((grant & page_cut) != '0));

endmodule

bind sn_dma_rd sn_dma_rd_chk #(
    .CLIENTS (CLIENTS),
    .HAS_RING(HAS_RING)
) u_sn_dma_rd_chk (.*);
