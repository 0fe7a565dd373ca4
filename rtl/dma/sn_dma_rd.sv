// Read side of the DMA. Each client holds one request at a time, which we cut
// into bursts of at most 16 beats that stay inside a 4 KiB page, and a
// round-robin arbiter picks one burst per cycle. With HAS_RING the highest
// client carries the descriptor reads and its bursts go ahead of the others,
// and its response errors come out on ring_err. Every burst leaves a record in
// an in-order queue, so each returning beat is matched to its client and to its
// place in the request, and each error to the traffic source of the request.
// After a flush we keep taking R beats until that queue is empty and pass none
// of them on.
module sn_dma_rd
  import sn_pkg::*;
#(
    parameter int CLIENTS = 4,
    parameter int BUILT_WORDS = BEAT_W / 32,
    parameter bit HAS_RING = 1'b0,
    localparam int CLIENT_W = $clog2(CLIENTS)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Client requests
    input logic [CLIENTS-1:0] req_valid,
    output logic [CLIENTS-1:0] req_ready,
    input logic [CLIENTS-1:0][ADDR_W-1:0] req_addr,
    input logic [CLIENTS-1:0][DMA_WORDS_W-1:0] req_words,
    input src_e [CLIENTS-1:0] req_src,

    // AXI read address
    output logic ar_valid,
    input logic ar_ready,
    output logic [ADDR_W-1:0] ar_addr,
    output logic [7:0] ar_len,

    // AXI read data, always ready
    input logic r_valid,
    input logic [BEAT_W-1:0] r_data,
    input logic [1:0] r_resp,
    input logic r_last,

    // Beats towards the realigner
    output logic beat_valid,
    output logic [CLIENT_W-1:0] beat_client,
    output logic beat_first,
    output logic beat_last,
    output logic [1:0] beat_offset,
    output logic beat_extra,
    output logic [1:0] beat_tail,
    output logic [BEAT_W-1:0] beat_data,
    output logic beat_err,

    // Response errors of the job clients and of the ring client
    output logic err,
    output logic ring_err,
    output code_e err_code,
    output logic [ADDR_W-1:0] err_addr,
    output src_e err_src,

    output logic rd_beat,
    output logic idle
);

  localparam int BEAT_ADDR_W = ADDR_W - 4;
  localparam int BEAT_COUNT_W = DMA_WORDS_W - 1;
  localparam int WORD_SUM_W = DMA_WORDS_W + 1;
  localparam int LEN_W = 5;
  localparam int BURST_MAX = 16;
  localparam int OUTSTANDING_MAX = 16;
  localparam logic [BEAT_W-1:0] BUILT_BITS = BEAT_W'({(32 * BUILT_WORDS) {1'b1}});
  localparam logic [CLIENTS-1:0] RING_MASK = HAS_RING ? (CLIENTS'(1) << (CLIENTS - 1)) : '0;

  // The source sits on top, so the fields below keep their bit positions
  typedef struct packed {
    src_e src;
    logic [CLIENT_W-1:0] client;
    logic first;
    logic last;
    logic [1:0] offset;
    logic extra;
    logic [1:0] tail;
    logic [BEAT_ADDR_W-1:0] addr;
  } burst_t;

  // Request slots
  logic [CLIENTS-1:0] slot_valid;
  logic [CLIENTS-1:0] slot_first;
  logic [CLIENTS-1:0][BEAT_ADDR_W-1:0] slot_addr;
  logic [CLIENTS-1:0][BEAT_COUNT_W-1:0] slot_beats;
  logic [CLIENTS-1:0][1:0] slot_offset;
  logic [CLIENTS-1:0] slot_extra;
  logic [CLIENTS-1:0][1:0] slot_tail;
  src_e [CLIENTS-1:0] slot_src;

  logic [CLIENTS-1:0][LEN_W-1:0] slot_cap;
  logic [CLIENTS-1:0][LEN_W-1:0] slot_len;
  logic [CLIENTS-1:0] slot_done;
  logic [CLIENTS-1:0] req_take;

  // Arbitration and issue
  logic draining;
  logic can_issue;
  logic issue;
  logic [CLIENTS-1:0] grant;
  logic [CLIENT_W-1:0] grant_index;
  burst_t grant_burst;
  logic [LEN_W-1:0] grant_len;

  logic ar_valid_q;
  logic [BEAT_ADDR_W-1:0] ar_addr_q;
  logic [3:0] ar_len_q;

  // Burst records
  logic burst_push_ready;
  logic burst_head_valid;
  burst_t burst_head;
  logic burst_pop;
  logic [$clog2(OUTSTANDING_MAX+1)-1:0] burst_count;

  // R stage
  logic r_valid_q;
  logic [BEAT_W-1:0] r_data_q;
  logic [1:0] r_resp_q;
  logic r_last_q;
  logic r_started;

  logic err_q;
  logic err_ring_q;
  code_e err_code_q;
  logic [ADDR_W-1:0] err_addr_q;
  src_e err_src_q;

  // Request intake
  for (genvar c = 0; c < CLIENTS; c++) begin : g_slot
    logic [1:0] offset;
    logic [1:0] tail;
    logic [WORD_SUM_W-1:0] word_sum;
    logic [LEN_W-1:0] page_left;

    assign offset = req_addr[c][3:2];
    assign tail = req_words[c][1:0] - 2'd1;
    assign word_sum = WORD_SUM_W'(req_words[c]) + WORD_SUM_W'(offset) + WORD_SUM_W'(3);
    assign req_ready[c] = !slot_valid[c] && !draining;
    assign req_take[c] = req_valid[c] && req_ready[c] && !flush;

    // Burst length, capped by the 4 KiB page
    assign page_left = LEN_W'(BURST_MAX) - LEN_W'(slot_addr[c][3:0]);
    assign slot_cap[c] = (slot_addr[c][7:4] == 4'hf) ? page_left : LEN_W'(BURST_MAX);
    assign slot_len[c] = (slot_beats[c] < BEAT_COUNT_W'(slot_cap[c])) ? LEN_W'(slot_beats[c])
                                                                      : slot_cap[c];
    assign slot_done[c] = (slot_beats[c] <= BEAT_COUNT_W'(slot_cap[c]));

    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        slot_valid[c] <= 1'b0;
      end else if (req_take[c]) begin
        slot_valid[c] <= 1'b1;
      end else if (issue && grant[c] && slot_done[c]) begin
        slot_valid[c] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (req_take[c]) begin
        slot_first[c]  <= 1'b1;
        slot_addr[c]   <= req_addr[c][ADDR_W-1:4];
        slot_beats[c]  <= BEAT_COUNT_W'(word_sum >> 2);
        slot_offset[c] <= offset;
        slot_tail[c]   <= tail;
        slot_extra[c]  <= (offset != 2'd0) && ({1'b0, offset} + {1'b0, tail} <= 3'd3);
        slot_src[c]    <= req_src[c];
      end else if (issue && grant[c]) begin
        slot_first[c] <= 1'b0;
        slot_addr[c]  <= slot_addr[c] + BEAT_ADDR_W'(slot_len[c]);
        slot_beats[c] <= slot_beats[c] - BEAT_COUNT_W'(slot_len[c]);
      end
    end
  end

  // Burst arbitration
  assign can_issue = !draining && !flush && burst_push_ready && (!ar_valid_q || ar_ready);
  assign issue = can_issue && (slot_valid != '0);

  sn_dma_arb #(
      .N(CLIENTS),
      .URGENT(RING_MASK)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(slot_valid),
      .advance(issue),
      .grant(grant)
  );

  always_comb begin
    grant_index = '0;
    for (int c = 0; c < CLIENTS; c++) begin
      if (grant[c]) begin
        grant_index = CLIENT_W'(c);
      end
    end
  end

  assign grant_len = slot_len[grant_index];
  assign grant_burst = '{
          src: slot_src[grant_index],
          client: grant_index,
          first: slot_first[grant_index],
          last: slot_done[grant_index],
          offset: slot_offset[grant_index],
          extra: slot_extra[grant_index],
          tail: slot_tail[grant_index],
          addr: slot_addr[grant_index]
      };

  // Address channel
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (issue) begin
      ar_valid_q <= 1'b1;
    end else if (ar_ready) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      ar_addr_q <= grant_burst.addr;
      ar_len_q  <= 4'(grant_len - LEN_W'(1));
    end
  end

  assign ar_valid = ar_valid_q;
  assign ar_addr  = {ar_addr_q, 4'h0};
  assign ar_len   = {4'h0, ar_len_q};

  // Records are pushed when the burst is chosen, so the queue also bounds the
  // number of bursts in flight.
  sn_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(OUTSTANDING_MAX)
  ) u_bursts (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(issue),
      .in_ready(burst_push_ready),
      .in_data(grant_burst),
      .out_valid(burst_head_valid),
      .out_ready(burst_pop),
      .out_data(burst_head),
      .count(burst_count)
  );

  // Read data stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      r_started <= 1'b0;
    end else begin
      r_valid_q <= r_valid;
      if (r_valid_q) begin
        r_started <= !r_last_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid) begin
      r_data_q <= r_data & BUILT_BITS;
      r_resp_q <= r_resp;
      r_last_q <= r_last;
    end
  end

  assign burst_pop = r_valid_q && r_last_q;

  assign beat_valid = r_valid_q && !draining;
  assign beat_client = burst_head.client;
  assign beat_first = burst_head.first && !r_started;
  assign beat_last = burst_head.last && r_last_q;
  assign beat_offset = burst_head.offset;
  assign beat_extra = burst_head.extra;
  assign beat_tail = burst_head.tail;
  assign beat_data = r_data_q;
  assign beat_err = r_resp_q[1];
  assign rd_beat = r_valid_q;

  // Response errors, the first of each burst
  logic burst_err_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_q <= 1'b0;
      burst_err_seen <= 1'b0;
    end else begin
      err_q <= r_valid_q && r_resp_q[1] && !burst_err_seen;
      if (r_valid_q) begin
        burst_err_seen <= !r_last_q && (burst_err_seen || r_resp_q[1]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid_q) begin
      err_code_q <= r_resp_q[0] ? CODE_AXI_DECERR : CODE_AXI_SLVERR;
      err_addr_q <= {burst_head.addr, 4'h0};
      err_src_q  <= burst_head.src;
      err_ring_q <= HAS_RING && (burst_head.client == CLIENT_W'(CLIENTS - 1));
    end
  end

  assign err = err_q && !err_ring_q;
  assign ring_err = err_q && err_ring_q;
  assign err_code = err_code_q;
  assign err_addr = err_addr_q;
  assign err_src = err_src_q;

  // Flush drain
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      draining <= 1'b0;
    end else if (flush) begin
      draining <= 1'b1;
    end else if (!burst_head_valid && !r_valid_q) begin
      draining <= 1'b0;
    end
  end

  assign idle = (slot_valid == '0) && (burst_count == '0) && !r_valid_q && !err_q && !draining;

endmodule
