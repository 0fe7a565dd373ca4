// Write side of the DMA. One client request is served at a time, and its beats
// are collected into a 32-beat ring buffer in bursts of at most 16 beats that
// stay inside a 4 KiB page. A burst goes to the AW queue once all of its beats
// are in the buffer, and its W beats are read out only after its AW handshake,
// so W never waits on a client. A flush drops the request, the queued bursts
// and their data, and drains every burst whose address has been presented.
// Bursts of token and row requests carry their kind to the response stage,
// which reports each of their responses, and every burst carries the traffic
// source of its request for the error and response reports. With HAS_RING the
// highest client writes single status beats, which bypass the collector
// through a one-beat holding register and go ahead of the queued bursts on
// AW, so a slow job client in the middle of a burst never holds them up.
module sn_dma_wr
  import sn_pkg::*;
#(
    parameter int CLIENTS = 3,
    parameter int BUILT_WORDS = BEAT_W / 32,
    parameter bit HAS_RING = 1'b0,
    localparam int CLIENT_W = $clog2(CLIENTS)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Client requests and data
    input logic [CLIENTS-1:0] req_valid,
    output logic [CLIENTS-1:0] req_ready,
    input logic [CLIENTS-1:0][ADDR_W-1:0] req_addr,
    input logic [CLIENTS-1:0][DMA_BEATS_W-1:0] req_beats,
    input src_e [CLIENTS-1:0] req_src,
    input logic [CLIENTS-1:0] data_valid,
    output logic [CLIENTS-1:0] data_ready,
    input logic [CLIENTS-1:0][BEAT_W-1:0] data,
    input logic [CLIENTS-1:0][BEAT_BYTES-1:0] strb,
    input logic [CLIENTS-1:0] req_token,
    input logic [CLIENTS-1:0] req_row,

    // AXI write address
    output logic aw_valid,
    input logic aw_ready,
    output logic [ADDR_W-1:0] aw_addr,
    output logic [7:0] aw_len,

    // AXI write data
    output logic w_valid,
    input logic w_ready,
    output logic [BEAT_W-1:0] w_data,
    output logic [BEAT_BYTES-1:0] w_strb,
    output logic w_last,

    // AXI write response, always ready
    input logic b_valid,
    input logic [1:0] b_resp,

    // Response errors of the job clients and of the ring client
    output logic err,
    output logic ring_err,
    output code_e err_code,
    output logic [ADDR_W-1:0] err_addr,
    output src_e err_src,

    // Responses to token, row and ring bursts
    output logic resp_token,
    output logic resp_row,
    output logic resp_ring,
    output logic resp_last,
    output logic resp_ok,
    output src_e resp_src,

    output logic wr_beat,
    output logic idle
);

  localparam int BEAT_ADDR_W = ADDR_W - 4;
  localparam int LEN_W = 5;
  localparam int BURST_MAX = 16;
  localparam int BUFFER_DEPTH = 32;
  localparam int BUFFER_AW = $clog2(BUFFER_DEPTH);
  localparam int PTR_W = BUFFER_AW + 1;
  localparam int QUEUE_DEPTH = 4;
  localparam int OUTSTANDING_MAX = 16;
  localparam int WOUT_DEPTH = 4;
  localparam int WOUT_CW = $clog2(WOUT_DEPTH + 1);
  localparam logic [BEAT_W-1:0] BUILT_BITS = BEAT_W'({(32 * BUILT_WORDS) {1'b1}});
  localparam logic [BEAT_BYTES-1:0] BUILT_STRB = BEAT_BYTES'({(4 * BUILT_WORDS) {1'b1}});
  localparam int RING = CLIENTS - 1;
  localparam logic [CLIENTS-1:0] RING_MASK = HAS_RING ? (CLIENTS'(1) << RING) : '0;

  typedef struct packed {
    logic token;
    logic row;
    logic last;
  } tag_t;

  // Sources sit on top, so the fields below keep their bit positions
  typedef struct packed {
    src_e src;
    logic [BEAT_ADDR_W-1:0] addr;
    logic [3:0] len;
    tag_t tag;
  } burst_t;

  typedef struct packed {
    src_e src;
    logic ring;
    logic [BEAT_ADDR_W-1:0] addr;
    tag_t tag;
  } resp_t;

  typedef struct packed {
    logic ring;
    logic [3:0] len;
  } wlen_t;

  typedef enum logic [1:0] {
    RING_IDLE,
    RING_DATA,
    RING_LOADED,
    RING_ISSUED
  } ring_state_e;

  typedef struct packed {
    logic [BEAT_W-1:0] data;
    logic [BEAT_BYTES-1:0] strb;
    logic last;
  } wbeat_t;

  logic draining;

  // Collector state
  logic req_active;
  logic [CLIENT_W-1:0] req_client;
  logic req_token_q;
  logic req_row_q;
  src_e req_src_q;
  logic [BEAT_ADDR_W-1:0] cur_addr;
  logic [DMA_BEATS_W-1:0] cur_rem;
  logic [LEN_W-1:0] cur_count;
  logic [LEN_W-1:0] cur_cap;
  logic [LEN_W-1:0] cur_len;
  logic collect_open;
  logic beat_take;
  logic burst_done;
  logic [CLIENTS-1:0] req_grant;
  logic [CLIENTS-1:0] req_seen;
  logic [CLIENTS-1:0] job_ready;
  logic req_accept;
  logic [CLIENT_W-1:0] accept_index;

  // Ring beat
  ring_state_e ring_state;
  logic ring_busy;
  logic ring_ready;
  logic ring_accept;
  logic ring_waiting;
  logic ring_take;
  logic ring_loaded;
  logic ring_load;
  logic [BEAT_ADDR_W-1:0] ring_addr;
  logic [BEAT_W-1:0] ring_data;
  logic [BEAT_BYTES-1:0] ring_strb;

  // Buffer pointers, one wrap bit above the index
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic [PTR_W-1:0] commit_ptr;
  logic buffer_space;

  // Queues
  logic queue_ready;
  logic queue_valid;
  logic [$clog2(QUEUE_DEPTH+1)-1:0] queue_count;
  burst_t queue_in;
  burst_t queue_head;
  logic aw_load;
  logic aw_free;

  logic aw_valid_q;
  logic [BEAT_ADDR_W-1:0] aw_addr_q;
  logic [3:0] aw_len_q;
  logic aw_ring_q;

  logic resp_ready;
  logic resp_valid;
  resp_t resp_in;
  resp_t resp_head;
  logic head_ring;
  logic [$clog2(OUTSTANDING_MAX+1)-1:0] resp_count;

  logic wlen_ready;
  logic wlen_valid;
  wlen_t wlen_out;
  logic [3:0] wlen_head;
  logic wlen_ring;
  logic [$clog2(OUTSTANDING_MAX+1)-1:0] wlen_count;

  // W read-out
  logic [3:0] wbeat_index;
  logic read_issue;
  logic read_ram;
  logic read_last;
  logic read_pending;
  logic read_pending_last;
  logic read_pending_ring;
  logic [BEAT_W-1:0] ram_data;
  logic [BEAT_BYTES-1:0] ram_strb;
  wbeat_t wout_in;
  wbeat_t wout_head;
  logic wout_ready;
  logic [WOUT_CW-1:0] wout_count;
  logic [WOUT_CW:0] wout_used;

  logic err_q;
  logic ring_err_q;
  code_e err_code_q;
  logic [ADDR_W-1:0] err_addr_q;
  src_e err_src_q;
  logic report_q;
  logic ring_report_q;
  tag_t report_tag_q;
  logic report_ok_q;
  src_e report_src_q;
  logic wr_beat_q;

  // Request arbitration
  // The arbiter works on the requests of the previous cycle, so no client's
  // ready depends on another client's valid in the same cycle. A client holds
  // its request until it is taken, so a request that was seen is still there.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_seen <= '0;
    end else begin
      req_seen <= req_valid;
    end
  end

  sn_dma_arb #(
      .N(CLIENTS)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(req_seen & ~RING_MASK),
      .advance(req_accept),
      .grant(req_grant)
  );

  // The readies leave flush out so that no client ready waits on sn_cmd in
  // the same cycle. A request or beat offered in the flush cycle still sees
  // ready but is dropped here, and its client is flushed in that cycle too.
  assign job_ready  = (!req_active && !draining) ? req_grant : '0;
  assign req_ready  = job_ready | (ring_ready ? RING_MASK : '0);
  assign req_accept = ((req_valid & job_ready) != '0) && !flush;

  always_comb begin
    accept_index = '0;
    for (int c = 0; c < CLIENTS; c++) begin
      if (req_grant[c]) begin
        accept_index = CLIENT_W'(c);
      end
    end
  end

  // Burst length, capped by the 4 KiB page
  assign cur_cap = (cur_addr[7:4] == 4'hf) ? (LEN_W'(BURST_MAX) - LEN_W'(cur_addr[3:0]))
                                          : LEN_W'(BURST_MAX);
  assign cur_len = (cur_rem < DMA_BEATS_W'(cur_cap)) ? LEN_W'(cur_rem) : cur_cap;

  // Beat collection
  assign buffer_space = (write_ptr - read_ptr) != PTR_W'(BUFFER_DEPTH);
  assign collect_open = req_active && !draining && buffer_space && queue_ready;

  for (genvar c = 0; c < CLIENTS; c++) begin : g_ready
    assign data_ready[c] = (collect_open && (req_client == CLIENT_W'(c))) ||
        (RING_MASK[c] && ring_waiting);
  end

  assign beat_take  = collect_open && data_valid[req_client] && !flush;
  assign burst_done = beat_take && (cur_count + LEN_W'(1) == cur_len);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      req_active <= 1'b0;
    end else if (req_accept) begin
      req_active <= 1'b1;
    end else if (burst_done && (cur_rem == DMA_BEATS_W'(cur_len))) begin
      req_active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (req_accept) begin
      req_client <= accept_index;
      req_token_q <= req_token[accept_index];
      req_row_q <= req_row[accept_index];
      req_src_q <= req_src[accept_index];
      cur_addr <= req_addr[accept_index][ADDR_W-1:4];
      cur_rem <= req_beats[accept_index];
      cur_count <= '0;
    end else if (burst_done) begin
      cur_addr  <= cur_addr + BEAT_ADDR_W'(cur_len);
      cur_rem   <= cur_rem - DMA_BEATS_W'(cur_len);
      cur_count <= '0;
    end else if (beat_take) begin
      cur_count <= cur_count + LEN_W'(1);
    end
  end

  // Ring beat. Like a job request it is taken one cycle after it is seen, so
  // 1.0 status writes keep their timing. Its single beat is held here until
  // the read-out passes it to W.
  assign ring_busy = HAS_RING && (ring_state != RING_IDLE);
  assign ring_ready = HAS_RING && !ring_busy && !draining && req_seen[RING];
  assign ring_accept = ring_ready && req_valid[RING] && !flush;
  assign ring_waiting = HAS_RING && (ring_state == RING_DATA);
  assign ring_take = ring_waiting && data_valid[RING] && !flush;
  assign ring_loaded = HAS_RING && (ring_state == RING_LOADED);

  // An issued ring burst is past AW and drains like any other, so only the
  // earlier states are dropped by a flush
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_state <= RING_IDLE;
    end else if (flush && (ring_state != RING_ISSUED)) begin
      ring_state <= RING_IDLE;
    end else begin
      case (ring_state)
        RING_IDLE: if (ring_accept) ring_state <= RING_DATA;
        RING_DATA: if (ring_take) ring_state <= RING_LOADED;
        RING_LOADED: if (ring_load) ring_state <= RING_ISSUED;
        default: if (read_issue && wlen_ring) ring_state <= RING_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (ring_accept) begin
      ring_addr <= req_addr[RING][ADDR_W-1:4];
    end
    if (ring_take) begin
      ring_data <= data[RING] & BUILT_BITS;
      ring_strb <= strb[RING] & BUILT_STRB;
    end
  end

  // Data buffer
  sn_ram_tp #(
      .WIDTH(BEAT_W),
      .DEPTH(BUFFER_DEPTH)
  ) u_data_ram (
      .clk(clk),
      .re(read_ram),
      .raddr(read_ptr[BUFFER_AW-1:0]),
      .rdata(ram_data),
      .we(beat_take),
      .waddr(write_ptr[BUFFER_AW-1:0]),
      .wdata(data[req_client] & BUILT_BITS)
  );

  sn_ram_tp #(
      .WIDTH(BEAT_BYTES),
      .DEPTH(BUFFER_DEPTH)
  ) u_strb_ram (
      .clk(clk),
      .re(read_ram),
      .raddr(read_ptr[BUFFER_AW-1:0]),
      .rdata(ram_strb),
      .we(beat_take),
      .waddr(write_ptr[BUFFER_AW-1:0]),
      .wdata(strb[req_client] & BUILT_STRB)
  );

  // Data whose burst has not reached the AW stage is dropped on a flush
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr  <= '0;
      read_ptr   <= '0;
      commit_ptr <= '0;
    end else begin
      if (flush) begin
        write_ptr <= commit_ptr;
      end else if (beat_take) begin
        write_ptr <= write_ptr + PTR_W'(1);
      end
      if (read_ram) begin
        read_ptr <= read_ptr + PTR_W'(1);
      end
      if (aw_load) begin
        commit_ptr <= commit_ptr + PTR_W'({1'b0, queue_head.len} + 5'd1);
      end
    end
  end

  // Collected bursts
  assign queue_in = '{
          src: req_src_q,
          addr: cur_addr,
          len: 4'(cur_len - LEN_W'(1)),
          tag: '{token: req_token_q, row: req_row_q, last: cur_rem == DMA_BEATS_W'(cur_len)}
      };

  sn_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(burst_done),
      .in_ready(queue_ready),
      .in_data(queue_in),
      .out_valid(queue_valid),
      .out_ready(aw_load),
      .out_data(queue_head),
      .count(queue_count)
  );

  // Address channel, a held ring beat first
  assign aw_free   = !flush && resp_ready && wlen_ready && (!aw_valid_q || aw_ready);
  assign ring_load = ring_loaded && aw_free;
  assign aw_load   = queue_valid && aw_free && !ring_loaded;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
    end else if (aw_load || ring_load) begin
      aw_valid_q <= 1'b1;
    end else if (aw_ready) begin
      aw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ring_load) begin
      aw_addr_q <= ring_addr;
      aw_len_q  <= 4'd0;
      aw_ring_q <= 1'b1;
    end else if (aw_load) begin
      aw_addr_q <= queue_head.addr;
      aw_len_q  <= queue_head.len;
      aw_ring_q <= 1'b0;
    end
  end

  assign aw_valid = aw_valid_q;
  assign aw_addr  = {aw_addr_q, 4'h0};
  assign aw_len   = {4'h0, aw_len_q};

  // Bursts awaiting B, entered at the AW stage to bound what is in flight
  always_comb begin
    if (ring_load) begin
      resp_in = '{src: SRC_SHARED, ring: 1'b1, addr: ring_addr, tag: '0};
    end else begin
      resp_in = '{src: queue_head.src, ring: 1'b0, addr: queue_head.addr, tag: queue_head.tag};
    end
  end

  sn_fifo #(
      .WIDTH($bits(resp_t)),
      .DEPTH(OUTSTANDING_MAX)
  ) u_resp (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(aw_load || ring_load),
      .in_ready(resp_ready),
      .in_data(resp_in),
      .out_valid(resp_valid),
      .out_ready(b_valid),
      .out_data(resp_head),
      .count(resp_count)
  );

  // Burst lengths released to W by the AW handshake
  sn_fifo #(
      .WIDTH($bits(wlen_t)),
      .DEPTH(OUTSTANDING_MAX)
  ) u_wlen (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(aw_valid_q && aw_ready),
      .in_ready(wlen_ready),
      .in_data({aw_ring_q, aw_len_q}),
      .out_valid(wlen_valid),
      .out_ready(read_issue && read_last),
      .out_data(wlen_out),
      .count(wlen_count)
  );

  assign wlen_head  = wlen_out.len;
  assign wlen_ring  = HAS_RING && wlen_out.ring;

  // W read-out, one buffer read per cycle while the output FIFO has room
  assign wout_used  = (WOUT_CW + 1)'(wout_count) + (WOUT_CW + 1)'(read_pending);
  assign read_issue = wlen_valid && wout_ready && (wout_used < (WOUT_CW + 1)'(WOUT_DEPTH));
  assign read_ram   = read_issue && !wlen_ring;
  assign read_last  = (wbeat_index == wlen_head);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wbeat_index  <= '0;
      read_pending <= 1'b0;
    end else begin
      read_pending <= read_issue;
      if (read_issue) begin
        wbeat_index <= read_last ? 4'd0 : wbeat_index + 4'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_issue) begin
      read_pending_last <= read_last;
      read_pending_ring <= wlen_ring;
    end
  end

  assign wout_in = '{
          data: read_pending_ring ? ring_data : ram_data,
          strb: read_pending_ring ? ring_strb : ram_strb,
          last: read_pending_last
      };

  sn_fifo #(
      .WIDTH($bits(wbeat_t)),
      .DEPTH(WOUT_DEPTH)
  ) u_wout (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(read_pending),
      .in_ready(wout_ready),
      .in_data(wout_in),
      .out_valid(w_valid),
      .out_ready(w_ready),
      .out_data(wout_head),
      .count(wout_count)
  );

  assign w_data = wout_head.data;
  assign w_strb = wout_head.strb;
  assign w_last = w_valid && wout_head.last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_beat_q <= 1'b0;
    end else begin
      wr_beat_q <= w_valid && w_ready;
    end
  end

  assign wr_beat   = wr_beat_q;

  assign head_ring = HAS_RING && resp_head.ring;

  // Response errors
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_q <= 1'b0;
      ring_err_q <= 1'b0;
    end else begin
      err_q <= b_valid && b_resp[1] && !head_ring;
      ring_err_q <= b_valid && b_resp[1] && head_ring;
    end
  end

  always_ff @(posedge clk) begin
    if (b_valid) begin
      err_code_q <= b_resp[0] ? CODE_AXI_DECERR : CODE_AXI_SLVERR;
      err_addr_q <= {resp_head.addr, 4'h0};
      err_src_q  <= resp_head.src;
    end
  end

  assign err = err_q;
  assign ring_err = ring_err_q;
  assign err_code = err_code_q;
  assign err_addr = err_addr_q;
  assign err_src = err_src_q;

  // Response reports, in step with the error report
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_q <= 1'b0;
      ring_report_q <= 1'b0;
    end else begin
      report_q <= b_valid && (resp_head.tag.token || resp_head.tag.row);
      ring_report_q <= b_valid && head_ring;
    end
  end

  always_ff @(posedge clk) begin
    if (b_valid) begin
      report_tag_q <= resp_head.tag;
      report_ok_q  <= !b_resp[1];
      report_src_q <= resp_head.src;
    end
  end

  assign resp_token = report_q && report_tag_q.token;
  assign resp_row = report_q && report_tag_q.row;
  assign resp_ring = ring_report_q;
  assign resp_last = report_q && report_tag_q.last;
  assign resp_ok = report_ok_q;
  assign resp_src = report_src_q;

  // Flush drain
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      draining <= 1'b0;
    end else if (flush) begin
      draining <= 1'b1;
    end else if (!resp_valid && (wlen_count == '0) && (write_ptr == read_ptr) &&
                 !read_pending && (wout_count == '0)) begin
      draining <= 1'b0;
    end
  end

  assign idle = !req_active && !draining && (queue_count == '0) && (resp_count == '0) &&
      (write_ptr == read_ptr) && !read_pending && (wout_count == '0) && !err_q && !report_q &&
      !ring_busy && !ring_err_q && !ring_report_q;

endmodule
