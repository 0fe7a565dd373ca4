// Unit testbench for sn_dma with a randomized AXI4 memory model
module tb_dma;
  import sn_pkg::*;

  localparam int MEM_BEATS = 20480;
  localparam int RD_BYTES = 65536;
  localparam int WR_BASE_BEAT = 4096;
  localparam int WR_REGION_BEATS = 4096;
  localparam int RD_CLIENTS = 4;
  localparam int WR_CLIENTS = 3;
  localparam longint CYCLE_LIMIT = 64'd4_000_000;
  localparam int PHASE_LIMIT = 400_000;

  // Ring slots of 64 bytes. Status blocks are written in one region and
  // descriptors read from another, so the expected descriptor never changes.
  localparam int RING_WR_BEAT = 16384;
  localparam int RING_RD_BEAT = 18432;
  localparam int RING_SLOTS = 512;
  localparam int DESCRIPTOR_WORDS = 12;
  localparam int RD_RING = RD_CLIENTS;

  // Request to completion of a ring transfer under full job traffic. A ring
  // burst waits for at most one free entry in the 16-burst read queue and then
  // for the 16 x 16 beats ahead of it, behind 150 cycles of memory latency,
  // and a status write has less ahead of it. The rest is pipeline slack.
  localparam int RING_WAIT_LIMIT = 16 + 16 * 16 + 150 + 28;

  // Job read clients see the read region through their own alias, (c + 1) at
  // bit 24, so every AR burst names its client. Ring reads use alias 0.
  localparam int ALIAS_SHIFT = 24;
  localparam int unsigned ALIAS_MASK = (1 << ALIAS_SHIFT) - 1;

  typedef struct {
    int unsigned addr;
    int unsigned beat;
    int len;
    longint due;
    logic [1:0] resp;
    src_e src;
  } burst_t;

  typedef struct packed {
    logic [127:0] data;
    logic last;
    logic err;
  } expect_t;

  // An error report due in a given cycle. A ring write error may come one
  // cycle late when a ring read error takes that cycle.
  typedef struct {
    code_e code;
    logic [31:0] addr;
    longint due;
    bit write;
    src_e src;
  } err_event_t;

  typedef struct {
    longint due;
    bit ok;
  } ring_resp_t;

  typedef struct {
    int unsigned lo;
    int unsigned hi;
    logic [1:0]  resp;
  } err_window_t;

  // Open write requests per client, in beats, and the response report that
  // each burst of a token or row request must produce
  typedef struct {
    int unsigned next;
    int unsigned stop;
    bit token;
    bit row;
    bit flushed;
    src_e src;
  } wr_open_t;

  // Open read requests per client, in bus beats of the full address
  typedef struct {
    int unsigned next;
    int unsigned stop;
    src_e src;
  } rd_open_t;

  typedef struct packed {
    logic token;
    logic row;
    logic last;
    logic ok;
    src_e src;
  } report_t;

  typedef enum logic [1:0] {
    WR_IDLE,
    WR_REQ,
    WR_DATA
  } wr_state_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int checks = 0;

  always #1 clk = ~clk;

  // AXI wires
  logic [3:0] awid;
  logic [31:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic awready;
  logic [127:0] wdata;
  logic [15:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [3:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [3:0] arid;
  logic [31:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid;
  logic arready;
  logic [3:0] rid;
  logic [127:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  sn_dma_ctl_if ctl ();
  sn_perf_if perf ();
  sn_dma_rd_if rd_cmd ();
  sn_dma_rd_if rd_wld ();
  sn_dma_rd_if rd_head ();
  sn_dma_rd_if rd_spm ();
  sn_dma_wr_if wr_cmd ();
  sn_dma_wr_if wr_head ();
  sn_dma_wr_if wr_spm ();
  sn_dma_rd_if rd_ring ();
  sn_dma_wr_if wr_ring ();

  // Client-side arrays
  logic [RD_CLIENTS-1:0] rd_req_valid;
  logic [RD_CLIENTS-1:0] rd_req_ready;
  logic [RD_CLIENTS-1:0][31:0] rd_req_addr;
  logic [RD_CLIENTS-1:0][DMA_WORDS_W-1:0] rd_req_words;
  src_e [RD_CLIENTS-1:0] rd_req_src;
  logic [RD_CLIENTS-1:0] rd_data_valid;
  logic [RD_CLIENTS-1:0][127:0] rd_data;
  logic [RD_CLIENTS-1:0] rd_data_last;
  logic [RD_CLIENTS-1:0] rd_data_err;

  logic [WR_CLIENTS-1:0] wr_req_valid;
  logic [WR_CLIENTS-1:0] wr_req_ready;
  logic [WR_CLIENTS-1:0][31:0] wr_req_addr;
  logic [WR_CLIENTS-1:0][DMA_BEATS_W-1:0] wr_req_beats;
  src_e [WR_CLIENTS-1:0] wr_req_src;
  logic [WR_CLIENTS-1:0] wr_data_valid;
  logic [WR_CLIENTS-1:0] wr_data_ready;
  logic [WR_CLIENTS-1:0][127:0] wr_data;
  logic [WR_CLIENTS-1:0][15:0] wr_strb;
  logic [WR_CLIENTS-1:0] wr_data_last;

  logic flush_q = 1'b0;
  logic wr_token_q = 1'b0;

  assign ctl.flush = flush_q;
  assign ctl.wr_token = wr_token_q;

  assign rd_cmd.req_valid = rd_req_valid[0];
  assign rd_cmd.req_addr = rd_req_addr[0];
  assign rd_cmd.req_words = rd_req_words[0];
  assign rd_cmd.req_src = rd_req_src[0];
  assign rd_wld.req_valid = rd_req_valid[1];
  assign rd_wld.req_addr = rd_req_addr[1];
  assign rd_wld.req_words = rd_req_words[1];
  assign rd_wld.req_src = rd_req_src[1];
  assign rd_head.req_valid = rd_req_valid[2];
  assign rd_head.req_addr = rd_req_addr[2];
  assign rd_head.req_words = rd_req_words[2];
  assign rd_head.req_src = rd_req_src[2];
  assign rd_spm.req_valid = rd_req_valid[3];
  assign rd_spm.req_addr = rd_req_addr[3];
  assign rd_spm.req_words = rd_req_words[3];
  assign rd_spm.req_src = rd_req_src[3];

  assign rd_req_ready = {rd_spm.req_ready, rd_head.req_ready, rd_wld.req_ready, rd_cmd.req_ready};
  assign rd_data_valid = {
    rd_spm.data_valid, rd_head.data_valid, rd_wld.data_valid, rd_cmd.data_valid
  };
  assign rd_data = {rd_spm.data, rd_head.data, rd_wld.data, rd_cmd.data};
  assign rd_data_last = {rd_spm.data_last, rd_head.data_last, rd_wld.data_last, rd_cmd.data_last};
  assign rd_data_err = {rd_spm.data_err, rd_head.data_err, rd_wld.data_err, rd_cmd.data_err};

  assign wr_cmd.req_valid = wr_req_valid[0];
  assign wr_cmd.req_addr = wr_req_addr[0];
  assign wr_cmd.req_beats = wr_req_beats[0];
  assign wr_cmd.req_src = wr_req_src[0];
  assign wr_cmd.data_valid = wr_data_valid[0];
  assign wr_cmd.data = wr_data[0];
  assign wr_cmd.strb = wr_strb[0];
  assign wr_cmd.data_last = wr_data_last[0];
  assign wr_head.req_valid = wr_req_valid[1];
  assign wr_head.req_addr = wr_req_addr[1];
  assign wr_head.req_beats = wr_req_beats[1];
  assign wr_head.req_src = wr_req_src[1];
  assign wr_head.data_valid = wr_data_valid[1];
  assign wr_head.data = wr_data[1];
  assign wr_head.strb = wr_strb[1];
  assign wr_head.data_last = wr_data_last[1];
  assign wr_spm.req_valid = wr_req_valid[2];
  assign wr_spm.req_addr = wr_req_addr[2];
  assign wr_spm.req_beats = wr_req_beats[2];
  assign wr_spm.req_src = wr_req_src[2];
  assign wr_spm.data_valid = wr_data_valid[2];
  assign wr_spm.data = wr_data[2];
  assign wr_spm.strb = wr_strb[2];
  assign wr_spm.data_last = wr_data_last[2];

  assign wr_req_ready = {wr_spm.req_ready, wr_head.req_ready, wr_cmd.req_ready};
  assign wr_data_ready = {wr_spm.data_ready, wr_head.data_ready, wr_cmd.data_ready};

  // Ring clients
  logic ring_rd_valid = 1'b0;
  logic [31:0] ring_rd_addr = '0;
  logic ring_wr_valid = 1'b0;
  logic [31:0] ring_wr_addr = '0;
  logic ring_wr_data_valid = 1'b0;
  logic [127:0] ring_wr_data = '0;
  logic [15:0] ring_wr_strb = '0;

  assign rd_ring.req_valid = ring_rd_valid;
  assign rd_ring.req_addr = ring_rd_addr;
  assign rd_ring.req_words = DMA_WORDS_W'(DESCRIPTOR_WORDS);
  assign rd_ring.req_src = SRC_SHARED;
  assign wr_ring.req_valid = ring_wr_valid;
  assign wr_ring.req_addr = ring_wr_addr;
  assign wr_ring.req_beats = DMA_BEATS_W'(1);
  assign wr_ring.req_src = SRC_SHARED;
  assign wr_ring.data_valid = ring_wr_data_valid;
  assign wr_ring.data = ring_wr_data;
  assign wr_ring.strb = ring_wr_strb;
  assign wr_ring.data_last = ring_wr_data_valid;

  sn_dma u_dma (
      .clk(clk),
      .rst_n(rst_n),
      .m_axi_awid(awid),
      .m_axi_awaddr(awaddr),
      .m_axi_awlen(awlen),
      .m_axi_awsize(awsize),
      .m_axi_awburst(awburst),
      .m_axi_awcache(awcache),
      .m_axi_awprot(awprot),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_wdata(wdata),
      .m_axi_wstrb(wstrb),
      .m_axi_wlast(wlast),
      .m_axi_wvalid(wvalid),
      .m_axi_wready(wready),
      .m_axi_bid(bid),
      .m_axi_bresp(bresp),
      .m_axi_bvalid(bvalid),
      .m_axi_bready(bready),
      .m_axi_arid(arid),
      .m_axi_araddr(araddr),
      .m_axi_arlen(arlen),
      .m_axi_arsize(arsize),
      .m_axi_arburst(arburst),
      .m_axi_arcache(arcache),
      .m_axi_arprot(arprot),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_rid(rid),
      .m_axi_rdata(rdata),
      .m_axi_rresp(rresp),
      .m_axi_rlast(rlast),
      .m_axi_rvalid(rvalid),
      .m_axi_rready(rready),
      .ctl(ctl.dma),
      .perf(perf.dma),
      .rd_cmd(rd_cmd.dma),
      .rd_wld(rd_wld.dma),
      .rd_head(rd_head.dma),
      .rd_spm(rd_spm.dma),
      .rd_ring(rd_ring.dma),
      .wr_cmd(wr_cmd.dma),
      .wr_head(wr_head.dma),
      .wr_spm(wr_spm.dma),
      .wr_ring(wr_ring.dma)
  );

  assign rid = 4'd0;
  assign bid = 4'd0;

  // Memory model state
  logic [127:0] mem[MEM_BEATS];
  logic [127:0] shadow[MEM_BEATS];
  burst_t ar_q[$];
  burst_t aw_q[$];
  burst_t b_q[$];
  int r_index = 0;
  int w_index = 0;
  longint last_r_due = 0;
  longint last_b_due = 0;
  err_event_t rd_err_q[$];
  err_event_t wr_err_q[$];
  err_event_t ring_err_q[$];
  ring_resp_t ring_resp_q[$];
  wr_open_t wr_open[WR_CLIENTS][$];
  rd_open_t rd_open[RD_CLIENTS][$];
  int unsigned ring_wr_open[$];
  report_t report_q[$];
  int token_reports = 0;
  int row_reports = 0;
  int row_last_reports = 0;
  int failed_reports = 0;
  int job_err_reports = 0;
  int ring_rd_err_reports = 0;
  int ring_wr_err_reports = 0;
  int ring_err_holds = 0;
  int ring_resp_failed = 0;

  // Job error merge: a write error due with a read error is held for one
  // cycle, and one due while another is held is dropped
  bit err_held = 1'b0;
  err_event_t held_err;
  int err_holds = 0;
  int err_drops = 0;
  int rd_err_src_seen[3] = '{0, 0, 0};
  int wr_err_src_seen[3] = '{0, 0, 0};
  int report_src_seen[3] = '{0, 0, 0};

  // Traffic sources of the requests come from a generator of their own, so
  // the draws of the traffic are those of a run without them
  int unsigned src_state = 32'h2545_f491;

  function automatic src_e next_src();
    src_state ^= src_state << 13;
    src_state ^= src_state >> 17;
    src_state ^= src_state << 5;
    return src_e'(src_state % 3);
  endfunction

  // Model knobs
  int lat_min = 1;
  int lat_max = 1;
  int ar_ready_pct = 100;
  int aw_ready_pct = 100;
  int w_ready_pct = 100;
  int r_valid_pct = 100;
  int b_valid_pct = 100;
  int unsigned slv_lo = 0;
  int unsigned slv_hi = 0;
  int unsigned dec_lo = 0;
  int unsigned dec_hi = 0;
  err_window_t ring_windows[$];
  err_window_t job_windows[$];

  // Flush and reset observation
  logic after_flush = 1'b0;
  logic ar_held = 1'b0;
  logic aw_held = 1'b0;
  longint r_beats = 0;
  bit r_err_seen = 1'b0;
  longint w_beats = 0;
  longint perf_r_beats = 0;
  longint perf_w_beats = 0;

  function automatic bit chance(input int pct);
    return ($urandom_range(99) < pct);
  endfunction

  function automatic logic [1:0] resp_for(input int unsigned beat);
    if (beat >= slv_lo && beat < slv_hi) return 2'b10;
    if (beat >= dec_lo && beat < dec_hi) return 2'b11;
    foreach (ring_windows[i]) begin
      if (beat >= ring_windows[i].lo && beat < ring_windows[i].hi) return ring_windows[i].resp;
    end
    foreach (job_windows[i]) begin
      if (beat >= job_windows[i].lo && beat < job_windows[i].hi) return job_windows[i].resp;
    end
    return 2'b00;
  endfunction

  function automatic int unsigned read_beat(input int unsigned addr);
    return ((addr & ALIAS_MASK) >> 4) % MEM_BEATS;
  endfunction

  // An AR burst of a job client answers the next beats of that client's
  // oldest request with beats left
  task automatic note_read(inout burst_t burst);
    int c;
    c = int'(burst.addr >> ALIAS_SHIFT) - 1;
    if (c < 0) begin
      burst.src = SRC_SHARED;
      return;
    end
    if (c >= RD_CLIENTS) $fatal(1, "AR at %h outside every client alias", burst.addr);
    if (rd_open[c].size() == 0 || rd_open[c][0].next != burst.addr >> 4)
      $fatal(
          1, "AR at cycle %0d for %h that no request of client %0d expects", cycle, burst.addr, c
      );
    burst.src = rd_open[c][0].src;
    rd_open[c][0].next += burst.len + 1;
    if (rd_open[c][0].next > rd_open[c][0].stop) $fatal(1, "read burst runs past its request");
    if (rd_open[c][0].next == rd_open[c][0].stop) void'(rd_open[c].pop_front());
  endtask

  function automatic bit is_ring(input int unsigned beat);
    return beat >= RING_WR_BEAT;
  endfunction

  function automatic code_e code_for(input logic [1:0] resp);
    return resp[0] ? CODE_AXI_DECERR : CODE_AXI_SLVERR;
  endfunction

  function automatic longint latency();
    return longint'($urandom_range(lat_max, lat_min));
  endfunction

  // A write response must answer the next burst of its client's oldest open
  // request. Requests cut short by a flush are skipped.
  task automatic note_response(input burst_t burst, output src_e src);
    int c;
    report_t report;
    c = (burst.beat - WR_BASE_BEAT) / WR_REGION_BEATS;
    if (burst.beat < WR_BASE_BEAT || c >= WR_CLIENTS) $fatal(1, "B for beat %0d", burst.beat);
    while (wr_open[c].size() != 0 && wr_open[c][0].next != burst.beat && wr_open[c][0].flushed)
      void'(wr_open[c].pop_front());
    if (wr_open[c].size() == 0 || wr_open[c][0].next != burst.beat)
      $fatal(
          1,
          "B at cycle %0d for beat %0d that no request of client %0d expects",
          cycle,
          burst.beat,
          c
      );
    wr_open[c][0].next += burst.len + 1;
    if (wr_open[c][0].next > wr_open[c][0].stop) $fatal(1, "burst runs past its request");
    src = wr_open[c][0].src;
    report.src = src;
    report.token = wr_open[c][0].token;
    report.row = wr_open[c][0].row;
    report.last = (wr_open[c][0].next == wr_open[c][0].stop);
    report.ok = !burst.resp[1];
    if (report.token || report.row) report_q.push_back(report);
    if (report.last) void'(wr_open[c].pop_front());
  endtask

  // A ring write is answered on ring_wr_resp one cycle after its B, and an
  // error also on ring_err one cycle later
  task automatic note_ring_response(input burst_t burst);
    if (ring_wr_open.size() == 0 || ring_wr_open[0] != burst.beat) begin
      $fatal(1, "B at cycle %0d for ring beat %0d that no ring write expects", cycle, burst.beat);
    end
    void'(ring_wr_open.pop_front());
    ring_resp_q.push_back('{due: cycle + 1, ok: !burst.resp[1]});
    if (burst.resp[1]) begin
      ring_err_q.push_back('{code: code_for(burst.resp), addr: burst.addr, due: cycle + 2,
                           write: 1'b1, src: SRC_SHARED});
    end
  endtask

  function automatic logic [127:0] merge(input logic [127:0] old, input logic [127:0] value,
                                         input logic [15:0] strb);
    logic [127:0] result;
    result = old;
    for (int i = 0; i < 16; i++) begin
      if (strb[i]) result[8*i+:8] = value[8*i+:8];
    end
    return result;
  endfunction

  // AXI4 memory model
  always @(posedge clk) begin
    burst_t burst;
    int unsigned beat;
    if (!rst_n) begin
      if (arvalid || awvalid || wvalid || rready || bready) begin
        $fatal(1, "valid or ready high in reset at cycle %0d", cycle);
      end
      ar_q.delete();
      aw_q.delete();
      b_q.delete();
      report_q.delete();
      for (int c = 0; c < WR_CLIENTS; c++) wr_open[c].delete();
      for (int c = 0; c < RD_CLIENTS; c++) rd_open[c].delete();
      ring_wr_open.delete();
      r_index = 0;
      r_err_seen = 1'b0;
      w_index = 0;
      last_r_due = 0;
      last_b_due = 0;
      arready <= 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
      rvalid  <= 1'b0;
      bvalid  <= 1'b0;
    end else begin
      // Read address
      if (arvalid && arready) begin
        burst.addr = araddr;
        burst.beat = read_beat(araddr);
        burst.len  = int'(arlen);
        burst.due  = cycle + latency();
        if (burst.due < last_r_due) burst.due = last_r_due;
        last_r_due = burst.due;
        burst.resp = 2'b00;
        note_read(burst);
        ar_q.push_back(burst);
      end

      // A flush leaves only the burst that waits on AR, if there is one
      if (flush_q) begin
        for (int c = 0; c < RD_CLIENTS; c++) begin
          int keep;
          keep = int'(arvalid && !arready && (araddr >> ALIAS_SHIFT) == c + 1);
          while (rd_open[c].size() > keep) void'(rd_open[c].pop_back());
        end
      end
      arready <= chance(ar_ready_pct);

      // Read data
      if (rvalid && rready) begin
        r_beats++;
        // Only the first error beat of a burst is reported, three cycles on
        if (rresp[1] && !r_err_seen) begin
          if ((ar_q[0].addr >> ALIAS_SHIFT) == 0) begin
            ring_err_q.push_back('{code: code_for(rresp), addr: ar_q[0].addr, due: cycle + 3,
                                 write: 1'b0, src: SRC_SHARED});
          end else begin
            rd_err_q.push_back('{code: code_for(rresp), addr: ar_q[0].addr, due: cycle + 3,
                               write: 1'b0, src: ar_q[0].src});
          end
        end
        r_err_seen = r_err_seen || rresp[1];
        if (r_index == ar_q[0].len) begin
          void'(ar_q.pop_front());
          r_index = 0;
          r_err_seen = 1'b0;
        end else begin
          r_index++;
        end
      end
      if (!rvalid || rready) begin
        if (ar_q.size() > 0 && ar_q[0].due <= cycle && chance(r_valid_pct)) begin
          beat = (ar_q[0].beat + r_index) % MEM_BEATS;
          rvalid <= 1'b1;
          rdata  <= mem[beat];
          rresp  <= resp_for(beat);
          rlast  <= (r_index == ar_q[0].len);
        end else begin
          rvalid <= 1'b0;
          rdata  <= 'x;
        end
      end

      // Write address
      if (awvalid && awready) begin
        burst.addr = awaddr;
        burst.beat = (awaddr >> 4) % MEM_BEATS;
        burst.len  = int'(awlen);
        burst.due  = 0;
        burst.resp = 2'b00;
        burst.src  = SRC_SHARED;
        for (int i = 0; i <= burst.len; i++) begin
          if (burst.resp == 2'b00) burst.resp = resp_for((burst.beat + i) % MEM_BEATS);
        end
        if (is_ring(burst.beat) && burst.len != 0)
          $fatal(1, "ring write of %0d beats", burst.len + 1);
        aw_q.push_back(burst);
      end
      awready <= chance(aw_ready_pct);

      // Write data
      if (wvalid && wready) begin
        w_beats++;
        if (aw_q.size() == 0) $fatal(1, "W beat without AW at cycle %0d", cycle);
        beat = (aw_q[0].beat + w_index) % MEM_BEATS;
        if (wlast != (w_index == aw_q[0].len)) $fatal(1, "wlast wrong at cycle %0d", cycle);
        mem[beat] = merge(mem[beat], wdata, wstrb);
        if (wlast) begin
          burst = aw_q.pop_front();
          burst.due = cycle + latency();
          if (burst.due < last_b_due) burst.due = last_b_due;
          last_b_due = burst.due;
          b_q.push_back(burst);
          w_index = 0;
        end else begin
          w_index++;
        end
      end
      wready <= chance(w_ready_pct);

      // Write response
      if (bvalid && bready) begin
        burst = b_q.pop_front();
        if (is_ring(burst.beat)) begin
          note_ring_response(burst);
        end else begin
          src_e src;
          note_response(burst, src);
          if (burst.resp[1]) begin
            wr_err_q.push_back('{code: code_for(burst.resp), addr: burst.addr, due: cycle + 2,
                               write: 1'b1, src: src});
          end
        end
      end
      if (!bvalid || bready) begin
        if (b_q.size() > 0 && b_q[0].due <= cycle && chance(b_valid_pct)) begin
          bvalid <= 1'b1;
          bresp  <= b_q[0].resp;
        end else begin
          bvalid <= 1'b0;
        end
      end
    end
  end

  // Error reports, bursts after a flush and perf strobes
  always @(posedge clk) begin
    err_event_t expected;
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) $fatal(1, "cycle limit");
    if (!rst_n) begin
      rd_err_q.delete();
      wr_err_q.delete();
      err_held = 1'b0;
      ring_err_q.delete();
      ring_resp_q.delete();
      after_flush <= 1'b0;
      r_beats = 0;
      w_beats = 0;
      perf_r_beats = 0;
      perf_w_beats = 0;
    end else begin
      // Job errors due in this cycle, through the merge
      begin
        bit read_due;
        bit write_due;
        bit want;
        err_event_t read_err;
        err_event_t write_err;
        read_due  = rd_err_q.size() != 0 && rd_err_q[0].due == cycle;
        write_due = wr_err_q.size() != 0 && wr_err_q[0].due == cycle;
        if (read_due) read_err = rd_err_q.pop_front();
        if (write_due) write_err = wr_err_q.pop_front();
        want = 1'b1;
        if (read_due) begin
          expected = read_err;
          if (write_due && !err_held) begin
            held_err = write_err;
            err_held = 1'b1;
            err_holds++;
          end else if (write_due) begin
            err_drops++;
          end
        end else if (err_held) begin
          expected = held_err;
          err_held = write_due;
          if (write_due) held_err = write_err;
        end else if (write_due) begin
          expected = write_err;
        end else begin
          want = 1'b0;
        end
        if (ctl.err != want) $fatal(1, "err is %b at cycle %0d, expected %b", ctl.err, cycle, want);
        if (want) begin
          if (ctl.err_code != expected.code || ctl.err_addr != expected.addr ||
              ctl.err_src != expected.src) begin
            $fatal(1, "err mismatch at cycle %0d: got %0d %h %s, expected %0d %h %s due %0d",
                   cycle, ctl.err_code, ctl.err_addr, ctl.err_src.name(), expected.code,
                   expected.addr, expected.src.name(), expected.due);
          end
          if (expected.write) wr_err_src_seen[expected.src]++;
          else rd_err_src_seen[expected.src]++;
          checks++;
          job_err_reports++;
        end
      end
      if ((rd_err_q.size() != 0 && rd_err_q[0].due < cycle) ||
          (wr_err_q.size() != 0 && wr_err_q[0].due < cycle)) begin
        $fatal(1, "err due before cycle %0d never came", cycle);
      end

      // Ring errors. A read error due in this cycle goes first, and a write
      // error due in the same cycle is held for one.
      if (ctl.ring_err) begin
        int found;
        found = -1;
        foreach (ring_err_q[i]) begin
          if (found < 0 && ring_err_q[i].due == cycle && !ring_err_q[i].write) found = i;
        end
        foreach (ring_err_q[i]) begin
          if (found < 0 && ring_err_q[i].due == cycle) found = i;
        end
        if (found < 0) $fatal(1, "unexpected ring_err at cycle %0d", cycle);
        if (ctl.ring_err_code != ring_err_q[found].code) begin
          $fatal(1, "ring_err code %0d at cycle %0d, expected %0d", ctl.ring_err_code, cycle,
                 ring_err_q[found].code);
        end
        if (ring_err_q[found].write) ring_wr_err_reports++;
        else ring_rd_err_reports++;
        if (!ring_err_q[found].write) begin
          foreach (ring_err_q[i]) begin
            if (i != found && ring_err_q[i].due == cycle && ring_err_q[i].write) begin
              ring_err_q[i].due++;
              ring_err_holds++;
            end
          end
        end
        ring_err_q.delete(found);
        checks++;
      end
      foreach (ring_err_q[i]) begin
        if (ring_err_q[i].due <= cycle) $fatal(1, "ring_err due at cycle %0d never came", cycle);
      end

      // Ring write responses
      if (ctl.ring_wr_resp) begin
        ring_resp_t want_ring;
        if (ring_resp_q.size() == 0) $fatal(1, "ring_wr_resp without a response at %0d", cycle);
        want_ring = ring_resp_q.pop_front();
        if (want_ring.due != cycle || ctl.ring_wr_ok != want_ring.ok) begin
          $fatal(1, "ring_wr_resp at cycle %0d ok %b, expected cycle %0d ok %b", cycle,
                 ctl.ring_wr_ok, want_ring.due, want_ring.ok);
        end
        ring_resp_failed += int'(!want_ring.ok);
        checks++;
      end
      if (ring_resp_q.size() != 0 && ring_resp_q[0].due < cycle) begin
        $fatal(1, "ring_wr_resp due at cycle %0d never came", ring_resp_q[0].due);
      end
      if (perf.rd_beat) perf_r_beats++;
      if (perf.wr_beat) perf_w_beats++;

      // Response reports, settled before wr_idle
      if (ctl.resp_token || ctl.resp_row) begin
        report_t want;
        if (report_q.size() == 0) $fatal(1, "response report without a response at %0d", cycle);
        want = report_q.pop_front();
        if ({ctl.resp_token, ctl.resp_row, ctl.resp_last, ctl.resp_ok, ctl.resp_src} != want) begin
          $fatal(1, "report %b%b%b%b %s at cycle %0d, want %b%b%b%b %s", ctl.resp_token,
                 ctl.resp_row, ctl.resp_last, ctl.resp_ok, ctl.resp_src.name(), cycle, want.token,
                 want.row, want.last, want.ok, want.src.name());
        end
        report_src_seen[want.src]++;
        token_reports += int'(want.token);
        row_reports += int'(want.row);
        row_last_reports += int'(want.row && want.last);
        failed_reports += int'(!want.ok);
        checks++;
      end
      if (ctl.wr_idle && report_q.size() != 0) $fatal(1, "wr_idle with a report due at %0d", cycle);

      // Idle covers the ring clients and both error merges
      if ((ctl.err || ctl.ring_err) && (ctl.rd_idle || ctl.wr_idle)) begin
        $fatal(1, "idle in the cycle of an error report at %0d", cycle);
      end
      if (ctl.wr_idle && !(wr_ring.req_valid && wr_ring.req_ready) &&
          (ring_wr_open.size() != 0 || ring_resp_q.size() != 0)) begin
        $fatal(1, "wr_idle with a status write open at %0d", cycle);
      end

      if (flush_q) begin
        after_flush <= 1'b1;
        ar_held <= arvalid && !arready;
        aw_held <= awvalid && !awready;
      end else if (after_flush) begin
        if (arvalid && !ar_held) $fatal(1, "AR issued after flush at cycle %0d", cycle);
        if (awvalid && !aw_held) $fatal(1, "AW issued after flush at cycle %0d", cycle);
        if (arvalid && arready) ar_held <= 1'b0;
        if (awvalid && awready) aw_held <= 1'b0;
        if (ctl.rd_idle && ctl.wr_idle) after_flush <= 1'b0;
      end
    end
  end

  // Client traffic knobs, loaded by the test sequence
  logic start_q = 1'b0;
  int start_reads[RD_CLIENTS];
  int start_writes[WR_CLIENTS];
  int rd_gap_max = 4;
  int wr_valid_pct = 100;
  int rd_short_pct = 30;
  int rd_fixed_words = 0;
  int wr_fixed_beats = 0;
  int wr_token_pct = 30;
  int wr_page_pct = 30;

  // Client state, owned by the driver block
  expect_t rd_expect[RD_CLIENTS+1][$];
  int rd_left[RD_CLIENTS];
  int rd_gap[RD_CLIENTS];
  int wr_left[WR_CLIENTS];
  wr_state_e wr_state[WR_CLIENTS];
  int wr_beats_left[WR_CLIENTS];
  int unsigned wr_beat_addr[WR_CLIENTS];
  longint rd_beats_seen = 0;
  longint rd_first_take = -1;
  longint rd_last_beat = 0;
  longint wr_first_take = -1;
  longint wr_last_beat = 0;

  task automatic expect_read(input int c, input int unsigned addr, input int unsigned words);
    int unsigned beats;
    expect_t e;
    beats = (words + 3) / 4;
    for (int unsigned k = 0; k < beats; k++) begin
      e = '0;
      for (int w = 0; w < 4; w++) begin
        int unsigned j;
        int unsigned byte_addr;
        int unsigned beat;
        j = 4 * k + w;
        if (j < words) begin
          byte_addr = addr + 4 * j;
          beat = read_beat(byte_addr);
          e.data[32*w+:32] = mem[beat][32*((byte_addr>>2)%4)+:32];
          if (resp_for(beat) != 2'b00) e.err = 1'b1;
        end
      end
      e.last = (k == beats - 1);
      rd_expect[c].push_back(e);
    end
  endtask

  task automatic pick_read(input int c, output int unsigned addr, output int unsigned words);
    int unsigned page;
    if (rd_fixed_words != 0) begin
      words = rd_fixed_words;
    end else if (chance(rd_short_pct)) begin
      words = $urandom_range(8, 1);
    end else begin
      words = $urandom_range(2000, 1);
    end
    if (chance(25)) begin
      page = $urandom_range(15, 1);
      addr = page * 4096 - 4 * $urandom_range(80, 1);
    end else begin
      addr = 4 * $urandom_range((RD_BYTES - 4 * words) / 4, 0);
    end
    if (addr + 4 * words > RD_BYTES) addr = RD_BYTES - 4 * words;
    addr &= ALIAS_MASK;
    if (addr + 4 * words > ALIAS_MASK + 1) addr = ALIAS_MASK + 1 - 4 * words;
    addr |= (c + 1) << ALIAS_SHIFT;
  endtask

  // Client drivers and read data checks
  always @(posedge clk) begin
    int unsigned addr;
    int unsigned words;
    int unsigned beats;
    int unsigned base;
    logic [127:0] value;
    logic [15:0] strb;
    expect_t e;
    bit took;
    bit token;

    // Read data
    for (int c = 0; c < RD_CLIENTS; c++) begin
      if (rst_n && rd_data_valid[c]) begin
        if (rd_expect[c].size() == 0) $fatal(1, "client %0d beat without request at %0d", c, cycle);
        e = rd_expect[c].pop_front();
        if (rd_data[c] !== e.data || rd_data_last[c] !== e.last || rd_data_err[c] !== e.err) begin
          $fatal(
              1,
              "client %0d beat mismatch at %0d: got %h last %b err %b, expected %h last %b err %b",
              c, cycle, rd_data[c], rd_data_last[c], rd_data_err[c], e.data, e.last, e.err);
        end
        checks++;
        rd_beats_seen++;
        rd_last_beat = cycle;
      end
    end

    if (!rst_n || flush_q) begin
      for (int c = 0; c < RD_CLIENTS; c++) begin
        rd_expect[c].delete();
        rd_left[c] = 0;
        rd_gap[c]  = 0;
      end
      for (int c = 0; c < WR_CLIENTS; c++) begin
        wr_left[c] = 0;
        wr_state[c] = WR_IDLE;
        wr_beats_left[c] = 0;
      end
      rd_req_valid  <= '0;
      wr_req_valid  <= '0;
      wr_data_valid <= '0;
      for (int c = 0; c < WR_CLIENTS; c++) begin
        foreach (wr_open[c][i]) wr_open[c][i].flushed = 1'b1;
      end
    end else begin
      if (start_q) begin
        for (int c = 0; c < RD_CLIENTS; c++) rd_left[c] = start_reads[c];
        for (int c = 0; c < WR_CLIENTS; c++) wr_left[c] = start_writes[c];
        rd_first_take = -1;
        wr_first_take = -1;
        rd_beats_seen = 0;
      end

      // Read requests
      for (int c = 0; c < RD_CLIENTS; c++) begin
        if (rd_req_valid[c] && rd_req_ready[c]) begin
          expect_read(c, rd_req_addr[c], rd_req_words[c]);
          rd_open[c].push_back('{next: rd_req_addr[c] >> 4,
                               stop: ((rd_req_addr[c] + 4 * rd_req_words[c] - 1) >> 4) + 1,
                               src: rd_req_src[c]});
          if (rd_first_take < 0) rd_first_take = cycle;
          rd_req_valid[c] <= 1'b0;
          rd_gap[c] = $urandom_range(rd_gap_max, 0);
        end else if (!rd_req_valid[c] && rd_left[c] > 0) begin
          if (rd_gap[c] > 0) begin
            rd_gap[c]--;
          end else begin
            pick_read(c, addr, words);
            rd_req_valid[c] <= 1'b1;
            rd_req_addr[c]  <= addr;
            rd_req_words[c] <= DMA_WORDS_W'(words);
            rd_req_src[c]   <= next_src();
            rd_left[c]--;
          end
        end
      end

      // Write requests and data
      for (int c = 0; c < WR_CLIENTS; c++) begin
        base = WR_BASE_BEAT + c * WR_REGION_BEATS;
        case (wr_state[c])
          WR_IDLE: begin
            if (wr_left[c] > 0 && chance(50)) begin
              token = (c == 0) && chance(wr_token_pct);
              beats = (wr_fixed_beats != 0) ?
                  wr_fixed_beats : (chance(30) ? $urandom_range(4, 1) : $urandom_range(300, 1));
              if (token) beats = 1;
              if (c == 0) wr_token_q <= token;
              if (chance(wr_page_pct)) begin
                addr = (base + 256 * $urandom_range(14, 1) - $urandom_range(20, 1)) * 16;
              end else begin
                addr = (base + $urandom_range(WR_REGION_BEATS - beats, 0)) * 16;
              end
              if (addr / 16 + beats > base + WR_REGION_BEATS) begin
                addr = (base + WR_REGION_BEATS - beats) * 16;
              end
              wr_req_valid[c] <= 1'b1;
              wr_req_addr[c]  <= addr;
              wr_req_beats[c] <= DMA_BEATS_W'(beats);
              wr_req_src[c]   <= next_src();
              wr_left[c]--;
              wr_state[c] = WR_REQ;
            end
          end
          WR_REQ: begin
            if (wr_req_valid[c] && wr_req_ready[c]) begin
              wr_req_valid[c] <= 1'b0;
              wr_beats_left[c] = wr_req_beats[c];
              wr_beat_addr[c]  = wr_req_addr[c] >> 4;
              wr_open[c].push_back('{next: wr_beat_addr[c],
                                   stop: wr_beat_addr[c] + wr_beats_left[c],
                                   token: (c == 0) && wr_token_q, row: (c == 1), flushed: 1'b0,
                                   src: wr_req_src[c]});
              if (wr_first_take < 0) wr_first_take = cycle;
              wr_state[c] = WR_DATA;
            end
          end
          default: begin
          end
        endcase

        if (wr_state[c] == WR_DATA) begin
          took = wr_data_valid[c] && wr_data_ready[c];
          if (took) begin
            shadow[wr_beat_addr[c]] = merge(shadow[wr_beat_addr[c]], wr_data[c], wr_strb[c]);
            wr_beat_addr[c]++;
            wr_beats_left[c]--;
            wr_last_beat = cycle;
          end
          if (took || !wr_data_valid[c]) begin
            if (wr_beats_left[c] > 0 && chance(wr_valid_pct)) begin
              value = {$urandom, $urandom, $urandom, $urandom};
              strb  = chance(70) ? 16'hffff : 16'($urandom);
              wr_data_valid[c] <= 1'b1;
              wr_data[c] <= value;
              wr_strb[c] <= strb;
              wr_data_last[c] <= (wr_beats_left[c] == 1);
            end else begin
              wr_data_valid[c] <= 1'b0;
            end
          end
          if (wr_beats_left[c] == 0) wr_state[c] = WR_IDLE;
        end
      end
    end
  end

  // Ring client drivers, one transfer at a time in each direction as sn_cmd
  // issues them. A transfer starts from a directed slot when one is set and
  // otherwise from the random count, so no random draw is made while the
  // ring clients are idle.
  int ring_rd_left = 0;
  int ring_wr_left = 0;
  int ring_gap_max = 100;
  int ring_rd_slot_next = -1;
  int ring_wr_slot_next = -1;
  int ring_rd_gap = 0;
  int ring_wr_gap = 0;
  bit ring_rd_busy = 1'b0;
  bit ring_wr_busy = 1'b0;
  wr_state_e ring_wr_state = WR_IDLE;
  longint ring_rd_start = 0;
  longint ring_wr_start = 0;
  longint ring_rd_wait_max = 0;
  longint ring_wr_wait_max = 0;
  int ring_rd_done = 0;
  int ring_wr_done = 0;
  int ring_overlapped = 0;

  function automatic bit job_busy();
    bit busy;
    busy = 1'b0;
    for (int c = 0; c < RD_CLIENTS; c++) begin
      if (rd_left[c] != 0 || rd_expect[c].size() != 0) busy = 1'b1;
    end
    for (int c = 0; c < WR_CLIENTS; c++) begin
      if (wr_left[c] != 0 || wr_state[c] != WR_IDLE) busy = 1'b1;
    end
    return busy;
  endfunction

  always @(posedge clk) begin
    expect_t e;
    int slot;
    if (!rst_n) begin
      ring_rd_valid <= 1'b0;
      ring_wr_valid <= 1'b0;
      ring_wr_data_valid <= 1'b0;
      ring_rd_busy  = 1'b0;
      ring_wr_busy  = 1'b0;
      ring_wr_state = WR_IDLE;
      ring_rd_left  = 0;
      ring_wr_left  = 0;
      rd_expect[RD_RING].delete();
    end else begin
      if (ctl.rd_idle && rd_expect[RD_RING].size() != 0) begin
        $fatal(1, "rd_idle with descriptor beats due at %0d", cycle);
      end

      // Descriptor beats
      if (rd_ring.data_valid) begin
        if (rd_expect[RD_RING].size() == 0) $fatal(1, "ring beat without request at %0d", cycle);
        e = rd_expect[RD_RING].pop_front();
        if (rd_ring.data !== e.data || rd_ring.data_last !== e.last || rd_ring.data_err !== e.err) begin
          $fatal(1, "ring beat mismatch at %0d: got %h last %b err %b, expected %h last %b err %b",
                 cycle, rd_ring.data, rd_ring.data_last, rd_ring.data_err, e.data, e.last, e.err);
        end
        checks++;
        if (e.last) begin
          ring_rd_busy = 1'b0;
          ring_rd_done++;
          if (cycle - ring_rd_start > ring_rd_wait_max) ring_rd_wait_max = cycle - ring_rd_start;
          if (ring_rd_left != 0) ring_rd_gap = $urandom_range(ring_gap_max, 0);
        end
      end

      // Descriptor requests
      if (ring_rd_valid && rd_ring.req_ready) begin
        expect_read(RD_RING, ring_rd_addr, DESCRIPTOR_WORDS);
        ring_rd_valid <= 1'b0;
      end else if (!ring_rd_busy) begin
        slot = -1;
        if (ring_rd_slot_next >= 0) begin
          slot = ring_rd_slot_next;
          ring_rd_slot_next = -1;
        end else if (ring_rd_left > 0) begin
          if (ring_rd_gap > 0) begin
            ring_rd_gap--;
          end else begin
            slot = $urandom_range(RING_SLOTS - 1, 0);
            ring_rd_left--;
          end
        end
        if (slot >= 0) begin
          ring_rd_valid <= 1'b1;
          ring_rd_addr  <= (RING_RD_BEAT + 4 * slot) * 16;
          ring_rd_busy  = 1'b1;
          ring_rd_start = cycle;
          ring_overlapped += int'(job_busy());
        end
      end

      // Status write responses
      if (ctl.ring_wr_resp) begin
        if (!ring_wr_busy || ring_wr_state != WR_IDLE) begin
          $fatal(1, "ring_wr_resp at %0d with no status write open", cycle);
        end
        ring_wr_busy = 1'b0;
        ring_wr_done++;
        if (cycle - ring_wr_start > ring_wr_wait_max) ring_wr_wait_max = cycle - ring_wr_start;
        if (ring_wr_left != 0) ring_wr_gap = $urandom_range(ring_gap_max, 0);
      end

      // Status writes
      case (ring_wr_state)
        WR_IDLE: begin
          slot = -1;
          if (!ring_wr_busy) begin
            if (ring_wr_slot_next >= 0) begin
              slot = ring_wr_slot_next;
              ring_wr_slot_next = -1;
            end else if (ring_wr_left > 0) begin
              if (ring_wr_gap > 0) begin
                ring_wr_gap--;
              end else begin
                slot = $urandom_range(RING_SLOTS - 1, 0);
                ring_wr_left--;
              end
            end
          end
          if (slot >= 0) begin
            ring_wr_valid <= 1'b1;
            ring_wr_addr  <= (RING_WR_BEAT + 4 * slot + 3) * 16;
            ring_wr_busy  = 1'b1;
            ring_wr_start = cycle;
            ring_overlapped += int'(job_busy());
            ring_wr_state = WR_REQ;
          end
        end
        WR_REQ: begin
          if (ring_wr_valid && wr_ring.req_ready) begin
            ring_wr_valid <= 1'b0;
            ring_wr_open.push_back(ring_wr_addr >> 4);
            ring_wr_data_valid <= 1'b1;
            ring_wr_data <= {$urandom, $urandom, $urandom, $urandom};
            ring_wr_strb <= chance(70) ? 16'hffff : 16'($urandom);
            ring_wr_state = WR_DATA;
          end
        end
        default: begin
          if (ring_wr_data_valid && wr_ring.data_ready) begin
            shadow[ring_wr_addr>>4] = merge(shadow[ring_wr_addr>>4], ring_wr_data, ring_wr_strb);
            ring_wr_data_valid <= 1'b0;
            ring_wr_state = WR_IDLE;
          end
        end
      endcase
    end
  end

  function automatic bit ring_quiet();
    return !ring_rd_busy && !ring_wr_busy && ring_rd_left == 0 && ring_wr_left == 0 &&
        ring_rd_slot_next < 0 && ring_wr_slot_next < 0 && ring_wr_open.size() == 0 &&
        ring_resp_q.size() == 0 && ring_err_q.size() == 0 && rd_expect[RD_RING].size() == 0;
  endfunction

  // Test sequence helpers
  function automatic bit all_quiet();
    bit quiet;
    quiet = ctl.rd_idle && ctl.wr_idle && !rvalid && !bvalid && ar_q.size() == 0 &&
        aw_q.size() == 0 && b_q.size() == 0 && rd_req_valid == '0 && wr_req_valid == '0 &&
        report_q.size() == 0 && ring_quiet();
    for (int c = 0; c < RD_CLIENTS; c++) begin
      if (rd_left[c] != 0 || rd_expect[c].size() != 0) quiet = 0;
    end
    for (int c = 0; c < WR_CLIENTS; c++) begin
      if (wr_left[c] != 0 || wr_state[c] != WR_IDLE) quiet = 0;
    end
    return quiet;
  endfunction

  task automatic start(input int reads, input int writes);
    for (int c = 0; c < RD_CLIENTS; c++) start_reads[c] = reads;
    for (int c = 0; c < WR_CLIENTS; c++) start_writes[c] = writes;
    @(posedge clk);
    start_q <= 1'b1;
    @(posedge clk);
    start_q <= 1'b0;
  endtask

  task automatic wait_quiet(input string name);
    int waited;
    waited = 0;
    @(posedge clk);
    while (!all_quiet()) begin
      @(posedge clk);
      waited++;
      if (waited > PHASE_LIMIT) $fatal(1, "%s: no progress", name);
    end
    repeat (4) @(posedge clk);
    if (!all_quiet() || rd_err_q.size() != 0 || wr_err_q.size() != 0 || err_held ||
        ring_err_q.size() != 0) begin
      $fatal(1, "%s: not quiet at the end", name);
    end
  endtask

  task automatic check_memory(input string name);
    for (int i = WR_BASE_BEAT; i < MEM_BEATS; i++) begin
      if (mem[i] !== shadow[i]) begin
        $fatal(1, "%s: memory beat %0d is %h, expected %h", name, i, mem[i], shadow[i]);
      end
    end
    checks++;
  endtask

  task automatic check_perf(input string name);
    if (perf_r_beats != r_beats || perf_w_beats != w_beats) begin
      $fatal(1, "%s: perf strobes %0d/%0d, handshakes %0d/%0d", name, perf_r_beats, perf_w_beats,
             r_beats, w_beats);
    end
    checks++;
  endtask

  task automatic resync_shadow();
    for (int i = 0; i < MEM_BEATS; i++) shadow[i] = mem[i];
  endtask

  task automatic set_bus(input int lmin, input int lmax, input int ready_pct, input int valid_pct);
    lat_min = lmin;
    lat_max = lmax;
    ar_ready_pct = ready_pct;
    aw_ready_pct = ready_pct;
    w_ready_pct = ready_pct;
    r_valid_pct = valid_pct;
    b_valid_pct = valid_pct;
  endtask

  task automatic run_phase(input string name, input int reads, input int writes);
    start(reads, writes);
    wait_quiet(name);
    check_memory(name);
    check_perf(name);
    $display("%s: done at cycle %0d", name, cycle);
  endtask

  // Bursts on AW or waiting for B whose response goes to sn_cmd as a report.
  // Plain cmd writes and spm writes are not counted, because they are never
  // reported.
  function automatic int reported_in_flight();
    int count;
    count = 0;
    foreach (aw_q[i]) count += int'(will_report(aw_q[i]));
    foreach (b_q[i]) count += int'(will_report(b_q[i]));
    return count;
  endfunction

  function automatic bit will_report(input burst_t burst);
    int c;
    if (burst.beat < WR_BASE_BEAT) return 1'b0;
    c = (burst.beat - WR_BASE_BEAT) / WR_REGION_BEATS;
    if (c >= WR_CLIENTS) return 1'b0;
    foreach (wr_open[c][i]) begin
      if (burst.beat >= wr_open[c][i].next && burst.beat < wr_open[c][i].stop) begin
        return wr_open[c][i].token || wr_open[c][i].row;
      end
    end
    return 1'b0;
  endfunction

  task automatic start_write_clients(input int cmd, input int head, input int spm);
    for (int c = 0; c < RD_CLIENTS; c++) start_reads[c] = 0;
    start_writes[0] = cmd;
    start_writes[1] = head;
    start_writes[2] = spm;
    @(posedge clk);
    start_q <= 1'b1;
    @(posedge clk);
    start_q <= 1'b0;
  endtask

  task automatic wait_written(input int c);
    int waited;
    waited = 0;
    do begin
      @(negedge clk);
      if (++waited > PHASE_LIMIT) $fatal(1, "client %0d never finished its writes", c);
    end while (wr_left[c] != 0 || wr_state[c] != WR_IDLE);
  endtask

  task automatic pulse_flush();
    @(posedge clk);
    flush_q <= 1'b1;
    @(posedge clk);
    flush_q <= 1'b0;
  endtask

  task automatic clear_reports();
    token_reports = 0;
    row_reports = 0;
    row_last_reports = 0;
    failed_reports = 0;
  endtask

  task automatic interrupt_phase(input string name, input bit use_reset, input int delay);
    start(30, 20);
    repeat (delay) @(posedge clk);
    if (use_reset) begin
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
    end else begin
      flush_q <= 1'b1;
      @(posedge clk);
      flush_q <= 1'b0;
    end
    wait_quiet(name);
    resync_shadow();
    $display("%s: drained at cycle %0d", name, cycle);
  endtask

  task automatic clear_ring_stats();
    ring_rd_done = 0;
    ring_wr_done = 0;
    ring_overlapped = 0;
    ring_rd_wait_max = 0;
    ring_wr_wait_max = 0;
  endtask

  // Every ring transfer of the phase started while job traffic was open and
  // ended within the bound
  task automatic check_ring(input string name, input int transfers);
    $display("%s: %0d descriptor reads, %0d status writes, longest %0d and %0d cycles", name,
             ring_rd_done, ring_wr_done, ring_rd_wait_max, ring_wr_wait_max);
    if (ring_rd_done + ring_wr_done != transfers || ring_overlapped != transfers) begin
      $fatal(1, "%s: %0d ring transfers, %0d beside job traffic, expected %0d", name,
             ring_rd_done + ring_wr_done, ring_overlapped, transfers);
    end
    if (ring_rd_wait_max > RING_WAIT_LIMIT || ring_wr_wait_max > RING_WAIT_LIMIT) begin
      $fatal(1, "%s: a ring transfer took more than %0d cycles", name, RING_WAIT_LIMIT);
    end
    checks++;
  endtask

  // Ring slots 0 to 127 answer SLVERR and 128 to 191 DECERR, on every
  // descriptor beat and on the status beat. Slots 256 to 319 fail on the
  // last descriptor beat alone.
  task automatic set_ring_errors();
    ring_windows.delete();
    ring_windows.push_back('{lo: RING_RD_BEAT, hi: RING_RD_BEAT + 4 * 128, resp: 2'b10});
    ring_windows.push_back('{lo: RING_RD_BEAT + 4 * 128, hi: RING_RD_BEAT + 4 * 192, resp: 2'b11
                           });
    ring_windows.push_back('{lo: RING_WR_BEAT, hi: RING_WR_BEAT + 4 * 128, resp: 2'b10});
    ring_windows.push_back('{lo: RING_WR_BEAT + 4 * 128, hi: RING_WR_BEAT + 4 * 192, resp: 2'b11
                           });
    for (int slot = 256; slot < 320; slot++) begin
      ring_windows.push_back('{lo: RING_RD_BEAT + 4 * slot + 2, hi: RING_RD_BEAT + 4 * slot + 3,
                             resp: 2'($urandom_range(3, 2))});
    end
  endtask

  // Ring traffic starts at the falling edge, after the job clients have
  // taken their start counts
  task automatic start_ring(input int reads, input int writes);
    @(negedge clk);
    ring_rd_left = reads;
    ring_wr_left = writes;
  endtask

  task automatic wait_ring_quiet(input string name);
    int waited;
    waited = 0;
    do begin
      @(negedge clk);
      if (++waited > PHASE_LIMIT) $fatal(1, "%s: ring transfers never finished", name);
    end while (!ring_quiet());
  endtask

  `include "sn_tb_seed.sv"

  initial begin
    real rate;
    longint span;
    seed_random(20261220);
    for (int i = 0; i < RING_WR_BEAT; i++) begin
      mem[i] = {$urandom, $urandom, $urandom, $urandom};
      shadow[i] = mem[i];
    end

    // The ring regions get a fixed pattern, so the draws of the job phases
    // stay those of a run without ring clients
    for (int i = RING_WR_BEAT; i < MEM_BEATS; i++) begin
      for (int w = 0; w < 4; w++) mem[i][32*w+:32] = 32'(4 * i + w) * 32'h9e37_79b9;
      shadow[i] = mem[i];
    end
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Plain traffic
    set_bus(1, 20, 100, 100);
    run_phase("short latency", 20, 10);

    set_bus(1, 150, 70, 70);
    run_phase("random latency and backpressure", 40, 20);

    set_bus(150, 150, 50, 60);
    rd_gap_max   = 0;
    wr_valid_pct = 60;
    run_phase("fixed 150 with backpressure", 30, 15);
    rd_gap_max   = 4;
    wr_valid_pct = 100;

    // Read errors
    set_bus(1, 150, 80, 80);
    slv_lo = 100;
    slv_hi = 140;
    dec_lo = 2000;
    dec_hi = 2003;
    run_phase("read errors", 30, 0);
    if (checks == 0) $fatal(1, "no checks");

    // Write errors
    slv_lo = WR_BASE_BEAT + 50;
    slv_hi = WR_BASE_BEAT + 300;
    dec_lo = WR_BASE_BEAT + WR_REGION_BEATS + 1000;
    dec_hi = WR_BASE_BEAT + WR_REGION_BEATS + 1200;
    run_phase("write errors", 0, 25);
    slv_lo = 0;
    slv_hi = 0;
    dec_lo = 0;
    dec_hi = 0;

    // Logits rows and token writes with slow B, half of the row region
    // answering SLVERR
    set_bus(200, 240, 100, 100);
    slv_lo = WR_BASE_BEAT + WR_REGION_BEATS;
    slv_hi = slv_lo + WR_REGION_BEATS / 2;
    wr_fixed_beats = 40;
    wr_token_pct = 60;
    clear_reports();
    run_phase("row errors with slow B", 0, 12);
    if (row_last_reports != 12 || failed_reports == 0 || token_reports == 0)
      $fatal(
          1,
          "row errors: %0d rows, %0d tokens, %0d failed",
          row_last_reports,
          token_reports,
          failed_reports
      );
    slv_lo = 0;
    slv_hi = 0;
    wr_fixed_beats = 0;
    wr_token_pct = 30;

    // Token write queued behind a row whose first burst waits on a stalled AW.
    // The flush drops the token and the rest of the row, and only the
    // presented burst is reported.
    begin
      int unsigned token_beat;
      logic [127:0] token_old;
      set_bus(1, 20, 100, 100);
      aw_ready_pct = 0;
      wr_fixed_beats = 20;
      wr_page_pct = 0;
      wr_token_pct = 100;
      clear_reports();
      start_write_clients(0, 1, 0);
      wait_written(1);
      start_write_clients(1, 0, 0);
      wait_written(0);
      repeat (10) @(posedge clk);
      if (!awvalid || wr_open[0].size() != 1) $fatal(1, "stalled AW: nothing presented");
      token_beat = wr_open[0][0].next;
      token_old  = mem[token_beat];
      pulse_flush();
      repeat (30) @(posedge clk);
      aw_ready_pct = 100;
      wait_quiet("token queued at a flush");
      if (token_reports != 0 || row_reports != 1 || row_last_reports != 0)
        $fatal(1, "queued token: %0d token and %0d row reports", token_reports, row_reports);
      if (mem[token_beat] !== token_old) $fatal(1, "a dropped token write reached memory");
      resync_shadow();
      checks++;

      // A token whose address is already presented goes out and is answered
      aw_ready_pct = 0;
      clear_reports();
      start_write_clients(1, 0, 0);
      wait_written(0);
      repeat (10) @(posedge clk);
      if (!awvalid || awlen != 0) $fatal(1, "stalled AW: token not presented");
      pulse_flush();
      repeat (30) @(posedge clk);
      aw_ready_pct = 100;
      wait_quiet("token presented at a flush");
      if (token_reports != 1 || failed_reports != 0)
        $fatal(1, "presented token: %0d reports", token_reports);
      check_memory("token presented at a flush");
      wr_fixed_beats = 0;
      wr_page_pct = 30;
      wr_token_pct = 30;
      $display("token writes at a flush behind a stalled AW: done at cycle %0d", cycle);
    end

    // Flush with many bursts waiting for a slow B, some of them answered
    // SLVERR. Every one is answered and reported before wr_idle.
    set_bus(300, 300, 100, 100);
    slv_lo = WR_BASE_BEAT + WR_REGION_BEATS;
    slv_hi = slv_lo + WR_REGION_BEATS / 2;
    wr_fixed_beats = 20;
    wr_token_pct = 50;
    clear_reports();
    start_write_clients(8, 8, 0);
    begin
      int waited;
      waited = 0;
      while (reported_in_flight() < 8) begin
        @(negedge clk);
        if (++waited > PHASE_LIMIT) $fatal(1, "bursts never in flight");
      end
    end
    pulse_flush();
    wait_quiet("flush with slow B");
    if (token_reports + row_reports < 8)
      $fatal(1, "slow B: only %0d reports", token_reports + row_reports);
    resync_shadow();
    slv_lo = 0;
    slv_hi = 0;
    wr_fixed_beats = 0;
    wr_token_pct = 30;
    $display("flush with slow B: %0d reports, %0d failed, done at cycle %0d",
             token_reports + row_reports, failed_reports, cycle);

    // Flush in mid-traffic, each followed by a clean transfer
    set_bus(1, 150, 70, 70);
    interrupt_phase("flush early", 0, 40);
    run_phase("after flush early", 10, 5);
    interrupt_phase("flush late", 0, 700);
    run_phase("after flush late", 10, 5);
    set_bus(150, 150, 100, 100);
    interrupt_phase("flush at full rate", 0, 400);
    run_phase("after flush at full rate", 10, 5);

    // Reset in mid-traffic
    set_bus(1, 150, 70, 70);
    interrupt_phase("reset", 1, 500);
    run_phase("after reset", 10, 5);

    // Throughput, one long stream
    set_bus(150, 150, 100, 100);
    rd_fixed_words = (1 << DMA_WORDS_W) - 1;
    for (int c = 0; c < RD_CLIENTS; c++) start_reads[c] = 0;
    for (int c = 0; c < WR_CLIENTS; c++) start_writes[c] = 0;
    start_reads[1] = 1;
    @(posedge clk);
    start_q <= 1'b1;
    @(posedge clk);
    start_q <= 1'b0;
    wait_quiet("long stream");
    span = rd_last_beat - rd_first_take + 1;
    rate = real'(rd_beats_seen) / real'(span);
    $display("long stream: %0d beats in %0d cycles, %f beats per cycle", rd_beats_seen, span, rate);
    if (rate < 0.95) $fatal(1, "long stream below 0.95 beats per cycle");
    checks++;

    // Throughput, four clients with 2000-word requests
    rd_fixed_words = 2000;
    rd_gap_max = 0;
    start(25, 0);
    wait_quiet("four streams");
    span = rd_last_beat - rd_first_take + 1;
    rate = real'(rd_beats_seen) / real'(span);
    $display("four streams: %0d client beats in %0d cycles, %f per cycle", rd_beats_seen, span,
             rate);
    if (rate < 0.95) $fatal(1, "four streams below 0.95 beats per cycle");
    rd_fixed_words = 0;

    // Write rate, one client
    wr_fixed_beats = 4000;
    for (int c = 0; c < RD_CLIENTS; c++) start_reads[c] = 0;
    for (int c = 0; c < WR_CLIENTS; c++) start_writes[c] = 0;
    start_writes[2] = 1;
    @(posedge clk);
    start_q <= 1'b1;
    @(posedge clk);
    start_q <= 1'b0;
    wait_quiet("write stream");
    check_memory("write stream");
    span = wr_last_beat - wr_first_take + 1;
    $display("write stream: 4000 beats taken in %0d cycles", span);
    wr_fixed_beats = 0;

    // Ring transfers beside four full read streams and job writes
    set_bus(150, 150, 100, 100);
    rd_fixed_words = 2000;
    rd_gap_max = 0;
    ring_gap_max = 150;
    clear_ring_stats();
    start(25, 12);
    start_ring(40, 40);
    wait_quiet("ring beside job streams");
    check_memory("ring beside job streams");
    check_ring("ring beside job streams", 80);
    rd_fixed_words = 0;
    rd_gap_max = 4;

    // Status writes beside job writers that stall in the middle of a burst
    wr_valid_pct = 3;
    wr_fixed_beats = 48;
    clear_ring_stats();
    start_write_clients(4, 4, 4);
    start_ring(30, 30);
    wait_quiet("ring beside slow writers");
    check_memory("ring beside slow writers");
    check_ring("ring beside slow writers", 60);
    wr_valid_pct   = 100;
    wr_fixed_beats = 0;

    // Ring errors among job read errors, then among job write errors
    begin
      int job_errors;
      int ring_errors;
      set_bus(1, 150, 80, 80);
      set_ring_errors();
      ring_gap_max = 60;
      for (int pass = 0; pass < 2; pass++) begin
        string name;
        name = (pass == 0) ? "ring and job read errors" : "ring and job write errors";
        if (pass == 0) begin
          slv_lo = 100;
          slv_hi = 140;
          dec_lo = 2000;
          dec_hi = 2003;
        end else begin
          slv_lo = WR_BASE_BEAT;
          slv_hi = WR_BASE_BEAT + WR_REGION_BEATS / 2;
          dec_lo = WR_BASE_BEAT + WR_REGION_BEATS + 1000;
          dec_hi = WR_BASE_BEAT + WR_REGION_BEATS + 3000;
        end
        job_errors  = job_err_reports;
        ring_errors = ring_rd_err_reports + ring_wr_err_reports;
        clear_ring_stats();
        start(30, 15);
        start_ring(50, 50);
        wait_quiet(name);
        check_memory(name);
        $display("%s: %0d job errors, %0d ring errors, done at cycle %0d", name,
                 job_err_reports - job_errors,
                 ring_rd_err_reports + ring_wr_err_reports - ring_errors, cycle);
        if (job_err_reports == job_errors || ring_rd_err_reports + ring_wr_err_reports == ring_errors)
          $fatal(1, "%s: no errors of one kind", name);
      end
      if (ring_rd_err_reports == 0 || ring_wr_err_reports == 0 || ring_resp_failed == 0)
        $fatal(
            1,
            "ring errors: %0d read, %0d write, %0d failed responses",
            ring_rd_err_reports,
            ring_wr_err_reports,
            ring_resp_failed
        );
      slv_lo = 0;
      slv_hi = 0;
      dec_lo = 0;
      dec_hi = 0;
    end

    // A descriptor read error and a status write error in one cycle. The
    // write starts at every offset around the read, and one offset makes the
    // two errors meet in the merge.
    begin
      int holds;
      set_bus(20, 20, 100, 100);
      holds = ring_err_holds;
      for (int offset = -12; offset <= 12; offset++) begin
        @(negedge clk);
        if (offset < 0) ring_wr_slot_next = 130;
        else ring_rd_slot_next = 5;
        repeat ((offset < 0) ? -offset : offset) @(negedge clk);
        if (offset < 0) ring_rd_slot_next = 5;
        else ring_wr_slot_next = 130;
        wait_ring_quiet("ring errors in one cycle");
      end
      wait_quiet("ring errors in one cycle");
      $display("ring errors in one cycle: %0d held, done at cycle %0d", ring_err_holds - holds,
               cycle);
      if (ring_err_holds == holds) $fatal(1, "no ring read and write errors met");
      ring_windows.delete();
    end

    // Flush while job traffic runs and the ring clients have finished
    set_bus(1, 150, 70, 70);
    ring_gap_max = 20;
    start(30, 20);
    start_ring(10, 10);
    wait_ring_quiet("flush after ring transfers");
    if (!job_busy()) $fatal(1, "job traffic ended before the flush");
    pulse_flush();
    wait_quiet("flush after ring transfers");
    resync_shadow();
    clear_ring_stats();
    start(10, 5);
    start_ring(10, 10);
    wait_quiet("ring after a flush");
    check_memory("ring after a flush");
    check_perf("ring after a flush");
    if (ring_rd_done != 10 || ring_wr_done != 10) $fatal(1, "ring after a flush: transfers lost");
    $display("ring after a flush: done at cycle %0d", cycle);

    // Reset with ring transfers open
    start_ring(30, 30);
    interrupt_phase("reset with ring traffic", 1, 500);
    clear_ring_stats();
    start(10, 5);
    start_ring(10, 10);
    wait_quiet("ring after reset");
    check_memory("ring after reset");
    if (ring_rd_done != 10 || ring_wr_done != 10) $fatal(1, "ring after reset: transfers lost");
    $display("ring after reset: done at cycle %0d", cycle);

    // Traffic sources on errors and reports. First sparse error windows in
    // the read region and in every write region, then short requests whose
    // every beat fails, so read and write errors meet in the merge and some
    // write errors are dropped.
    begin
      set_bus(1, 40, 90, 90);
      wr_token_pct = 50;
      job_windows.delete();
      job_windows.push_back('{lo: 200, hi: 600, resp: 2'b10});
      job_windows.push_back('{lo: 3000, hi: 3200, resp: 2'b11});
      for (int c = 0; c < WR_CLIENTS; c++) begin
        int unsigned base;
        base = WR_BASE_BEAT + c * WR_REGION_BEATS;
        job_windows.push_back('{lo: base + 500, hi: base + 900, resp: 2'b10});
        job_windows.push_back('{lo: base + 2500, hi: base + 2700, resp: 2'b11});
      end
      clear_reports();
      run_phase("tagged errors", 60, 40);

      set_bus(1, 20, 100, 100);
      job_windows.delete();
      job_windows.push_back('{lo: 0, hi: RD_BYTES / 16, resp: 2'b10});
      job_windows.push_back('{lo: WR_BASE_BEAT, hi: WR_BASE_BEAT + WR_REGION_BEATS, resp: 2'b11
                            });
      job_windows.push_back('{lo: WR_BASE_BEAT + WR_REGION_BEATS, hi: RING_WR_BEAT, resp: 2'b10
                            });
      rd_short_pct   = 100;
      wr_fixed_beats = 1;
      run_phase("every job beat failing", 60, 60);
      job_windows.delete();
      rd_short_pct   = 30;
      wr_fixed_beats = 0;
      wr_token_pct   = 30;

      $display("sources of read errors %0d/%0d/%0d, write errors %0d/%0d/%0d, reports %0d/%0d/%0d",
               rd_err_src_seen[SRC_SHARED], rd_err_src_seen[SRC_SEQ0], rd_err_src_seen[SRC_SEQ1],
               wr_err_src_seen[SRC_SHARED], wr_err_src_seen[SRC_SEQ0], wr_err_src_seen[SRC_SEQ1],
               report_src_seen[SRC_SHARED], report_src_seen[SRC_SEQ0], report_src_seen[SRC_SEQ1]);
      $display("write errors held behind a read error %0d, dropped %0d", err_holds, err_drops);
      for (int src = 0; src < 3; src++) begin
        if (rd_err_src_seen[src] == 0 || wr_err_src_seen[src] == 0 || report_src_seen[src] == 0)
          $fatal(1, "no read error, write error or report from source %0d", src);
      end
      if (err_holds == 0 || err_drops == 0) $fatal(1, "read and write errors never met");
    end
    check_perf("end");

    $display("%0d checks", checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
