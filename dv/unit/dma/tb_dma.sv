// Unit testbench for sn_dma with a randomized AXI4 memory model
module tb_dma;
  import sn_pkg::*;

  localparam int MEM_BEATS = 16384;
  localparam int RD_BYTES = 65536;
  localparam int WR_BASE_BEAT = 4096;
  localparam int WR_REGION_BEATS = 4096;
  localparam int RD_CLIENTS = 4;
  localparam int WR_CLIENTS = 3;
  localparam longint CYCLE_LIMIT = 64'd4_000_000;
  localparam int PHASE_LIMIT = 400_000;

  typedef struct {
    int unsigned addr;
    int unsigned beat;
    int len;
    longint due;
    logic [1:0] resp;
  } burst_t;

  typedef struct packed {
    logic [127:0] data;
    logic last;
    logic err;
  } expect_t;

  typedef struct packed {
    code_e code;
    logic [31:0] addr;
  } err_event_t;

  // Open write requests per client, in beats, and the response report that
  // each burst of a token or row request must produce
  typedef struct {
    int unsigned next;
    int unsigned stop;
    bit token;
    bit row;
    bit flushed;
  } wr_open_t;

  typedef struct packed {
    logic token;
    logic row;
    logic last;
    logic ok;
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

  // Client-side arrays
  logic [RD_CLIENTS-1:0] rd_req_valid;
  logic [RD_CLIENTS-1:0] rd_req_ready;
  logic [RD_CLIENTS-1:0][31:0] rd_req_addr;
  logic [RD_CLIENTS-1:0][DMA_WORDS_W-1:0] rd_req_words;
  logic [RD_CLIENTS-1:0] rd_data_valid;
  logic [RD_CLIENTS-1:0][127:0] rd_data;
  logic [RD_CLIENTS-1:0] rd_data_last;
  logic [RD_CLIENTS-1:0] rd_data_err;

  logic [WR_CLIENTS-1:0] wr_req_valid;
  logic [WR_CLIENTS-1:0] wr_req_ready;
  logic [WR_CLIENTS-1:0][31:0] wr_req_addr;
  logic [WR_CLIENTS-1:0][DMA_BEATS_W-1:0] wr_req_beats;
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
  assign rd_wld.req_valid = rd_req_valid[1];
  assign rd_wld.req_addr = rd_req_addr[1];
  assign rd_wld.req_words = rd_req_words[1];
  assign rd_head.req_valid = rd_req_valid[2];
  assign rd_head.req_addr = rd_req_addr[2];
  assign rd_head.req_words = rd_req_words[2];
  assign rd_spm.req_valid = rd_req_valid[3];
  assign rd_spm.req_addr = rd_req_addr[3];
  assign rd_spm.req_words = rd_req_words[3];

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
  assign wr_cmd.data_valid = wr_data_valid[0];
  assign wr_cmd.data = wr_data[0];
  assign wr_cmd.strb = wr_strb[0];
  assign wr_cmd.data_last = wr_data_last[0];
  assign wr_head.req_valid = wr_req_valid[1];
  assign wr_head.req_addr = wr_req_addr[1];
  assign wr_head.req_beats = wr_req_beats[1];
  assign wr_head.data_valid = wr_data_valid[1];
  assign wr_head.data = wr_data[1];
  assign wr_head.strb = wr_strb[1];
  assign wr_head.data_last = wr_data_last[1];
  assign wr_spm.req_valid = wr_req_valid[2];
  assign wr_spm.req_addr = wr_req_addr[2];
  assign wr_spm.req_beats = wr_req_beats[2];
  assign wr_spm.data_valid = wr_data_valid[2];
  assign wr_spm.data = wr_data[2];
  assign wr_spm.strb = wr_strb[2];
  assign wr_spm.data_last = wr_data_last[2];

  assign wr_req_ready = {wr_spm.req_ready, wr_head.req_ready, wr_cmd.req_ready};
  assign wr_data_ready = {wr_spm.data_ready, wr_head.data_ready, wr_cmd.data_ready};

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
      .wr_cmd(wr_cmd.dma),
      .wr_head(wr_head.dma),
      .wr_spm(wr_spm.dma)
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
  err_event_t err_q[$];
  wr_open_t wr_open[WR_CLIENTS][$];
  report_t report_q[$];
  int token_reports = 0;
  int row_reports = 0;
  int row_last_reports = 0;
  int failed_reports = 0;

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
    return 2'b00;
  endfunction

  function automatic code_e code_for(input logic [1:0] resp);
    return resp[0] ? CODE_AXI_DECERR : CODE_AXI_SLVERR;
  endfunction

  function automatic longint latency();
    return longint'($urandom_range(lat_max, lat_min));
  endfunction

  // A write response must answer the next burst of its client's oldest open
  // request. Requests cut short by a flush are skipped.
  task automatic note_response(input burst_t burst);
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
    report.token = wr_open[c][0].token;
    report.row = wr_open[c][0].row;
    report.last = (wr_open[c][0].next == wr_open[c][0].stop);
    report.ok = !burst.resp[1];
    if (report.token || report.row) report_q.push_back(report);
    if (report.last) void'(wr_open[c].pop_front());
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
        burst.beat = (araddr >> 4) % MEM_BEATS;
        burst.len  = int'(arlen);
        burst.due  = cycle + latency();
        if (burst.due < last_r_due) burst.due = last_r_due;
        last_r_due = burst.due;
        burst.resp = 2'b00;
        ar_q.push_back(burst);
      end
      arready <= chance(ar_ready_pct);

      // Read data
      if (rvalid && rready) begin
        r_beats++;
        // Only the first error beat of a burst is reported
        if (rresp[1] && !r_err_seen) begin
          err_q.push_back('{code: code_for(rresp), addr: ar_q[0].addr});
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
        for (int i = 0; i <= burst.len; i++) begin
          if (burst.resp == 2'b00) burst.resp = resp_for((burst.beat + i) % MEM_BEATS);
        end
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
        if (burst.resp[1]) err_q.push_back('{code: code_for(burst.resp), addr: burst.addr});
        note_response(burst);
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
      err_q.delete();
      after_flush <= 1'b0;
      r_beats = 0;
      w_beats = 0;
      perf_r_beats = 0;
      perf_w_beats = 0;
    end else begin
      if (ctl.err) begin
        if (err_q.size() == 0) $fatal(1, "unexpected err at cycle %0d", cycle);
        expected = err_q.pop_front();
        if (ctl.err_code != expected.code || ctl.err_addr != expected.addr) begin
          $fatal(1, "err mismatch: got %0d %h, expected %0d %h", ctl.err_code, ctl.err_addr,
                 expected.code, expected.addr);
        end
        checks++;
      end
      if (perf.rd_beat) perf_r_beats++;
      if (perf.wr_beat) perf_w_beats++;

      // Response reports, settled before wr_idle
      if (ctl.resp_token || ctl.resp_row) begin
        report_t want;
        if (report_q.size() == 0) $fatal(1, "response report without a response at %0d", cycle);
        want = report_q.pop_front();
        if ({ctl.resp_token, ctl.resp_row, ctl.resp_last, ctl.resp_ok} != want) begin
          $fatal(1, "report %b%b%b%b at cycle %0d, want %b", ctl.resp_token, ctl.resp_row,
                 ctl.resp_last, ctl.resp_ok, cycle, want);
        end
        token_reports += int'(want.token);
        row_reports += int'(want.row);
        row_last_reports += int'(want.row && want.last);
        failed_reports += int'(!want.ok);
        checks++;
      end
      if (ctl.wr_idle && report_q.size() != 0) $fatal(1, "wr_idle with a report due at %0d", cycle);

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
  expect_t rd_expect[RD_CLIENTS][$];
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
          beat = (byte_addr >> 4) % MEM_BEATS;
          e.data[32*w+:32] = mem[beat][32*((byte_addr>>2)%4)+:32];
          if (resp_for(beat) != 2'b00) e.err = 1'b1;
        end
      end
      e.last = (k == beats - 1);
      rd_expect[c].push_back(e);
    end
  endtask

  task automatic pick_read(output int unsigned addr, output int unsigned words);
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
          if (rd_first_take < 0) rd_first_take = cycle;
          rd_req_valid[c] <= 1'b0;
          rd_gap[c] = $urandom_range(rd_gap_max, 0);
        end else if (!rd_req_valid[c] && rd_left[c] > 0) begin
          if (rd_gap[c] > 0) begin
            rd_gap[c]--;
          end else begin
            pick_read(addr, words);
            rd_req_valid[c] <= 1'b1;
            rd_req_addr[c]  <= addr;
            rd_req_words[c] <= DMA_WORDS_W'(words);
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
                                   token: (c == 0) && wr_token_q, row: (c == 1), flushed: 1'b0});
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

  // Test sequence helpers
  function automatic bit all_quiet();
    bit quiet;
    quiet = ctl.rd_idle && ctl.wr_idle && !rvalid && !bvalid && ar_q.size() == 0 &&
        aw_q.size() == 0 && b_q.size() == 0 && rd_req_valid == '0 && wr_req_valid == '0 &&
        report_q.size() == 0;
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
    if (!all_quiet() || err_q.size() != 0) $fatal(1, "%s: not quiet at the end", name);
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

  `include "sn_tb_seed.sv"

  initial begin
    real rate;
    longint span;
    seed_random(20261220);
    for (int i = 0; i < MEM_BEATS; i++) begin
      mem[i] = {$urandom, $urandom, $urandom, $urandom};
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
    check_perf("end");

    $display("%0d checks", checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
