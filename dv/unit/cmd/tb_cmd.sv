// Sequencer testbench: two rings, DMA and memory models, behavioural units and
// an operation list built here from the job loop
module tb_cmd;
  import sn_pkg::*;

  localparam int C_CAP = 128;
  localparam int H_CAP = 4;
  localparam int F_CAP = 336;
  localparam int P_ROPE_CAP = 128;
  localparam int FFN_ROWS = ffn_block_rows(C_CAP, HEAD_DIM * H_CAP, F_CAP);
  localparam int RING_SIZE = 8;
  localparam logic [31:0] RING_BASE = 32'h0001_0000;
  localparam logic [31:0] RING1_BASE = 32'h0001_8000;
  localparam int MAX_LATENCY = 40;
  localparam int ABORT_LIMIT = 2000;

  typedef struct {
    int mode;
    int kv_en;
    int layers;
    int heads;
    int ffn;
    int vocab;
    int window;
    int p_rope;
    int prompt;
    int count;
    int unsigned image;
    int unsigned tokens;
    int unsigned logits;
    int unsigned kv;
    int unsigned random;
    int unsigned save;
    int unsigned seq1;
    int prompt1;
    int count1;
    int unsigned tokens1;
    int unsigned logits1;
    int unsigned kv1;
    int unsigned random1;
  } desc_t;

  typedef struct {
    int code;
    int unsigned detail;
    bit ring_err;
    longint cycle;
  } completion_t;

  typedef int int_list_t[$];

  logic clk;
  logic rst_n;
  longint cycle;
  int checks;

  sn_ring_if ring0 ();
  sn_ring_if ring1 ();
  sn_perf_if perf ();
  sn_job_if job ();
  sn_dma_ctl_if dma_ctl ();
  sn_dma_rd_if dma_rd ();
  sn_dma_wr_if dma_wr ();
  sn_dma_rd_if dma_rd_ring ();
  sn_dma_wr_if dma_wr_ring ();
  sn_op_if op_wld ();
  sn_op_if op_tmx ();
  sn_op_if op_nrm ();
  sn_op_if op_att ();
  sn_op_if op_head ();
  sn_op_if op_spm ();
  sn_sink_if sink_ffn ();
  sn_sink_if sink_kv ();

  sn_cmd #(
      .C_CAP(C_CAP),
      .H_CAP(H_CAP),
      .F_CAP(F_CAP),
      .P_ROPE_CAP(P_ROPE_CAP)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .ring0(ring0.cmd),
      .ring1(ring1.cmd),
      .perf(perf.cmd),
      .job(job.cmd),
      .dma_ctl(dma_ctl.cmd),
      .dma_rd(dma_rd.client),
      .dma_wr(dma_wr.client),
      .dma_rd_ring(dma_rd_ring.client),
      .dma_wr_ring(dma_wr_ring.client),
      .op_wld(op_wld.cmd),
      .op_tmx(op_tmx.cmd),
      .op_nrm(op_nrm.cmd),
      .op_att(op_att.cmd),
      .op_head(op_head.cmd),
      .op_spm(op_spm.cmd),
      .sink_ffn(sink_ffn.cmd),
      .sink_kv(sink_kv.cmd)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always_ff @(posedge clk) cycle <= rst_n ? cycle + 1 : 0;

  // Memory, byte addressed
  logic [7:0] mem[int unsigned];

  function automatic logic [7:0] mem_byte(input int unsigned addr);
    return mem.exists(addr) ? mem[addr] : 8'h00;
  endfunction

  function automatic logic [31:0] mem_word(input int unsigned addr);
    return {mem_byte(addr + 3), mem_byte(addr + 2), mem_byte(addr + 1), mem_byte(addr)};
  endfunction

  task automatic put_word(input int unsigned addr, input logic [31:0] value);
    for (int i = 0; i < 4; i++) mem[addr+i] = value[8*i+:8];
  endtask

  task automatic put_token(input int unsigned addr, input int token);
    mem[addr]   = token[7:0];
    mem[addr+1] = token[15:8];
  endtask

  // Ring registers as sn_csr keeps them, both rings of the same size
  logic [RINGS-1:0] ring_enable;
  logic [RINGS-1:0] ring_abort;
  logic [RINGS-1:0] ring_layer_switch;
  logic [15:0] ring_tail[RINGS];
  logic [15:0] ring_head[RINGS];
  logic [RINGS-1:0] ring_busy;
  logic [RINGS-1:0] ring_complete;
  code_e ring_complete_code[RINGS];
  logic [31:0] ring_complete_detail[RINGS];
  logic [RINGS-1:0] ring_complete_ring_err;

  function automatic logic [31:0] ring_base(input int ring);
    return (ring == 0) ? RING_BASE : RING1_BASE;
  endfunction

  // Ring of a slot address, or -1
  function automatic int ring_of(input int unsigned addr);
    for (int r = 0; r < RINGS; r++) begin
      if (addr >= ring_base(r) && addr < ring_base(r) + 64 * RING_SIZE) return r;
    end
    return -1;
  endfunction

  assign ring0.enable = ring_enable[0];
  assign ring0.abort = ring_abort[0];
  assign ring0.layer_switch = ring_layer_switch[0];
  assign ring0.tail = ring_tail[0];
  assign ring0.head = ring_head[0];
  assign ring0.base = RING_BASE[31:6];
  assign ring0.size = 16'(RING_SIZE);
  assign ring_busy[0] = ring0.busy;
  assign ring_complete[0] = ring0.complete;
  assign ring_complete_code[0] = ring0.complete_code;
  assign ring_complete_detail[0] = ring0.complete_detail;
  assign ring_complete_ring_err[0] = ring0.complete_ring_err;

  assign ring1.enable = ring_enable[1];
  assign ring1.abort = ring_abort[1];
  assign ring1.layer_switch = ring_layer_switch[1];
  assign ring1.tail = ring_tail[1];
  assign ring1.head = ring_head[1];
  assign ring1.base = RING1_BASE[31:6];
  assign ring1.size = 16'(RING_SIZE);
  assign ring_busy[1] = ring1.busy;
  assign ring_complete[1] = ring1.complete;
  assign ring_complete_code[1] = ring1.complete_code;
  assign ring_complete_detail[1] = ring1.complete_detail;
  assign ring_complete_ring_err[1] = ring1.complete_ring_err;

  always_ff @(posedge clk) begin
    for (int r = 0; r < RINGS; r++) begin
      if (!rst_n) ring_head[r] <= '0;
      else if (ring_complete[r]) ring_head[r] <= 16'((ring_head[r] + 1) % RING_SIZE);
    end
  end

  completion_t completions[RINGS][4096];
  int completed[RINGS];
  int completions_read[RINGS];
  always_ff @(posedge clk) begin
    for (int r = 0; r < RINGS; r++) begin
      if (!rst_n) begin
        completed[r] <= 0;
      end else if (ring_complete[r]) begin
        completions[r][completed[r]] <= '{
            int'(ring_complete_code[r]),
            ring_complete_detail[r],
            ring_complete_ring_err[r],
            cycle
        };
        completed[r] <= completed[r] + 1;
      end
    end
  end

  // Status writes. Each completion follows exactly one status write to the
  // slot it ends, and that write has had its response by then. Responses
  // come back in issue order, so a queue names the ring of each.
  int status_open[RINGS];
  int status_answered[RINGS];
  int status_order[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      status_order.delete();
      for (int r = 0; r < RINGS; r++) begin
        status_open[r] = 0;
        status_answered[r] = 0;
      end
    end else begin
      if (dma_wr_ring.req_valid && dma_wr_ring.req_ready) begin
        int r;
        r = ring_of(dma_wr_ring.req_addr);
        if (r >= 0) begin
          status_order.push_back(r);
          status_open[r]++;
        end
      end
      if (dma_ctl.ring_wr_resp) begin
        int r;
        if (status_order.size() == 0) $fatal(1, "ring write response without a status write");
        r = status_order.pop_front();
        status_open[r]--;
        status_answered[r]++;
      end
      for (int r = 0; r < RINGS; r++) begin
        if (ring_complete[r]) begin
          if (status_open[r] != 0 || status_answered[r] != 1)
            $fatal(
                1,
                "ring %0d completes with %0d status writes answered and %0d open",
                r,
                status_answered[r],
                status_open[r]
            );
          status_answered[r] = 0;
        end
      end
    end
  end

  // Per-job counters, cleared by the test sequence between jobs
  logic count_clear;

  // DMA model. Both read clients share one in-order queue and both write
  // clients one burst queue, as the single AXI ID of sn_dma gives.
  typedef struct {
    int unsigned addr;
    int words;
    longint due;
    bit reported;
    bit dropped;
    bit ring;
    src_e src;
  } rd_req_t;

  typedef struct {
    int unsigned addr;
    int beats;
    int taken;
    int session;
    src_e src;
  } wr_req_t;

  // A write burst as the bus sees it. Token and row bursts name their item,
  // the token or logits row they belong to, in the order the job wrote them.
  // The session of a status write is its ring.
  typedef enum int {
    KIND_STATUS,
    KIND_TOKEN,
    KIND_ROW
  } kind_e;

  typedef enum int {
    ITEM_PENDING,
    ITEM_OK,
    ITEM_FAILED,
    ITEM_DROPPED
  } item_e;

  typedef struct {
    int unsigned addr;
    int beats;
    bit last;
    kind_e kind;
    int session;
    int item;
    logic [BEAT_W-1:0] data;
    logic [BEAT_BYTES-1:0] strb;
    bit bad;
    longint due;
    src_e src;
  } burst_t;

  rd_req_t rd_queue[$];
  wr_req_t wr_queue[$];
  wr_req_t wr_ring_queue[$];
  burst_t queued[$];
  burst_t issued[$];
  item_e token_items[RINGS][$];
  int token_seqs[RINGS][$];
  item_e row_items[RINGS][$];
  longint last_b_due;
  longint spill_writes[$];
  longint save_writes[$];
  int save_owner[$];
  int rd_beat;
  int rd_count;
  logic wr_idle_q;
  logic rd_ready_q;
  logic wr_ready_q;
  logic data_ready_q;
  logic ring_rd_ready_q;
  logic ring_wr_ready_q;
  logic ring_data_ready_q;
  int unsigned rd_err_lo;
  int unsigned rd_err_hi;
  int unsigned wr_err_lo;
  int unsigned wr_err_hi;
  code_e rd_err_code;
  code_e wr_err_code;
  int rd_reqs;
  int wr_reqs;
  int unsigned rd_log_addr[$];
  int rd_log_words[$];
  int flushes;
  int ring_reads[RINGS];
  int block_reads[RINGS];
  int ring_writes[RINGS];
  int unsigned last_desc_addr[RINGS];
  int last_desc_words[RINGS];

  // Bus knobs. A stalled AW keeps bursts queued, and a flush drops the queued
  // ones unless flush_keeps_queued is set. rd_beat_gap holds each read beat
  // back by that many cycles after the one before it.
  bit aw_stall;
  int rd_beat_gap;
  bit flush_keeps_queued;
  int b_lat_min;
  int b_lat_max;

  op_t head_done_op;
  desc_t cur[RINGS];

  assign dma_rd.req_ready = rd_ready_q && !dma_ctl.flush;
  assign dma_wr.req_ready = wr_ready_q;
  assign dma_wr.data_ready = data_ready_q;
  assign dma_rd_ring.req_ready = ring_rd_ready_q;
  assign dma_wr_ring.req_ready = ring_wr_ready_q;
  assign dma_wr_ring.data_ready = ring_data_ready_q;
  assign dma_ctl.rd_idle = (rd_count == 0);
  assign dma_ctl.wr_idle = wr_idle_q && (spill_writes.size() == 0) && (save_writes.size() == 0);

  function automatic bit in_range(input int unsigned addr, input int unsigned lo,
                                  input int unsigned hi);
    return (addr >= lo) && (addr < hi);
  endfunction

  // Session of a job buffer address. Ring 1 jobs keep their buffers in a
  // window of their own, see make_desc.
  function automatic int session_of(input int unsigned addr);
    return in_range(addr, 32'h0060_0000, 32'h00a0_0000) ? 1 : 0;
  endfunction

  // Sequence 1 of a batched job keeps its buffers 512 KiB above those of
  // sequence 0, see make_batched
  function automatic src_e src_of(input int unsigned addr);
    return addr[19] ? SRC_SEQ1 : SRC_SEQ0;
  endfunction

  // Ring whose batched job has its sequence block at addr, or -1
  function automatic int block_ring(input int unsigned addr);
    for (int r = 0; r < RINGS; r++) begin
      if ((cur[r].mode == 3 || cur[r].mode == 4) && cur[r].seq1 == addr) return r;
    end
    return -1;
  endfunction

  // Session whose job is on the job bus
  int bus_session;
  assign bus_session = session_of(job.job.tokens_base);

  function automatic bit burst_bad(input int unsigned addr, input int beats);
    return (wr_err_lo < addr + 16 * beats) && (wr_err_hi > addr) && (wr_err_hi > wr_err_lo);
  endfunction

  // Job traffic of a session still open on the bus: reads not yet returned,
  // writes not yet answered. Descriptor reads and status writes do not count.
  function automatic int job_traffic(input int session);
    int n;
    n = 0;
    foreach (rd_queue[i]) if (!rd_queue[i].ring && session_of(rd_queue[i].addr) == session) n++;
    foreach (wr_queue[i]) if (wr_queue[i].session == session) n++;
    foreach (queued[i]) if (queued[i].kind != KIND_STATUS && queued[i].session == session) n++;
    foreach (issued[i]) if (issued[i].kind != KIND_STATUS && issued[i].session == session) n++;
    foreach (save_owner[i]) if (save_owner[i] == session) n++;
    return n;
  endfunction

  // Leading OK tokens or rows, which the status block counts
  function automatic int leading_ok(input item_e items[$]);
    int n;
    n = 0;
    while (n < items.size() && items[n] == ITEM_OK) n++;
    return n;
  endfunction

  // Leading OK tokens of one sequence of a session's batched job
  function automatic int leading_ok_seq(input int session, input int seq);
    int n;
    n = 0;
    foreach (token_items[session][i]) begin
      if (token_seqs[session][i] == seq) begin
        if (token_items[session][i] != ITEM_OK) break;
        n++;
      end
    end
    return n;
  endfunction

  function automatic int count_items(input item_e items[$], input item_e state);
    int n;
    n = 0;
    foreach (items[i]) if (items[i] == state) n++;
    return n;
  endfunction

  // A logits row goes out in bursts of up to 16 beats inside a 4 KiB page
  task automatic queue_row(input int unsigned addr, input int beats, input int session);
    burst_t burst;
    int room;
    burst = '{kind: KIND_STATUS, src: SRC_SHARED, default: 0};
    burst.kind = KIND_ROW;
    burst.session = session;
    burst.src = src_of(addr);
    burst.item = row_items[session].size();
    row_items[session].push_back(ITEM_PENDING);
    while (beats > 0) begin
      room = (4096 - addr % 4096) / 16;
      burst.addr = addr;
      burst.beats = (beats < 16) ? beats : 16;
      if (burst.beats > room) burst.beats = room;
      burst.last = (burst.beats == beats);
      burst.bad  = burst_bad(addr, burst.beats);
      queued.push_back(burst);
      addr += 16 * burst.beats;
      beats -= burst.beats;
    end
  endtask

  task automatic drop_item(input burst_t burst);
    if (burst.kind == KIND_TOKEN && token_items[burst.session][burst.item] == ITEM_PENDING)
      token_items[burst.session][burst.item] = ITEM_DROPPED;
    if (burst.kind == KIND_ROW && row_items[burst.session][burst.item] == ITEM_PENDING)
      row_items[burst.session][burst.item] = ITEM_DROPPED;
  endtask

  task automatic answer_item(input burst_t burst);
    item_e state;
    state = burst.bad ? ITEM_FAILED : (burst.last ? ITEM_OK : ITEM_PENDING);
    if (burst.kind == KIND_TOKEN && token_items[burst.session][burst.item] != ITEM_FAILED)
      token_items[burst.session][burst.item] = state;
    if (burst.kind == KIND_ROW && row_items[burst.session][burst.item] != ITEM_FAILED)
      row_items[burst.session][burst.item] = state;
  endtask

  // A session may start job traffic only while the other has none open
  task automatic check_alone(input int session, input string what);
    if (job_traffic(1 - session) != 0)
      $fatal(
          1,
          "%s of session %0d while session %0d has %0d transfers open",
          what,
          session,
          1 - session,
          job_traffic(
              1 - session
          )
      );
  endtask

  always @(posedge clk) begin
    logic read_err;
    dma_rd.data_valid <= 1'b0;
    dma_rd.data_last <= 1'b0;
    dma_rd.data_err <= 1'b0;
    dma_rd.data <= '0;
    dma_rd_ring.data_valid <= 1'b0;
    dma_rd_ring.data_last <= 1'b0;
    dma_rd_ring.data_err <= 1'b0;
    dma_rd_ring.data <= '0;
    dma_ctl.err <= 1'b0;
    dma_ctl.err_code <= CODE_NONE;
    dma_ctl.err_addr <= '0;
    dma_ctl.err_src <= SRC_SHARED;
    dma_ctl.resp_src <= SRC_SHARED;
    dma_ctl.resp_token <= 1'b0;
    dma_ctl.resp_row <= 1'b0;
    dma_ctl.resp_last <= 1'b0;
    dma_ctl.resp_ok <= 1'b0;
    dma_ctl.ring_err <= 1'b0;
    dma_ctl.ring_wr_resp <= 1'b0;
    dma_ctl.ring_wr_ok <= 1'b0;
    if (!rst_n) begin
      rd_queue.delete();
      wr_queue.delete();
      wr_ring_queue.delete();
      queued.delete();
      issued.delete();
      for (int r = 0; r < RINGS; r++) begin
        token_items[r].delete();
        token_seqs[r].delete();
        row_items[r].delete();
        ring_reads[r]  = 0;
        block_reads[r] = 0;
        ring_writes[r] = 0;
      end
      last_b_due = 0;
      rd_beat <= 0;
      rd_count <= 0;
      wr_idle_q <= 1'b1;
      rd_ready_q <= 1'b0;
      wr_ready_q <= 1'b0;
      data_ready_q <= 1'b0;
      ring_rd_ready_q <= 1'b0;
      ring_wr_ready_q <= 1'b0;
      ring_data_ready_q <= 1'b0;
      dma_ctl.ring_err_code <= CODE_NONE;
      rd_reqs <= 0;
      wr_reqs <= 0;
      flushes <= 0;
    end else if (count_clear) begin
      rd_log_addr.delete();
      rd_log_words.delete();
      for (int r = 0; r < RINGS; r++) begin
        token_items[r].delete();
        token_seqs[r].delete();
        row_items[r].delete();
      end
      rd_reqs <= 0;
      wr_reqs <= 0;
      flushes <= 0;
    end else begin
      int rd_delta;
      int rd_new;
      int wr_new;
      burst_t burst;
      rd_delta = 0;
      rd_new   = 0;
      wr_new   = 0;
      read_err = 1'b0;
      if (dma_ctl.flush) flushes <= flushes + 1;

      // Descriptor reads, one slot of the ring whose head it is, and the
      // sequence block of a batched job right after its descriptor
      if (dma_rd_ring.req_valid && dma_rd_ring.req_ready) begin
        rd_req_t entry;
        int r;
        bit block;
        r = ring_of(dma_rd_ring.req_addr);
        block = 1'b0;
        if (r < 0) begin
          r = block_ring(dma_rd_ring.req_addr);
          block = (r >= 0);
        end
        if (dma_ctl.flush) $fatal(1, "descriptor read taken in a flush cycle");
        if (dma_rd_ring.req_src != SRC_SHARED) $fatal(1, "ring read not tagged shared");
        if (block) begin
          if (dma_rd_ring.req_words != 8 || dma_rd_ring.req_addr[3:0] != 0 ||
              last_desc_addr[r] != ring_base(
                  r
              ) + 64 * ring_head[r] || block_reads[r] != 0)
            $fatal(
                1, "bad sequence block read %h %0d", dma_rd_ring.req_addr, dma_rd_ring.req_words
            );
          block_reads[r]++;
        end else if (r < 0 || dma_rd_ring.req_addr != ring_base(
                r
            ) + 64 * ring_head[r] || dma_rd_ring.req_words != 12) begin
          $fatal(1, "bad descriptor read %h %0d", dma_rd_ring.req_addr, dma_rd_ring.req_words);
        end
        if (!ring_busy[r] || status_open[r] != 0)
          $fatal(1, "descriptor read of ring %0d outside a taken slot", r);
        entry.addr = dma_rd_ring.req_addr;
        entry.words = int'(dma_rd_ring.req_words);
        entry.due = cycle + longint'($urandom_range(MAX_LATENCY, 4));
        entry.reported = 1'b0;
        entry.dropped = 1'b0;
        entry.ring = 1'b1;
        entry.src = SRC_SHARED;
        rd_queue.push_back(entry);
        ring_reads[r]++;
        if (!block) begin
          last_desc_addr[r] = entry.addr;
          last_desc_words[r] = entry.words;
          block_reads[r] = 0;
        end
        rd_new++;
        rd_delta += 1;
      end

      // Job reads
      if (dma_rd.req_valid && dma_rd.req_ready) begin
        rd_req_t entry;
        if (dma_rd.req_addr[1:0] != 0 || dma_rd.req_words == 0)
          $fatal(1, "bad read request %h %0d", dma_rd.req_addr, dma_rd.req_words);
        if (ring_of(dma_rd.req_addr) >= 0) $fatal(1, "ring read on the job read client");
        if (dma_rd.req_src != src_of(dma_rd.req_addr))
          $fatal(1, "read at %h tagged %s", dma_rd.req_addr, dma_rd.req_src.name());
        check_alone(session_of(dma_rd.req_addr), "read");
        entry.addr = dma_rd.req_addr;
        entry.words = int'(dma_rd.req_words);
        entry.due = cycle + longint'($urandom_range(MAX_LATENCY, 4));
        entry.reported = 1'b0;
        entry.dropped = 1'b0;
        entry.ring = 1'b0;
        entry.src = dma_rd.req_src;
        rd_queue.push_back(entry);
        rd_log_addr.push_back(entry.addr);
        rd_log_words.push_back(entry.words);
        rd_new++;
        rd_delta += 1;
      end
      rd_reqs <= rd_reqs + rd_new;

      // Like sn_dma, a flush drops every read beat not yet handed out. The
      // bursts still drain, so rd_idle stays low until they are done. sn_cmd
      // raises no flush while a descriptor read is open.
      if (dma_ctl.flush) begin
        foreach (rd_queue[i]) begin
          if (rd_queue[i].ring) $fatal(1, "flush with a descriptor read outstanding");
          rd_queue[i].dropped = 1'b1;
        end
      end

      // Read data, realigned to word 0
      if (rd_queue.size() != 0 && cycle >= rd_queue[0].due && $urandom_range(3, 0) != 0) begin
        logic [BEAT_W-1:0] beat;
        bit last;
        beat = '0;
        for (int j = 0; j < 4; j++) begin
          int w;
          w = 4 * rd_beat + j;
          if (w < rd_queue[0].words) begin
            beat[32*j+:32] = mem_word(rd_queue[0].addr + 4 * w);
            if (in_range(rd_queue[0].addr + 4 * w, rd_err_lo, rd_err_hi)) read_err = 1'b1;
          end
        end
        last = (4 * (rd_beat + 1) >= rd_queue[0].words);
        if (!rd_queue[0].dropped) begin
          if (rd_queue[0].ring) begin
            dma_rd_ring.data_valid <= 1'b1;
            dma_rd_ring.data <= beat;
            dma_rd_ring.data_last <= last;
            dma_rd_ring.data_err <= read_err;
          end else begin
            dma_rd.data_valid <= 1'b1;
            dma_rd.data <= beat;
            dma_rd.data_last <= last;
            dma_rd.data_err <= read_err;
          end
        end
        if (read_err && !rd_queue[0].reported) begin
          if (rd_queue[0].ring) begin
            dma_ctl.ring_err <= 1'b1;
            dma_ctl.ring_err_code <= rd_err_code;
          end else begin
            dma_ctl.err <= 1'b1;
            dma_ctl.err_code <= rd_err_code;
            dma_ctl.err_addr <= {rd_queue[0].addr[31:4], 4'b0};
            dma_ctl.err_src <= rd_queue[0].src;
          end
          rd_queue[0].reported = 1'b1;
        end else begin
          read_err = 1'b0;
        end
        if (last) begin
          void'(rd_queue.pop_front());
          rd_beat <= 0;
          rd_delta -= 1;
        end else begin
          rd_beat <= rd_beat + 1;
          rd_queue[0].due = cycle + longint'(rd_beat_gap);
        end
      end

      // Token writes of the cmd client
      if (dma_wr.req_valid && dma_wr.req_ready) begin
        wr_req_t entry;
        if (dma_wr.req_addr[3:0] != 0 || dma_wr.req_beats != 1)
          $fatal(1, "bad write request %h %0d", dma_wr.req_addr, dma_wr.req_beats);
        if (ring_of(dma_wr.req_addr) >= 0)
          $fatal(1, "status write to %h on the job write client", dma_wr.req_addr);
        if (!dma_ctl.wr_token) $fatal(1, "token write to %h without wr_token", dma_wr.req_addr);
        if (dma_wr.req_src != src_of(dma_wr.req_addr))
          $fatal(1, "token write at %h tagged %s", dma_wr.req_addr, dma_wr.req_src.name());
        check_alone(session_of(dma_wr.req_addr), "token write");
        entry.addr = dma_wr.req_addr;
        entry.beats = int'(dma_wr.req_beats);
        entry.taken = 0;
        entry.session = session_of(dma_wr.req_addr);
        entry.src = dma_wr.req_src;
        wr_queue.push_back(entry);
        wr_new++;
      end

      // Status writes, the status block of the slot at the head
      if (dma_wr_ring.req_valid && dma_wr_ring.req_ready) begin
        wr_req_t entry;
        int r;
        r = ring_of(dma_wr_ring.req_addr);
        if (dma_ctl.flush) $fatal(1, "status write taken in a flush cycle");
        if (r < 0 || dma_wr_ring.req_addr != ring_base(
                r
            ) + 64 * ring_head[r] + 48 || dma_wr_ring.req_beats != 1)
          $fatal(1, "bad status write %h %0d", dma_wr_ring.req_addr, dma_wr_ring.req_beats);
        if (dma_wr_ring.req_src != SRC_SHARED) $fatal(1, "status write not tagged shared");
        entry.addr = dma_wr_ring.req_addr;
        entry.beats = int'(dma_wr_ring.req_beats);
        entry.taken = 0;
        entry.session = r;
        entry.src = SRC_SHARED;
        wr_ring_queue.push_back(entry);
        ring_writes[r]++;
        wr_new++;
      end
      wr_reqs <= wr_reqs + wr_new;

      if (dma_wr.data_valid && dma_wr.data_ready) begin
        if (wr_queue.size() == 0) $fatal(1, "write data before its request");
        wr_queue[0].taken++;
        if (dma_wr.data_last != (wr_queue[0].taken == wr_queue[0].beats))
          $fatal(1, "write last flag out of place");
        burst = '{kind: KIND_STATUS, src: SRC_SHARED, default: 0};
        burst.addr = wr_queue[0].addr;
        burst.beats = 1;
        burst.last = 1'b1;
        burst.kind = KIND_TOKEN;
        burst.session = wr_queue[0].session;
        burst.src = wr_queue[0].src;
        burst.data = dma_wr.data;
        burst.strb = dma_wr.strb;
        burst.bad = burst_bad(burst.addr, 1);
        burst.item = token_items[burst.session].size();
        token_items[burst.session].push_back(ITEM_PENDING);
        token_seqs[burst.session].push_back(burst.src == SRC_SEQ1);
        queued.push_back(burst);
        void'(wr_queue.pop_front());
      end

      if (dma_wr_ring.data_valid && dma_wr_ring.data_ready) begin
        if (wr_ring_queue.size() == 0) $fatal(1, "status data before its request");
        wr_ring_queue[0].taken++;
        if (dma_wr_ring.data_last != (wr_ring_queue[0].taken == wr_ring_queue[0].beats))
          $fatal(1, "status last flag out of place");
        burst = '{kind: KIND_STATUS, src: SRC_SHARED, default: 0};
        burst.addr = wr_ring_queue[0].addr;
        burst.beats = 1;
        burst.last = 1'b1;
        burst.session = wr_ring_queue[0].session;
        burst.data = dma_wr_ring.data;
        burst.strb = dma_wr_ring.strb;
        burst.bad = burst_bad(burst.addr, 1);
        queued.push_back(burst);
        void'(wr_ring_queue.pop_front());
      end

      // Logits rows of the head unit, handed over as its operation ends
      if (op_head.done && head_done_op.kind == OP_HEAD) begin
        int s;
        s = session_of(head_done_op.addr);
        check_alone(s, "logits row");
        queue_row(head_done_op.addr, cur[s].vocab / 4, s);
        if (head_done_op.count == 2) queue_row(head_done_op.addr1, cur[s].vocab / 4, s);
      end

      // A flush finds no half-taken write and drops the queued bursts. No
      // status write is open at a flush.
      if (dma_ctl.flush) begin
        if (wr_queue.size() != 0) $fatal(1, "flush with a write request taken but not its data");
        if (wr_ring_queue.size() != 0) $fatal(1, "flush with a status write taken");
        foreach (queued[i])
        if (queued[i].kind == KIND_STATUS) $fatal(1, "flush with a status write queued");
        foreach (issued[i])
        if (issued[i].kind == KIND_STATUS) $fatal(1, "flush with a status write unanswered");
        if (!flush_keeps_queued) begin
          foreach (queued[i]) drop_item(queued[i]);
          queued.delete();
        end
      end

      // Issue on AW, where the memory takes the data
      if (queued.size() != 0 && !aw_stall && $urandom_range(3, 0) != 0) begin
        burst = queued.pop_front();
        if (!burst.bad && burst.kind != KIND_ROW) begin
          for (int b = 0; b < BEAT_BYTES; b++) begin
            if (burst.strb[b]) mem[burst.addr+b] = burst.data[8*b+:8];
          end
        end
        burst.due = cycle + longint'($urandom_range(b_lat_max, b_lat_min));
        if (burst.due < last_b_due) burst.due = last_b_due;
        last_b_due = burst.due;
        issued.push_back(burst);
      end

      // Write responses in issue order. Those of status writes go to the ring
      // signals, the others to the job signals.
      if (issued.size() != 0 && cycle >= issued[0].due && !read_err) begin
        burst = issued.pop_front();
        if (burst.kind == KIND_STATUS) begin
          dma_ctl.ring_wr_resp <= 1'b1;
          dma_ctl.ring_wr_ok   <= !burst.bad;
          if (burst.bad) begin
            dma_ctl.ring_err <= 1'b1;
            dma_ctl.ring_err_code <= wr_err_code;
          end
        end else begin
          if (burst.bad) begin
            dma_ctl.err <= 1'b1;
            dma_ctl.err_code <= wr_err_code;
            dma_ctl.err_addr <= burst.addr;
            dma_ctl.err_src <= burst.src;
          end
          dma_ctl.resp_src <= burst.src;
          dma_ctl.resp_token <= (burst.kind == KIND_TOKEN);
          dma_ctl.resp_row <= (burst.kind == KIND_ROW);
          dma_ctl.resp_last <= burst.last;
          dma_ctl.resp_ok <= !burst.bad;
          answer_item(burst);
        end
      end

      rd_count <= rd_count + rd_delta;
      wr_idle_q <= (wr_queue.size() == 0) && (wr_ring_queue.size() == 0) &&
          (queued.size() == 0) && (issued.size() == 0);
      rd_ready_q <= ($urandom_range(1, 0) != 0);
      wr_ready_q <= ($urandom_range(1, 0) != 0);
      data_ready_q <= ($urandom_range(1, 0) != 0);
      ring_rd_ready_q <= ($urandom_range(1, 0) != 0);
      ring_wr_ready_q <= ($urandom_range(1, 0) != 0);
      ring_data_ready_q <= ($urandom_range(1, 0) != 0);
    end
  end

  // Units
  logic [31:0] head_token;
  int wld_fault_at;
  int nrm_fault_at;
  op_t wld_done_op;
  op_t tmx_done_op;
  op_t nrm_done_op;
  op_t att_done_op;
  int wld_accepted;
  int tmx_accepted;
  int nrm_accepted;
  int att_accepted;
  int head_accepted;
  int wld_pending;
  int tmx_pending;
  int nrm_pending;
  int att_pending;
  int head_pending;
  int no_fault;

  assign no_fault = -1;

  tb_cmd_unit #(
      .DEPTH(2)
  ) u_wld (
      .clk(clk),
      .rst_n(rst_n),
      .flush(job.flush),
      .port(op_wld.unit),
      .head_token(32'h0),
      .fault_at(wld_fault_at),
      .fault_code(CODE_BAD_TRIT),
      .fault_data(32'h0305_0011),
      .done_op(wld_done_op),
      .accepted(wld_accepted),
      .pending(wld_pending)
  );

  tb_cmd_unit #(
      .DEPTH(2)
  ) u_tmx (
      .clk(clk),
      .rst_n(rst_n),
      .flush(job.flush),
      .port(op_tmx.unit),
      .head_token(32'h0),
      .fault_at(no_fault),
      .fault_code(CODE_NONE),
      .fault_data(32'h0),
      .done_op(tmx_done_op),
      .accepted(tmx_accepted),
      .pending(tmx_pending)
  );

  tb_cmd_unit #(
      .DEPTH(1)
  ) u_nrm (
      .clk(clk),
      .rst_n(rst_n),
      .flush(job.flush),
      .port(op_nrm.unit),
      .head_token(32'h0),
      .fault_at(nrm_fault_at),
      .fault_code(CODE_AXI_DECERR),
      .fault_data(32'h0000_7770),
      .done_op(nrm_done_op),
      .accepted(nrm_accepted),
      .pending(nrm_pending)
  );

  tb_cmd_unit #(
      .DEPTH(2)
  ) u_att (
      .clk(clk),
      .rst_n(rst_n),
      .flush(job.flush),
      .port(op_att.unit),
      .head_token(32'h0),
      .fault_at(no_fault),
      .fault_code(CODE_NONE),
      .fault_data(32'h0),
      .done_op(att_done_op),
      .accepted(att_accepted),
      .pending(att_pending)
  );

  tb_cmd_unit #(
      .DEPTH(2),
      .MAX_DELAY(20)
  ) u_head (
      .clk(clk),
      .rst_n(rst_n),
      .flush(job.flush),
      .port(op_head.unit),
      .head_token(head_token),
      .fault_at(no_fault),
      .fault_code(CODE_NONE),
      .fault_data(32'h0),
      .done_op(head_done_op),
      .accepted(head_accepted),
      .pending(head_pending)
  );

  op_t spm_done_op;
  int  spm_accepted;
  int  spm_pending;

  tb_cmd_unit #(
      .DEPTH(1),
      .MAX_DELAY(30)
  ) u_spm (
      .clk(clk),
      .rst_n(rst_n),
      .flush(job.flush),
      .port(op_spm.unit),
      .head_token(32'h0),
      .fault_at(no_fault),
      .fault_code(CODE_NONE),
      .fault_data(32'h0),
      .done_op(spm_done_op),
      .accepted(spm_accepted),
      .pending(spm_pending)
  );

  // The write responses of a spill or a save arrive well after its done, and
  // keep the bus from reporting idle until then. Save writes belong to the
  // session on the job bus.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spill_writes.delete();
      save_writes.delete();
      save_owner.delete();
    end else begin
      if (op_spm.done && spm_done_op.kind == OP_SPILL) begin
        spill_writes.push_back(cycle + longint'($urandom_range(120, 10)));
      end
      if (spill_writes.size() != 0 && cycle >= spill_writes[0]) void'(spill_writes.pop_front());
      if (op_spm.done && spm_done_op.kind == OP_SAVE) begin
        save_writes.push_back(cycle + longint'($urandom_range(120, 10)));
        save_owner.push_back(bus_session);
      end
      if (save_writes.size() != 0 && cycle >= save_writes[0]) begin
        void'(save_writes.pop_front());
        void'(save_owner.pop_front());
      end
    end
  end

  // Empty flags of the loader and the array. Each rises up to three cycles
  // after its unit has finished the last operation, and falls as soon as an
  // operation is offered.
  int wld_quiet;
  int tmx_quiet;
  int wld_lag;
  int tmx_lag;

  always @(posedge clk) begin
    if (!rst_n) begin
      job.panels_empty <= 1'b0;
      job.tile_empty <= 1'b0;
      wld_quiet <= 0;
      tmx_quiet <= 0;
      wld_lag <= 0;
      tmx_lag <= 0;
    end else begin
      if (op_wld.valid || wld_pending != 0) begin
        job.panels_empty <= 1'b0;
        wld_quiet <= 0;
        wld_lag <= $urandom_range(3, 0);
      end else begin
        job.panels_empty <= (wld_quiet >= wld_lag);
        wld_quiet <= wld_quiet + 1;
      end
      if (op_tmx.valid || tmx_pending != 0) begin
        job.tile_empty <= 1'b0;
        tmx_quiet <= 0;
        tmx_lag <= $urandom_range(3, 0);
      end else begin
        job.tile_empty <= (tmx_quiet >= tmx_lag);
        tmx_quiet <= tmx_quiet + 1;
      end
    end
  end

  // While both rings have a job, the job bus moves to the other session only
  // after a cycle with both units empty
  logic [ADDR_W-1:0] bus_tokens_q;
  logic units_empty_q;
  int bus_switches;

  always @(posedge clk) begin
    if (!rst_n) begin
      bus_tokens_q  <= '0;
      units_empty_q <= 1'b0;
      bus_switches  <= 0;
    end else begin
      if (session_of(job.job.tokens_base) != session_of(bus_tokens_q) && ring_busy == '1) begin
        if (!units_empty_q) $fatal(1, "job bus moved to the other session with a unit busy");
        bus_switches <= bus_switches + 1;
      end
      bus_tokens_q  <= job.job.tokens_base;
      units_empty_q <= job.panels_empty && job.tile_empty;
    end
  end

  // Head tokens, a list per session and sequence. The head unit takes the
  // next token of the session whose logits an OP_HEAD writes when it takes
  // the operation, and a two-row operation takes one of each sequence, the
  // second row's in bits 28:16.
  int head_list[$];
  int head_list1[$];
  int session_heads[RINGS][$];
  int session_heads1[RINGS][$];
  int head_used[RINGS];
  int head_used1[RINGS];
  int head_session;
  logic [15:0] next_head0;
  logic [15:0] next_head1;
  logic [15:0] next_head0_seq1;
  logic [15:0] next_head1_seq1;
  logic [15:0] head_seq0;
  logic [15:0] head_seq1;

  assign head_session = session_of(op_head.op.addr);
  assign next_head0 =
      16'((head_used[0] < session_heads[0].size()) ? session_heads[0][head_used[0]] : 5);
  assign next_head1 =
      16'((head_used[1] < session_heads[1].size()) ? session_heads[1][head_used[1]] : 5);
  assign next_head0_seq1 =
      16'((head_used1[0] < session_heads1[0].size()) ? session_heads1[0][head_used1[0]] : 5);
  assign next_head1_seq1 =
      16'((head_used1[1] < session_heads1[1].size()) ? session_heads1[1][head_used1[1]] : 5);
  assign head_seq0 = (head_session == 0) ? next_head0 : next_head1;
  assign head_seq1 = (head_session == 0) ? next_head0_seq1 : next_head1_seq1;
  assign head_token = (op_head.op.count == 2) ? {head_seq1, head_seq0} :
      {16'h0, op_head.op.seq ? head_seq1 : head_seq0};

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int r = 0; r < RINGS; r++) begin
        head_used[r]  <= 0;
        head_used1[r] <= 0;
      end
    end else if (op_head.valid && op_head.ready && op_head.op.kind == OP_HEAD) begin
      if (op_head.op.count == 2 || !op_head.op.seq) begin
        head_used[head_session] <= head_used[head_session] + 1;
      end
      if (op_head.op.count == 2 || op_head.op.seq) begin
        head_used1[head_session] <= head_used1[head_session] + 1;
      end
    end
  end

  // Epilogue sinks, in order per sink and in either order against tmx done
  longint kv_due[$];
  longint ffn_due[$];
  longint kv_last;
  longint ffn_last;

  always_ff @(posedge clk) begin
    sink_kv.last_done  <= 1'b0;
    sink_ffn.last_done <= 1'b0;
    if (!rst_n || job.flush) begin
      kv_due.delete();
      ffn_due.delete();
      kv_last  <= 0;
      ffn_last <= 0;
    end else begin
      if (op_tmx.valid && op_tmx.ready) begin
        longint when;
        when = cycle + longint'($urandom_range(16, 1));
        if (op_tmx.op.matrix == MAT_K || op_tmx.op.matrix == MAT_V) begin
          if (when <= kv_last) when = kv_last + 1;
          kv_last <= when;
          kv_due.push_back(when);
        end else begin
          if (when <= ffn_last) when = ffn_last + 1;
          ffn_last <= when;
          ffn_due.push_back(when);
        end
      end
      if (kv_due.size() != 0 && cycle >= kv_due[0]) begin
        sink_kv.last_done <= 1'b1;
        void'(kv_due.pop_front());
      end
      if (ffn_due.size() != 0 && cycle >= ffn_due[0]) begin
        sink_ffn.last_done <= 1'b1;
        void'(ffn_due.pop_front());
      end
    end
  end

  // Observed operations and their completion order
  op_t seen_main[$];
  op_t seen_wld[$];
  int seen_session[$];
  int seen_wld_session[$];
  int open_total;
  int open_embed;
  int open_attend;
  int open_matmul;
  int open_table;
  int open_fill;
  int open_spill;
  int spill_layer;
  bit mm_kv[$];
  bit mm_tmx_done[$];
  bit mm_sink_done[$];
  int mm_tmx_next;
  int mm_base;

  function automatic int kind_class(input op_kind_e kind);
    case (kind)
      OP_EMBED: return 1;
      OP_ATTEND: return 2;
      OP_MATMUL: return 3;
      OP_TBL_JOB, OP_TBL_NORM: return 4;
      default: return 0;
    endcase
  endfunction

  task automatic check_issue(input op_t op);
    int others;
    case (op.kind)
      OP_EMBED: others = open_total - open_embed;
      OP_ATTEND: others = open_total - open_attend;
      OP_MATMUL: others = open_total - open_matmul;
      OP_TBL_NORM: others = open_total - open_table;
      default: others = open_total;
    endcase
    if (others != 0)
      $fatal(1, "op %s issued with %0d earlier operations open", op.kind.name(), others);

    // Writers of the bank wait for the spills that read it
    if (open_spill != 0) begin
      if (op.kind == OP_FILL || op.kind == OP_SPILL || (op.kind == OP_NORM && op.wsel) ||
          (op.kind == OP_MATMUL && (op.matrix == MAT_K || op.matrix == MAT_V) &&
           int'(op.layer) != spill_layer))
        $fatal(1, "op %s issued while a spill is open", op.kind.name());
    end
    if (op.kind == OP_FILL && !dma_ctl.wr_idle) $fatal(1, "fill issued before wr_idle");

    // Only the session that holds the units issues, and only while its ring
    // is busy and the other session has nothing on the bus
    if (!ring_busy[bus_session])
      $fatal(1, "op %s of session %0d while its ring is idle", op.kind.name(), bus_session);
    check_alone(bus_session, "operation");
  endtask

  always_ff @(posedge clk) begin
    if (!rst_n || count_clear) begin
      seen_main.delete();
      seen_wld.delete();
      seen_session.delete();
      seen_wld_session.delete();
    end
    if (!rst_n || job.flush) begin
      open_total  = 0;
      open_embed  = 0;
      open_attend = 0;
      open_matmul = 0;
      open_table  = 0;
      open_fill   = 0;
      open_spill  = 0;
      mm_kv.delete();
      mm_tmx_done.delete();
      mm_sink_done.delete();
      mm_tmx_next = 0;
      mm_base = 0;
    end else begin
      int opened[5];
      int closed[5];
      for (int i = 0; i < 5; i++) begin
        opened[i] = 0;
        closed[i] = 0;
      end

      // Issue
      if (op_wld.valid && op_wld.ready) begin
        seen_wld.push_back(op_wld.op);
        seen_wld_session.push_back(bus_session);
        if (op_wld.op.kind != OP_MATMUL) begin
          check_issue(op_wld.op);
          seen_main.push_back(op_wld.op);
          seen_session.push_back(bus_session);
          opened[4]++;
        end
      end
      if (op_tmx.valid && op_tmx.ready) begin
        check_issue(op_tmx.op);
        seen_main.push_back(op_tmx.op);
        seen_session.push_back(bus_session);
        opened[3]++;
        mm_kv.push_back(op_tmx.op.matrix == MAT_K || op_tmx.op.matrix == MAT_V);
        mm_tmx_done.push_back(1'b0);
        mm_sink_done.push_back(1'b0);
      end
      if (op_nrm.valid && op_nrm.ready) begin
        check_issue(op_nrm.op);
        seen_main.push_back(op_nrm.op);
        seen_session.push_back(bus_session);
        opened[0]++;
      end
      if (op_att.valid && op_att.ready) begin
        check_issue(op_att.op);
        seen_main.push_back(op_att.op);
        seen_session.push_back(bus_session);
        opened[2]++;
      end
      if (op_head.valid && op_head.ready) begin
        check_issue(op_head.op);
        seen_main.push_back(op_head.op);
        seen_session.push_back(bus_session);
        opened[kind_class(op_head.op.kind)]++;
      end
      if (op_spm.valid && op_spm.ready) begin
        check_issue(op_spm.op);
        seen_main.push_back(op_spm.op);
        seen_session.push_back(bus_session);
        if (op_spm.op.kind == OP_FILL) begin
          opened[0]++;
          open_fill++;
        end else if (op_spm.op.kind == OP_SPILL) begin
          open_spill++;
          spill_layer = int'(op_spm.op.layer);
        end else begin
          opened[0]++;
        end
      end
      if (op_spm.done) begin
        if (spm_done_op.kind == OP_FILL) begin
          closed[0]++;
          open_fill--;
        end else if (spm_done_op.kind == OP_SPILL) begin
          open_spill--;
        end else begin
          closed[0]++;
        end
      end

      // Completion
      if (op_wld.done && wld_done_op.kind != OP_MATMUL) closed[4]++;
      if (op_nrm.done) closed[0]++;
      if (op_att.done) closed[2]++;
      if (op_head.done) closed[kind_class(head_done_op.kind)]++;
      if (op_tmx.done) begin
        mm_tmx_done[mm_tmx_next-mm_base] = 1'b1;
        mm_tmx_next++;
      end
      if (sink_kv.last_done || sink_ffn.last_done) begin
        for (int i = 0; i < mm_kv.size(); i++) begin
          if (!mm_sink_done[i] && mm_kv[i] && sink_kv.last_done) begin
            mm_sink_done[i] = 1'b1;
            break;
          end
        end
        for (int i = 0; i < mm_kv.size(); i++) begin
          if (!mm_sink_done[i] && !mm_kv[i] && sink_ffn.last_done) begin
            mm_sink_done[i] = 1'b1;
            break;
          end
        end
      end
      while (mm_kv.size() != 0 && mm_tmx_done[0] && mm_sink_done[0]) begin
        void'(mm_kv.pop_front());
        void'(mm_tmx_done.pop_front());
        void'(mm_sink_done.pop_front());
        mm_base++;
        closed[3]++;
      end

      open_total += opened[0] + opened[1] + opened[2] + opened[3] + opened[4];
      open_total -= closed[0] + closed[1] + closed[2] + closed[3] + closed[4];
      open_embed += opened[1] - closed[1];
      open_attend += opened[2] - closed[2];
      open_matmul += opened[3] - closed[3];
      open_table += opened[4] - closed[4];
    end
  end

  // Every cycle: either ring busy shows on the job counter strobe
  always_ff @(posedge clk) begin
    if (rst_n && perf.job_active != (ring_busy != '0)) $fatal(1, "job_active differs from busy");
  end

  // Expected operations, from the job loop
  op_t want_main[$];
  int want_bounds[$];
  int want_layer_at[$];
  int want_layer_row[$];
  int want_layer_count[$];
  int want_layer_row1[$];
  int want_layer_count1[$];
  int want_generated;
  int want_scored;
  int want_decodes;
  int want_tokens[$];
  int want_generated1;
  int want_tokens1[$];

  function automatic op_t op_plain(input op_kind_e kind);
    op_t op;
    op = '0;
    op.kind = kind;
    return op;
  endfunction

  // A layer boundary of a job that switches by layer, with the live X rows a
  // switch there saves, in a second range for sequence 1 of a batched job
  task automatic note_layer_bound(input int row, input int count, input int row1 = 0,
                                  input int count1 = 0);
    want_layer_at.push_back(want_main.size());
    want_layer_row.push_back(row);
    want_layer_count.push_back(count);
    want_layer_row1.push_back(row1);
    want_layer_count1.push_back(count1);
  endtask

  task automatic want_prefill(input int rows, input int layers, input int first_head,
                              input int window[$], input int unsigned logits, input int vocab,
                              input int unsigned first_row_addr, input logic [31:0] rand_word,
                              input bit spill = 1'b0);
    op_t op;
    int  block;
    for (int r = 0; r < rows; r++) begin
      op = op_plain(OP_EMBED);
      op.row = POS_W'(r);
      op.token = TOKEN_W'(window[r]);
      want_main.push_back(op);
    end
    for (int l = 0; l < layers; l++) begin
      if (l > 0) note_layer_bound(0, rows);
      for (int set = 0; set < 2; set++) begin
        op = op_plain(OP_TBL_NORM);
        op.norm_sel = NORM_SEL_W'(2 * l + set);
        op.wsel = 1'(set);
        want_main.push_back(op);
      end
      for (int b = 0; b < rows; b += BLOCK_MAX) begin
        block = (rows - b < BLOCK_MAX) ? rows - b : BLOCK_MAX;
        op = op_plain(OP_NORM);
        op.row = POS_W'(b);
        op.count = BCOUNT_W'(block);
        want_main.push_back(op);
        for (int m = 1; m <= 2; m++) begin
          op = op_plain(OP_MATMUL);
          op.layer = LAYER_W'(l);
          op.matrix = matrix_e'(m);
          op.row = POS_W'(b);
          op.count = BCOUNT_W'(block);
          want_main.push_back(op);
        end
        if (spill) want_main.push_back(kv_op(OP_SPILL, l, b, block));
      end
      for (int b = 0; b < rows; b += ATT_BLOCK_MAX) begin
        block = (rows - b < ATT_BLOCK_MAX) ? rows - b : ATT_BLOCK_MAX;
        op = op_plain(OP_NORM);
        op.row = POS_W'(b);
        op.count = BCOUNT_W'(block);
        want_main.push_back(op);
        op = op_plain(OP_MATMUL);
        op.layer = LAYER_W'(l);
        op.matrix = MAT_Q;
        op.row = POS_W'(b);
        op.count = BCOUNT_W'(block);
        want_main.push_back(op);
        for (int i = 0; i < block; i++) begin
          op = op_plain(OP_ATTEND);
          op.row = POS_W'(b + i);
          op.slot = SLOT_W'(i);
          want_main.push_back(op);
        end
        op = op_plain(OP_A8);
        op.count = BCOUNT_W'(block);
        op.src = VREG_A;
        op.codes = CREG_CODEBUF;
        want_main.push_back(op);
        op = op_plain(OP_MATMUL);
        op.layer = LAYER_W'(l);
        op.matrix = MAT_O;
        op.row = POS_W'(b);
        op.count = BCOUNT_W'(block);
        want_main.push_back(op);
      end
      for (int b = 0; b < rows; b += FFN_ROWS) begin
        block = (rows - b < FFN_ROWS) ? rows - b : FFN_ROWS;
        op = op_plain(OP_NORM);
        op.row = POS_W'(b);
        op.count = BCOUNT_W'(block);
        op.wsel = 1'b1;
        want_main.push_back(op);
        op = op_plain(OP_MATMUL);
        op.layer = LAYER_W'(l);
        op.matrix = MAT_GATE;
        op.row = POS_W'(b);
        op.count = BCOUNT_W'(block);
        want_main.push_back(op);
        op = op_plain(OP_A8);
        op.count = BCOUNT_W'(block);
        op.src = VREG_F;
        op.codes = CREG_FCODES;
        want_main.push_back(op);
        op = op_plain(OP_MATMUL);
        op.layer = LAYER_W'(l);
        op.matrix = MAT_DOWN;
        op.row = POS_W'(b);
        op.count = BCOUNT_W'(block);
        op.codes = CREG_FCODES;
        want_main.push_back(op);
      end
    end
    note_layer_bound(0, rows);
    op = op_plain(OP_TBL_NORM);
    op.norm_sel = NORM_SEL_W'(2 * layers);
    want_main.push_back(op);
    for (int r = first_head; r < rows; r++) begin
      op = op_plain(OP_NORM);
      op.row = POS_W'(r);
      op.count = BCOUNT_W'(1);
      want_main.push_back(op);
      op = op_plain(OP_HEAD);
      op.addr = logits + 4 * (first_row_addr + r - first_head) * vocab;
      op.rand_word = rand_word;
      want_main.push_back(op);
    end
  endtask

  function automatic op_t kv_op(input op_kind_e kind, input int layer, input int row,
                                input int count);
    op_t op;
    op = op_plain(kind);
    op.layer = LAYER_W'(layer);
    op.row = POS_W'(row);
    op.count = BCOUNT_W'(count);
    return op;
  endfunction

  function automatic op_t row_op(input op_kind_e kind, input int layer, input matrix_e matrix,
                                 input int row);
    op_t op;
    op = kv_op(kind, layer, row, 1);
    op.matrix = matrix;
    return op;
  endfunction

  // Cached decode of the last row: the earlier positions come from the cache
  task automatic want_decode(input int rows, input int layers, input int window[$],
                             input int unsigned logits, input int vocab, input int step,
                             input logic [31:0] rand_word, input bit spill);
    op_t op;
    int  last;
    last = rows - 1;
    op = op_plain(OP_EMBED);
    op.row = POS_W'(last);
    op.token = TOKEN_W'(window[last]);
    want_main.push_back(op);
    for (int l = 0; l < layers; l++) begin
      if (l > 0) note_layer_bound(last, 1);
      for (int set = 0; set < 2; set++) begin
        op = op_plain(OP_TBL_NORM);
        op.norm_sel = NORM_SEL_W'(2 * l + set);
        op.wsel = 1'(set);
        want_main.push_back(op);
      end
      for (int r = 0; r < last; r += BLOCK_MAX) begin
        want_main.push_back(kv_op(OP_FILL, l, r, (last - r < BLOCK_MAX) ? last - r : BLOCK_MAX));
      end
      want_main.push_back(row_op(OP_NORM, 0, MAT_Q, last));
      want_main.push_back(row_op(OP_MATMUL, l, MAT_K, last));
      want_main.push_back(row_op(OP_MATMUL, l, MAT_V, last));
      if (spill) want_main.push_back(kv_op(OP_SPILL, l, last, 1));
      want_main.push_back(row_op(OP_NORM, 0, MAT_Q, last));
      want_main.push_back(row_op(OP_MATMUL, l, MAT_Q, last));
      op = op_plain(OP_ATTEND);
      op.row = POS_W'(last);
      want_main.push_back(op);
      op = op_plain(OP_A8);
      op.count = BCOUNT_W'(1);
      op.src = VREG_A;
      op.codes = CREG_CODEBUF;
      want_main.push_back(op);
      want_main.push_back(row_op(OP_MATMUL, l, MAT_O, last));
      op = row_op(OP_NORM, 0, MAT_Q, last);
      op.wsel = 1'b1;
      want_main.push_back(op);
      want_main.push_back(row_op(OP_MATMUL, l, MAT_GATE, last));
      op = op_plain(OP_A8);
      op.count = BCOUNT_W'(1);
      op.src = VREG_F;
      op.codes = CREG_FCODES;
      want_main.push_back(op);
      op = row_op(OP_MATMUL, l, MAT_DOWN, last);
      op.codes = CREG_FCODES;
      want_main.push_back(op);
    end
    note_layer_bound(last, 1);
    op = op_plain(OP_TBL_NORM);
    op.norm_sel = NORM_SEL_W'(2 * layers);
    want_main.push_back(op);
    op = op_plain(OP_NORM);
    op.row = POS_W'(last);
    op.count = BCOUNT_W'(1);
    want_main.push_back(op);
    op = op_plain(OP_HEAD);
    op.addr = logits + 4 * step * vocab;
    op.rand_word = rand_word;
    want_main.push_back(op);
  endtask

  task automatic want_job(input desc_t d, input int prompt_tokens[$]);
    int seq[$];
    int window[$];
    want_main.delete();
    want_bounds.delete();
    want_layer_at.delete();
    want_layer_row.delete();
    want_layer_count.delete();
    want_layer_row1.delete();
    want_layer_count1.delete();
    want_tokens.delete();
    want_tokens1.delete();
    want_generated = 0;
    want_generated1 = 0;
    want_scored = 0;
    want_decodes = 0;
    want_main.push_back(op_plain(OP_TBL_JOB));
    seq = prompt_tokens;
    if (d.mode != 2) begin
      for (int k = 0; k < d.count; k++) begin
        int n;
        int rows;
        int token;
        logic [31:0] rand_word;
        n = d.prompt + k;
        rows = (n < d.window) ? n : d.window;
        window.delete();
        for (int i = n - rows; i < n; i++) window.push_back(seq[i]);
        rand_word = (d.mode == 1) ? mem_word(d.random + 4 * k) : 32'h0;
        if (d.kv_en != 0 && k > 0 && n <= d.window) begin
          want_decode(rows, d.layers, window, d.logits, d.vocab, k, rand_word, n < d.window);
          want_decodes++;
        end else begin
          want_prefill(rows, d.layers, rows - 1, window, d.logits, d.vocab, k, rand_word,
                       d.kv_en != 0 && n < d.window);
        end
        want_bounds.push_back(want_main.size());
        token = head_list[k];
        seq.push_back(token);
        want_tokens.push_back(token);
        want_generated++;
        if (token == EOS_TOKEN) break;
      end
    end else begin
      int last;
      int stop;
      last = d.prompt - 1;
      stop = 0;
      while (stop < last) begin
        int new_end;
        int start;
        new_end = stop + ((stop == 0) ? d.window : d.window / 2);
        if (new_end > last) new_end = last;
        start = (new_end - d.window > 0) ? new_end - d.window : 0;
        window.delete();
        for (int i = start; i < new_end; i++) window.push_back(seq[i]);
        want_prefill(new_end - start, d.layers, stop - start, window, d.logits, d.vocab, stop,
                     32'h0);
        want_bounds.push_back(want_main.size());
        want_scored += new_end - stop;
        stop = new_end;
      end
    end
  endtask

  // Batched jobs, from the contract: step k runs each live sequence s with
  // n = P_s + k tokens on its window of T_s = min(n, C) rows, at X rows s*C
  // onward. The rows of both sequences form one list, sequence 0 first, and
  // every phase cuts its blocks from that list, so a block holds at most two
  // slot ranges. A sequence drops out after EOS or its N-th token.
  int list_row[$];
  int list_seq[$];
  int list_pos[$];

  function automatic op_t range_op(input op_kind_e kind, input int layer, input int row,
                                   input int count, input int seq);
    op_t op;
    op = op_plain(kind);
    op.layer = LAYER_W'(layer);
    op.row = POS_W'(row);
    op.count = BCOUNT_W'(count);
    op.seq = 1'(seq);
    return op;
  endfunction

  // Rows of sequence 0 in block b of n rows, or n when it has no second range
  function automatic int block_split(input int b, input int n);
    for (int i = 1; i < n; i++) if (list_seq[b+i] != list_seq[b]) return i;
    return 0;
  endfunction

  task automatic want_block_norms(input int b, input int n, input bit wsel);
    int  split;
    op_t op;
    split = block_split(b, n);
    op = range_op(OP_NORM, 0, list_row[b], (split != 0) ? split : n, list_seq[b]);
    op.wsel = wsel;
    want_main.push_back(op);
    if (split != 0) begin
      op = range_op(OP_NORM, 0, list_row[b+split], n - split, 1);
      op.slot = SLOT_W'(split);
      op.wsel = wsel;
      want_main.push_back(op);
    end
  endtask

  function automatic op_t block_matmul(input int layer, input matrix_e matrix, input int b,
                                       input int n);
    op_t op;
    int  split;
    split = block_split(b, n);
    op = range_op(OP_MATMUL, layer, list_row[b], n, list_seq[b]);
    op.matrix = matrix;
    op.split = BCOUNT_W'(split);
    op.row1 = POS_W'((split != 0) ? list_row[b+split] : 0);
    if (matrix == MAT_DOWN) op.codes = CREG_FCODES;
    return op;
  endfunction

  task automatic want_batched_step(input desc_t d, input int step, input bit live[2],
                                   input int rows[2], input bit decode[2], input bit spill[2],
                                   input int window0[$], input int window1[$]);
    op_t op;
    int  len;
    int  first[2];
    int  last [2];
    list_row.delete();
    list_seq.delete();
    list_pos.delete();
    for (int s = 0; s < 2; s++) begin
      if (!live[s]) continue;
      for (int p = decode[s] ? rows[s] - 1 : 0; p < rows[s]; p++) begin
        list_row.push_back(s * d.window + p);
        list_seq.push_back(s);
        list_pos.push_back(p);
      end
      first[s] = s * d.window + (decode[s] ? rows[s] - 1 : 0);
      last[s]  = s * d.window + rows[s] - 1;
    end
    len = list_row.size();

    foreach (list_row[i]) begin
      op = range_op(OP_EMBED, 0, list_row[i], 0, list_seq[i]);
      op.token = TOKEN_W'((list_seq[i] == 0) ? window0[list_pos[i]] : window1[list_pos[i]]);
      want_main.push_back(op);
    end
    for (int l = 0; l < d.layers; l++) begin
      if (l > 0) note_batched_bound(live, first, last);
      for (int set = 0; set < 2; set++) begin
        op = op_plain(OP_TBL_NORM);
        op.norm_sel = NORM_SEL_W'(2 * l + set);
        op.wsel = 1'(set);
        want_main.push_back(op);
      end
      for (int s = 0; s < 2; s++) begin
        if (!live[s] || !decode[s]) continue;
        for (int p = 0; p < rows[s] - 1; p += BLOCK_MAX) begin
          want_main.push_back(range_op(
                              OP_FILL,
                              l,
                              s * d.window + p,
                              (rows[s] - 1 - p < BLOCK_MAX) ? rows[s] - 1 - p : BLOCK_MAX,
                              s
                              ));
        end
      end
      for (int b = 0; b < len; b += BLOCK_MAX) begin
        int n;
        int split;
        n = (len - b < BLOCK_MAX) ? len - b : BLOCK_MAX;
        split = block_split(b, n);
        want_block_norms(b, n, 1'b0);
        want_main.push_back(block_matmul(l, MAT_K, b, n));
        want_main.push_back(block_matmul(l, MAT_V, b, n));
        if (spill[list_seq[b]])
          want_main.push_back(range_op(
                              OP_SPILL, l, list_row[b], (split != 0) ? split : n, list_seq[b]));
        if (split != 0 && spill[1])
          want_main.push_back(range_op(OP_SPILL, l, list_row[b+split], n - split, 1));
      end
      for (int b = 0; b < len; b += ATT_BLOCK_MAX) begin
        int n;
        n = (len - b < ATT_BLOCK_MAX) ? len - b : ATT_BLOCK_MAX;
        want_block_norms(b, n, 1'b0);
        want_main.push_back(block_matmul(l, MAT_Q, b, n));
        for (int i = 0; i < n; i++) begin
          op = range_op(OP_ATTEND, 0, list_row[b+i], 0, list_seq[b+i]);
          op.slot = SLOT_W'(i);
          want_main.push_back(op);
        end
        op = op_plain(OP_A8);
        op.count = BCOUNT_W'(n);
        op.src = VREG_A;
        op.codes = CREG_CODEBUF;
        want_main.push_back(op);
        want_main.push_back(block_matmul(l, MAT_O, b, n));
      end
      for (int b = 0; b < len; b += FFN_ROWS) begin
        int n;
        n = (len - b < FFN_ROWS) ? len - b : FFN_ROWS;
        want_block_norms(b, n, 1'b1);
        want_main.push_back(block_matmul(l, MAT_GATE, b, n));
        op = op_plain(OP_A8);
        op.count = BCOUNT_W'(n);
        op.src = VREG_F;
        op.codes = CREG_FCODES;
        want_main.push_back(op);
        want_main.push_back(block_matmul(l, MAT_DOWN, b, n));
      end
    end
    note_batched_bound(live, first, last);
    op = op_plain(OP_TBL_NORM);
    op.norm_sel = NORM_SEL_W'(2 * d.layers);
    want_main.push_back(op);
    for (int s = 0, slot = 0; s < 2; s++) begin
      if (!live[s]) continue;
      op = range_op(OP_NORM, 0, s * d.window + rows[s] - 1, 1, s);
      op.slot = SLOT_W'(slot++);
      want_main.push_back(op);
    end
    op = op_plain(OP_HEAD);
    if (live[0] && live[1]) begin
      op.count = BCOUNT_W'(2);
      op.addr = d.logits + 4 * step * d.vocab;
      op.addr1 = d.logits1 + 4 * step * d.vocab;
      op.rand_word = (d.mode == 4) ? mem_word(d.random + 4 * step) : 32'h0;
      op.rand_word1 = (d.mode == 4) ? mem_word(d.random1 + 4 * step) : 32'h0;
    end else begin
      op.count = BCOUNT_W'(1);
      op.seq   = live[1];
      op.addr  = (live[1] ? d.logits1 : d.logits) + 4 * step * d.vocab;
      if (d.mode == 4) op.rand_word = mem_word((live[1] ? d.random1 : d.random) + 4 * step);
    end
    want_main.push_back(op);
  endtask

  // Live rows of both sequences at a layer boundary, the first live range
  // first
  task automatic note_batched_bound(input bit live[2], input int first[2], input int last[2]);
    if (live[0] && live[1])
      note_layer_bound(first[0], last[0] - first[0] + 1, first[1], last[1] - first[1] + 1);
    else if (live[0]) note_layer_bound(first[0], last[0] - first[0] + 1);
    else note_layer_bound(first[1], last[1] - first[1] + 1);
  endtask

  task automatic want_batched_job(input desc_t d, input int prompt0[$], input int prompt1[$]);
    int seq0[$];
    int seq1[$];
    bit live[2];
    want_main.delete();
    want_bounds.delete();
    want_layer_at.delete();
    want_layer_row.delete();
    want_layer_count.delete();
    want_layer_row1.delete();
    want_layer_count1.delete();
    want_tokens.delete();
    want_tokens1.delete();
    want_generated = 0;
    want_generated1 = 0;
    want_scored = 0;
    want_decodes = 0;
    want_main.push_back(op_plain(OP_TBL_JOB));
    seq0 = prompt0;
    seq1 = prompt1;
    live[0] = 1'b1;
    live[1] = 1'b1;
    for (int k = 0; live[0] || live[1]; k++) begin
      int rows[2];
      bit decode[2];
      bit spill[2];
      int window0[$];
      int window1[$];
      for (int s = 0; s < 2; s++) begin
        int n;
        n = ((s == 0) ? d.prompt : d.prompt1) + k;
        rows[s] = (n < d.window) ? n : d.window;
        decode[s] = live[s] && d.kv_en != 0 && k > 0 && n <= d.window;
        spill[s] = live[s] && d.kv_en != 0 && n < d.window;
        if (decode[s]) want_decodes++;
      end
      for (int i = seq0.size() - rows[0]; i < seq0.size(); i++) window0.push_back(seq0[i]);
      for (int i = seq1.size() - rows[1]; i < seq1.size(); i++) window1.push_back(seq1[i]);
      want_batched_step(d, k, live, rows, decode, spill, window0, window1);
      want_bounds.push_back(want_main.size());
      if (live[0]) begin
        seq0.push_back(head_list[k]);
        want_tokens.push_back(head_list[k]);
        want_generated++;
        if (head_list[k] == EOS_TOKEN || k + 1 == d.count) live[0] = 1'b0;
      end
      if (live[1]) begin
        seq1.push_back(head_list1[k]);
        want_tokens1.push_back(head_list1[k]);
        want_generated1++;
        if (head_list1[k] == EOS_TOKEN || k + 1 == d.count1) live[1] = 1'b0;
      end
    end
  endtask

  // Section addresses at the table load
  bit job_checked;

  always_ff @(posedge clk) begin
    if (!rst_n || count_clear) job_checked <= 1'b0;
    if (rst_n && op_wld.valid && op_wld.ready && op_wld.op.kind == OP_TBL_JOB) begin
      desc_t  c;
      longint d;
      longint layer_bytes;
      longint trit;
      longint alpha;
      longint emb;
      longint scale;
      longint norm;
      longint cosine;
      longint sine;
      longint exp_table;
      c = cur[bus_session];
      d = 32 * c.heads;
      layer_bytes = (4 * d * d + 3 * d * c.ffn) / 4;
      trit = c.image + 8;
      alpha = trit + c.layers * layer_bytes;
      emb = alpha + 28 * c.layers;
      scale = emb + c.vocab * d;
      norm = scale + 4 * c.vocab;
      cosine = norm + 2 * d * (2 * c.layers + 1);
      sine = cosine + 64 * c.p_rope;
      exp_table = sine + 64 * c.p_rope;
      if (job.job.d != DIM_W'(d) || job.job.f != FDIM_W'(c.ffn) ||
          job.job.v != VOCAB_W'(c.vocab) || job.job.c != COUNT_W'(c.window) ||
          job.job.layers != 5'(c.layers) || job.job.heads != 5'(c.heads) ||
          job.job.p_rope != COUNT_W'(c.p_rope) || job.job.mode != mode_e'(c.mode) ||
          job.job.layer_bytes != 32'(layer_bytes) || job.job.trit_base != 32'(trit) ||
          job.job.alpha_base != 32'(alpha) || job.job.emb_base != 32'(emb) ||
          job.job.scale_base != 32'(scale) || job.job.norm_base != 32'(norm) ||
          job.job.cos_base != 32'(cosine) || job.job.sin_base != 32'(sine) ||
          job.job.exp_base != 32'(exp_table) || job.job.sig_base != 32'(exp_table + 4100) ||
          job.job.tokens_base != c.tokens || job.job.logits_base != c.logits ||
          job.job.kv_base != c.kv || job.job.rand_base != c.random ||
          job.job.batched != (c.mode == 3 || c.mode == 4) ||
          (job.job.batched && job.job.kv_base1 != c.kv1))
        $fatal(1, "job shape or section address mismatch");
      job_checked <= 1'b1;
    end
  end

  // Ring control
  int tail[RINGS];

  task automatic tick(input int n);
    repeat (n) @(posedge clk);
  endtask

  desc_t base_desc;

  // Ring 1 jobs take their buffers 4 MiB higher, which is how session_of
  // tells the sessions apart
  function automatic desc_t make_desc(input int mode, input int window, input int prompt,
                                      input int count, input int layers, input int heads,
                                      input int ffn, input int vocab, input int ring = 0);
    desc_t d;
    int unsigned offset;
    offset = (ring == 0) ? 0 : 32'h0040_0000;
    d.mode = mode;
    d.kv_en = 0;
    d.layers = layers;
    d.heads = heads;
    d.ffn = ffn;
    d.vocab = vocab;
    d.window = window;
    d.p_rope = window;
    d.prompt = prompt;
    d.count = count;
    d.image = 32'h0100_0000;
    d.tokens = 32'h0020_0000 + offset + 32'(16 * $urandom_range(7, 0));
    d.logits = 32'h0030_0000 + offset;
    d.kv = 32'h0040_0000 + offset;
    d.random = 32'h0050_0000 + offset;
    d.save = 32'hdead_beef;
    d.seq1 = 32'hdead_beef;
    d.prompt1 = 0;
    d.count1 = 0;
    d.tokens1 = 0;
    d.logits1 = 0;
    d.kv1 = 0;
    d.random1 = 0;
    return d;
  endfunction

  // A batched job: sequence 1 keeps its buffers 512 KiB above sequence 0's
  // and its block in a page of its ring
  function automatic desc_t make_batched(input int mode, input int window, input int prompt,
                                         input int count, input int prompt1, input int count1,
                                         input int layers, input int heads, input int ffn,
                                         input int vocab, input int ring = 0);
    desc_t d;
    d = make_desc(mode, window, prompt, count, layers, heads, ffn, vocab, ring);
    d.seq1 = ring_base(ring) + 32'h2000;
    d.prompt1 = prompt1;
    d.count1 = count1;
    d.tokens1 = d.tokens + 32'h0008_0000;
    d.logits1 = d.logits + 32'h0008_0000;
    d.kv1 = d.kv + 32'h0008_0000;
    d.random1 = d.random + 32'h0008_0000;
    return d;
  endfunction

  task automatic write_desc(input int slot, input desc_t d, input int ring = 0);
    int unsigned a;
    a = ring_base(ring) + 64 * slot;
    put_word(a + 0, 32'(d.mode) | (32'(d.kv_en) << 8));
    put_word(a + 4, 32'(d.layers) | (32'(d.heads) << 8) | (32'(d.ffn) << 16));
    put_word(a + 8, 32'(d.vocab) | (32'(d.window) << 16));
    put_word(a + 12, 32'(d.p_rope));
    put_word(a + 16, 32'(d.prompt) | (32'(d.count) << 16));
    put_word(a + 20, d.image);
    put_word(a + 24, d.tokens);
    put_word(a + 28, d.logits);
    put_word(a + 32, d.kv);
    put_word(a + 36, d.random);
    put_word(a + 40, d.save);
    put_word(a + 44, d.seq1);
    for (int i = 48; i < 64; i++) mem[a+i] = 8'hee;
    if ((d.mode == 3 || d.mode == 4) && d.seq1[3:0] == 0) begin
      put_word(d.seq1 + 0, 32'(d.prompt1) | (32'(d.count1) << 16));
      put_word(d.seq1 + 4, d.tokens1);
      put_word(d.seq1 + 8, d.logits1);
      put_word(d.seq1 + 12, d.kv1);
      put_word(d.seq1 + 16, d.random1);
      for (int i = 20; i < 32; i += 4) put_word(d.seq1 + i, 32'hbad0_0000 + i);
    end
  endtask

  // Prompt tokens below the vocabulary, with a guard pattern after them
  task automatic write_tokens(input desc_t d, output int tokens[$]);
    tokens.delete();
    for (int i = 0; i < d.prompt; i++) begin
      tokens.push_back($urandom_range(d.vocab - 1, 0));
      put_token(d.tokens + 2 * i, tokens[i]);
    end
    for (int i = 2 * d.prompt; i < 2 * (d.prompt + d.count) + 32; i++) mem[d.tokens+i] = 8'ha5;
    for (int k = 0; k < d.count + 4; k++) put_word(d.random + 4 * k, $urandom());
  endtask

  // Both prompts, each with its guard pattern and random words. With
  // same_prompts set, sequence 1's prompt is a copy of sequence 0's in its
  // own buffer.
  bit same_prompts;

  task automatic write_batched_tokens(input desc_t d, output int tokens0[$], output int tokens1[$]);
    desc_t one;
    write_tokens(d, tokens0);
    one = d;
    one.prompt = d.prompt1;
    one.count = d.count1;
    one.tokens = d.tokens1;
    one.random = d.random1;
    write_tokens(one, tokens1);
    if (same_prompts) begin
      tokens1 = tokens0;
      foreach (tokens0[i]) put_token(d.tokens1 + 2 * i, tokens0[i]);
    end
  endtask

  // Random word reads of a batched job: in step k the live sequences read
  // RAND_s + 4 k, sequence 0 first
  task automatic expect_batched_rand(input desc_t d, input int steps0, input int steps1);
    int unsigned want[$];
    int unsigned seen[$];
    for (int k = 0; k < steps0 || k < steps1; k++) begin
      if (d.mode == 4 && k < steps0) want.push_back(d.random + 4 * k);
      if (d.mode == 4 && k < steps1) want.push_back(d.random1 + 4 * k);
    end
    foreach (rd_log_addr[i]) begin
      if (in_range(
              rd_log_addr[i], d.random, d.random + 32'h1_0000
          ) || in_range(
              rd_log_addr[i], d.random1, d.random1 + 32'h1_0000
          )) begin
        if (rd_log_words[i] != 1) $fatal(1, "random word read of %0d words", rd_log_words[i]);
        seen.push_back(rd_log_addr[i]);
      end
    end
    if (seen != want)
      $fatal(
          1,
          "%0d random word reads, want %0d (first %h, want %h)",
          seen.size(),
          want.size(),
          (seen.size() != 0) ? seen[0] : 0,
          (want.size() != 0) ? want[0] : 0
      );
    checks++;
  endtask

  // Window reads of a batched job: sequence 0's prompt before sequence 1's
  task automatic expect_window_order(input desc_t d);
    int last0;
    int first1;
    last0  = -1;
    first1 = -1;
    foreach (rd_log_addr[i]) begin
      if ((rd_log_addr[i] & ~32'h7_ffff) == (d.tokens & ~32'h7_ffff)) last0 = i;
      if (first1 < 0 && (rd_log_addr[i] & ~32'h7_ffff) == (d.tokens1 & ~32'h7_ffff)) first1 = i;
    end
    if (last0 < 0 || first1 < 0 || first1 < last0)
      $fatal(
          1, "window reads out of order: sequence 0 last %0d, sequence 1 first %0d", last0, first1
      );
    checks++;
  endtask

  // Random word reads: exactly one word per generated step, in step order
  task automatic expect_rand_reads(input desc_t d, input int steps);
    int k;
    k = 0;
    foreach (rd_log_addr[i]) begin
      if (rd_log_addr[i] >= d.random && rd_log_addr[i] < d.random + 32'h1_0000) begin
        if (d.mode != 1) $fatal(1, "random word read at %h in mode %0d", rd_log_addr[i], d.mode);
        if (rd_log_addr[i] != d.random + 4 * k || rd_log_words[i] != 1)
          $fatal(
              1,
              "random word read %0d at %h for %0d words, want %h",
              k,
              rd_log_addr[i],
              rd_log_words[i],
              d.random + 4 * k
          );
        k++;
      end
    end
    if (steps >= 0 && k != steps) $fatal(1, "%0d random word reads, want %0d", k, steps);
    checks++;
  endtask

  // A job posted on a ring takes the head tokens in head_list. Without
  // clear the logs of a job already running on the other ring stay.
  task automatic post(input desc_t d, input int ring = 0, input bit clear = 1'b1);
    write_desc(tail[ring], d, ring);
    cur[ring] = d;
    session_heads[ring] = head_list;
    session_heads1[ring] = head_list1;
    @(negedge clk);
    head_used[ring]  = 0;
    head_used1[ring] = 0;
    if (clear) begin
      count_clear = 1'b1;
      @(negedge clk);
      count_clear = 1'b0;
    end
    tail[ring] = (tail[ring] + 1) % RING_SIZE;
    ring_tail[ring] = 16'(tail[ring]);
  endtask

  function automatic int completions_pending(input int ring);
    return completed[ring] - completions_read[ring];
  endfunction

  task automatic wait_done(output completion_t done, input longint limit, input int ring = 0);
    longint start;
    start = cycle;
    while (completions_pending(
        ring
    ) == 0) begin
      @(posedge clk);
      if (cycle - start > limit)
        $fatal(
            1,
            "ring %0d: no completion after %0d cycles (busy %b, %0d operations in %0d turns)",
            ring,
            limit,
            ring_busy,
            seen_main.size(),
            turns_seen()
        );
    end
    done = completions[ring][completions_read[ring]];
    completions_read[ring]++;
    tick(2);
  endtask

  task automatic expect_status(input int slot, input completion_t done, input int code,
                               input int unsigned detail, input bit ring_err, input int generated,
                               input int scored, input bit written, input int ring = 0);
    int unsigned a;
    a = ring_base(ring) + 64 * slot;
    if (done.code != code || done.detail != detail || done.ring_err != ring_err)
      $fatal(
          1,
          "completion code %0d detail %h ring_err %0b, want %0d %h %0b",
          done.code,
          done.detail,
          done.ring_err,
          code,
          detail,
          ring_err
      );
    if (written) begin
      if (mem_word(
              a + 48
          ) != 32'(code) || mem_word(
              a + 60
          ) != detail || (generated >= 0 && mem_word(
              a + 52
          ) != 32'(generated)) || (scored >= 0 && mem_word(
              a + 56
          ) != 32'(scored)))
        $fatal(
            1,
            "status block %h %h %h %h, want %0d %0d %0d %h",
            mem_word(
                a + 48
            ),
            mem_word(
                a + 52
            ),
            mem_word(
                a + 56
            ),
            mem_word(
                a + 60
            ),
            code,
            generated,
            scored,
            detail
        );
    end
    checks++;
  endtask

  task automatic expect_ops(input bit whole);
    op_t want_wld[$];
    foreach (want_main[i]) begin
      if (want_main[i].kind == OP_MATMUL || want_main[i].kind == OP_TBL_JOB ||
          want_main[i].kind == OP_TBL_NORM)
        want_wld.push_back(want_main[i]);
    end
    if (whole && seen_main.size() != want_main.size())
      $fatal(1, "saw %0d operations, want %0d", seen_main.size(), want_main.size());
    if (seen_main.size() > want_main.size()) $fatal(1, "more operations than the job loop");
    foreach (seen_main[i]) begin
      if (seen_main[i] != want_main[i])
        $fatal(
            1,
            "operation %0d is %s %h, want %s %h",
            i,
            seen_main[i].kind.name(),
            seen_main[i],
            want_main[i].kind.name(),
            want_main[i]
        );
    end
    if (seen_wld.size() > want_wld.size()) $fatal(1, "more loader operations than the job loop");
    if (whole && seen_wld.size() != want_wld.size()) $fatal(1, "loader operations missing");
    foreach (seen_wld[i]) begin
      if (seen_wld[i] != want_wld[i]) $fatal(1, "loader operation %0d differs", i);
    end
    checks++;
  endtask

  task automatic expect_tokens(input desc_t d, input int generated);
    for (int i = 0; i < generated; i++) begin
      int unsigned a;
      a = d.tokens + 2 * (d.prompt + i);
      if ({mem_byte(a + 1), mem_byte(a)} != 16'(want_tokens[i]))
        $fatal(
            1,
            "token %0d in memory is %h, want %h",
            d.prompt + i,
            {
              mem_byte(a + 1), mem_byte(a)
            },
            want_tokens[i]
        );
    end
    for (int i = 2 * (d.prompt + generated); i < 2 * (d.prompt + d.count) + 32; i++) begin
      if (mem_byte(d.tokens + i) != 8'ha5) $fatal(1, "token write touched byte %0d", i);
    end
    checks++;
  endtask

  // A job that must end with OK, checked op by op
  task automatic run_good(input desc_t d, input int heads[$], input int ring = 0);
    int tokens[$];
    completion_t done;
    int slot;
    slot = tail[ring];
    write_tokens(d, tokens);
    head_list = heads;
    want_job(d, tokens);
    post(d, ring);
    wait_done(done, 2_000_000, ring);
    expect_status(slot, done, CODE_OK, 0, 1'b0, want_generated, want_scored, 1'b1, ring);
    expect_ops(1'b1);
    foreach (seen_session[i]) begin
      if (seen_session[i] != ring) $fatal(1, "operation %0d issued for the other session", i);
    end
    if (leading_ok(
            token_items[ring]
        ) != ((d.mode != 2) ? want_generated : 0) || (d.mode == 2 && leading_ok(
            row_items[ring]
        ) != want_scored))
      $fatal(
          1,
          "the bus answered %0d tokens and %0d rows",
          leading_ok(
              token_items[ring]
          ),
          leading_ok(
              row_items[ring]
          )
      );
    if (d.mode != 2) expect_tokens(d, want_generated);
    expect_rand_reads(d, (d.mode == 1) ? want_generated : 0);
    if (!job_checked) $fatal(1, "section addresses not checked");
    if (last_desc_addr[ring] != ring_base(ring) + 64 * slot || last_desc_words[ring] != 12)
      $fatal(1, "descriptor read at %h for %0d words", last_desc_addr[ring], last_desc_words[ring]);
    $display("ring %0d job slot %0d mode %0d P %0d N %0d C %0d: %0d ops, generated %0d scored %0d",
             ring, slot, d.mode, d.prompt, d.count, d.window, seen_main.size(), want_generated,
             want_scored);
  endtask

  // Status block of a batched job: the source in CODE bits 9:8 and one token
  // count per sequence in GENERATED
  task automatic expect_batched_status(input int slot, input completion_t done, input int code,
                                       input int src, input int unsigned detail, input bit ring_err,
                                       input int generated0, input int generated1,
                                       input int ring = 0);
    int unsigned a;
    a = ring_base(ring) + 64 * slot;
    if (done.code != code || done.detail != detail || done.ring_err != ring_err)
      $fatal(
          1,
          "completion code %0d detail %h ring_err %0b, want %0d %h %0b",
          done.code,
          done.detail,
          done.ring_err,
          code,
          detail,
          ring_err
      );
    if (mem_word(
            a + 48
        ) != (32'(code) | (32'(src) << 8)) || mem_word(
            a + 52
        ) != (32'(generated0) | (32'(generated1) << 16)) || mem_word(
            a + 56
        ) != 0 || mem_word(
            a + 60
        ) != detail)
      $fatal(
          1,
          "status block %h %h %h %h, want code %0d source %0d generated %0d and %0d",
          mem_word(
              a + 48
          ),
          mem_word(
              a + 52
          ),
          mem_word(
              a + 56
          ),
          mem_word(
              a + 60
          ),
          code,
          src,
          generated0,
          generated1
      );
    checks++;
  endtask

  // Tokens of both sequences in memory, and nothing written past them
  task automatic expect_batched_tokens(input desc_t d, input int generated0, input int generated1);
    desc_t one;
    int keep[$];
    expect_tokens(d, generated0);
    keep = want_tokens;
    one = d;
    one.prompt = d.prompt1;
    one.count = d.count1;
    one.tokens = d.tokens1;
    want_tokens = want_tokens1;
    expect_tokens(one, generated1);
    want_tokens = keep;
  endtask

  // A batched job that must end with OK, checked op by op
  task automatic run_batched_good(input desc_t d, input int heads0[$], input int heads1[$],
                                  input int ring = 0);
    int tokens0[$];
    int tokens1[$];
    completion_t done;
    int slot;
    slot = tail[ring];
    write_batched_tokens(d, tokens0, tokens1);
    head_list  = heads0;
    head_list1 = heads1;
    want_batched_job(d, tokens0, tokens1);
    post(d, ring);
    wait_done(done, 4_000_000, ring);
    expect_batched_status(slot, done, CODE_OK, 0, 0, 1'b0, want_generated, want_generated1, ring);
    expect_ops(1'b1);
    foreach (seen_session[i]) begin
      if (seen_session[i] != ring) $fatal(1, "operation %0d issued for the other session", i);
    end
    if (leading_ok_seq(ring, 0) != want_generated || leading_ok_seq(ring, 1) != want_generated1)
      $fatal(
          1, "the bus answered %0d and %0d tokens", leading_ok_seq(ring, 0), leading_ok_seq(ring, 1)
      );
    expect_batched_tokens(d, want_generated, want_generated1);
    expect_batched_rand(d, want_generated, want_generated1);
    expect_window_order(d);
    if (!job_checked) $fatal(1, "section addresses not checked");
    if (block_reads[ring] != 1) $fatal(1, "%0d sequence block reads", block_reads[ring]);
    $display(
        "ring %0d batched job slot %0d mode %0d P %0d/%0d N %0d/%0d C %0d: %0d ops, %0d decodes, generated %0d and %0d",
        ring, slot, d.mode, d.prompt, d.prompt1, d.count, d.count1, d.window, seen_main.size(),
        want_decodes, want_generated, want_generated1);
  endtask

  // A cached generation job, with the number of decode steps it must hold
  task automatic run_kv(input desc_t d, input int decodes);
    run_good(d, random_heads(d.count, d.vocab));
    if (want_decodes != decodes)
      $fatal(1, "%0d cached decode steps in the expected job, want %0d", want_decodes, decodes);
  endtask

  // A bad descriptor: only its read, the sequence block read of a batched
  // job with an aligned SEQ1 (reads = 2), and the status write
  task automatic run_bad(input desc_t d, input string what, input int ring = 0,
                         input int reads = 1);
    completion_t done;
    int slot;
    slot = tail[ring];
    want_main.delete();
    post(d, ring);
    wait_done(done, 10_000, ring);
    expect_status(slot, done, CODE_BAD_DESCRIPTOR, 0, 1'b0, 0, 0, 1'b1, ring);
    if (seen_main.size() != 0 || seen_wld.size() != 0 || rd_reqs != reads || wr_reqs != 1)
      $fatal(
          1,
          "%s: traffic beyond descriptor and status (%0d ops, %0d reads, %0d writes)",
          what,
          seen_main.size() + seen_wld.size(),
          rd_reqs,
          wr_reqs
      );
  endtask

  // ABORT as sn_csr raises it, which also clears ENABLE
  task automatic abort_job(output longint when, input int ring = 0);
    @(negedge clk);
    ring_abort[ring] = 1'b1;
    when = cycle;
    @(negedge clk);
    ring_abort[ring]  = 1'b0;
    ring_enable[ring] = 1'b0;
  endtask

  // Two rings at once. Each ring's expected job is kept apart, and the
  // operations are then checked against the order the turns must give.
  op_t plan_ops[RINGS][$];
  int plan_bounds[RINGS][$];
  int plan_heads[RINGS][$];
  int plan_heads1[RINGS][$];
  int plan_tokens[RINGS][$];
  int plan_tokens1[RINGS][$];
  int plan_generated[RINGS];
  int plan_generated1[RINGS];
  int plan_scored[RINGS];
  int plan_layer_at[RINGS][$];
  int plan_layer_row[RINGS][$];
  int plan_layer_count[RINGS][$];
  int plan_layer_row1[RINGS][$];
  int plan_layer_count1[RINGS][$];
  int plan_slot[RINGS];
  bit plan_switch[RINGS];
  desc_t plan_desc[RINGS];
  op_t merged_ops[$];
  int merged_session[$];

  task automatic plan_job(input int ring, input desc_t d, input int heads[$]);
    int tokens[$];
    int none  [$];
    write_tokens(d, tokens);
    head_list = heads;
    head_list1.delete();
    want_job(d, tokens);
    plan_keep(ring, d, heads, none);
  endtask

  task automatic plan_batched(input int ring, input desc_t d, input int heads[$],
                              input int heads1[$]);
    int tokens [$];
    int tokens1[$];
    write_batched_tokens(d, tokens, tokens1);
    head_list  = heads;
    head_list1 = heads1;
    want_batched_job(d, tokens, tokens1);
    plan_keep(ring, d, heads, heads1);
  endtask

  task automatic plan_keep(input int ring, input desc_t d, input int heads[$], input int heads1[$]);
    plan_ops[ring] = want_main;
    plan_bounds[ring] = want_bounds;
    plan_heads[ring] = heads;
    plan_heads1[ring] = heads1;
    plan_tokens[ring] = want_tokens;
    plan_tokens1[ring] = want_tokens1;
    plan_generated[ring] = want_generated;
    plan_generated1[ring] = want_generated1;
    plan_scored[ring] = want_scored;
    plan_layer_at[ring] = want_layer_at;
    plan_layer_row[ring] = want_layer_row;
    plan_layer_count[ring] = want_layer_count;
    plan_layer_row1[ring] = want_layer_row1;
    plan_layer_count1[ring] = want_layer_count1;
    plan_desc[ring] = d;
  endtask

  // Doorbells of both rings in one cycle
  task automatic post_both();
    for (int r = 0; r < RINGS; r++) begin
      plan_slot[r]   = tail[r];
      plan_switch[r] = ring_layer_switch[r];
      write_desc(tail[r], plan_desc[r], r);
      cur[r] = plan_desc[r];
      session_heads[r] = plan_heads[r];
      session_heads1[r] = plan_heads1[r];
    end
    @(negedge clk);
    for (int r = 0; r < RINGS; r++) begin
      head_used[r]  = 0;
      head_used1[r] = 0;
    end
    count_clear = 1'b1;
    @(negedge clk);
    count_clear = 1'b0;
    for (int r = 0; r < RINGS; r++) begin
      tail[r] = (tail[r] + 1) % RING_SIZE;
      ring_tail[r] = 16'(tail[r]);
    end
  endtask

  // The save or the restore of rows row to row + count - 1, in blocks of at
  // most 64 rows
  task automatic merge_rows(input op_kind_e kind, input int ring, input int row, input int count);
    for (int first = row; first < row + count; first += BLOCK_MAX) begin
      op_t op;
      op = op_plain(kind);
      op.row = POS_W'(first);
      op.count = BCOUNT_W'((row + count - first < BLOCK_MAX) ? row + count - first : BLOCK_MAX);
      op.addr = plan_desc[ring].save & ~32'hf;
      merged_ops.push_back(op);
      merged_session.push_back(ring);
    end
  endtask

  // Ring 0 takes the first turn. While the other ring has work, a turn ends
  // at the next boundary: the end of a step or window, and for a ring that
  // switches by layer also the layer boundaries, where the live rows are
  // saved. A resumed turn starts with a table load when the two jobs use
  // different tables, then restores the rows a layer boundary saved. Ring 1
  // stops after steps1 steps when it is aborted while parked.
  task automatic merge_turns(input bit reload, input int steps1);
    int pos[RINGS];
    int stop[RINGS];
    int next_step[RINGS];
    int next_layer[RINGS];
    bit started[RINGS];
    int parked_row[RINGS];
    int parked_count[RINGS];
    int parked_row1[RINGS];
    int parked_count1[RINGS];
    int turn;
    int last;
    merged_ops.delete();
    merged_session.delete();
    for (int r = 0; r < RINGS; r++) begin
      int steps;
      steps = (r == 1 && steps1 >= 0) ? steps1 : plan_bounds[r].size();
      stop[r] = (steps > 0) ? plan_bounds[r][steps-1] : 0;
      pos[r] = 0;
      next_step[r] = 0;
      next_layer[r] = plan_switch[r] ? 0 : plan_layer_at[r].size();
      started[r] = 1'b0;
      parked_count[r] = 0;
      parked_count1[r] = 0;
    end
    turn = 0;
    last = -1;
    while (pos[0] < stop[0] || pos[1] < stop[1]) begin
      int r;
      r = (pos[turn] < stop[turn]) ? turn : 1 - turn;
      if (started[r] && last != r) begin
        if (reload) begin
          merged_ops.push_back(op_plain(OP_TBL_JOB));
          merged_session.push_back(r);
        end
        if (parked_count[r] != 0) merge_rows(OP_RESTORE, r, parked_row[r], parked_count[r]);
        if (parked_count1[r] != 0) merge_rows(OP_RESTORE, r, parked_row1[r], parked_count1[r]);
        parked_count[r]  = 0;
        parked_count1[r] = 0;
      end
      forever begin
        int bound;
        bit layer;
        layer = next_layer[r] < plan_layer_at[r].size() &&
            plan_layer_at[r][next_layer[r]] < plan_bounds[r][next_step[r]];
        bound = layer ? plan_layer_at[r][next_layer[r]] : plan_bounds[r][next_step[r]];
        for (int i = pos[r]; i < bound; i++) begin
          merged_ops.push_back(plan_ops[r][i]);
          merged_session.push_back(r);
        end
        pos[r] = bound;
        if (pos[r] >= stop[r]) break;
        if (pos[1-r] < stop[1-r]) begin
          if (layer) begin
            parked_row[r] = plan_layer_row[r][next_layer[r]];
            parked_count[r] = plan_layer_count[r][next_layer[r]];
            parked_row1[r] = plan_layer_row1[r][next_layer[r]];
            parked_count1[r] = plan_layer_count1[r][next_layer[r]];
            merge_rows(OP_SAVE, r, parked_row[r], parked_count[r]);
            if (parked_count1[r] != 0) merge_rows(OP_SAVE, r, parked_row1[r], parked_count1[r]);
            next_layer[r]++;
          end else begin
            next_step[r]++;
          end
          break;
        end
        if (layer) next_layer[r]++;
        else next_step[r]++;
      end
      started[r] = 1'b1;
      last = r;
      turn = 1 - r;
    end
  endtask

  function automatic int turns_seen();
    int n;
    n = 0;
    foreach (seen_session[i]) if (i == 0 || seen_session[i] != seen_session[i-1]) n++;
    return n;
  endfunction

  // A save or a restore is defined by its rows and its address alone
  function automatic bit op_match(input op_t seen, input op_t want);
    if (want.kind == OP_SAVE || want.kind == OP_RESTORE)
      return seen.kind == want.kind && seen.row == want.row && seen.count == want.count &&
          seen.addr == want.addr;
    return seen == want;
  endfunction

  task automatic expect_merged();
    int w;
    foreach (seen_main[i]) begin
      if (i >= merged_ops.size()) $fatal(1, "more operations than the two job loops");
      if (!op_match(seen_main[i], merged_ops[i]) || seen_session[i] != merged_session[i])
        $fatal(
            1,
            "operation %0d is %s %h of session %0d, want %s %h of session %0d",
            i,
            seen_main[i].kind.name(),
            seen_main[i],
            seen_session[i],
            merged_ops[i].kind.name(),
            merged_ops[i],
            merged_session[i]
        );
    end
    if (seen_main.size() != merged_ops.size())
      $fatal(1, "saw %0d operations, want %0d", seen_main.size(), merged_ops.size());
    w = 0;
    foreach (merged_ops[i]) begin
      if (merged_ops[i].kind == OP_MATMUL || merged_ops[i].kind == OP_TBL_JOB ||
          merged_ops[i].kind == OP_TBL_NORM) begin
        if (w >= seen_wld.size() || seen_wld[w] != merged_ops[i] ||
            seen_wld_session[w] != merged_session[i])
          $fatal(1, "loader operation %0d differs", w);
        w++;
      end
    end
    if (w != seen_wld.size()) $fatal(1, "%0d loader operations, want %0d", seen_wld.size(), w);
    checks++;
  endtask

  // Status, tokens or rows and random words of one ring's planned job
  task automatic expect_plan(input int ring, input completion_t done, input int code,
                             input int generated, input int scored);
    desc_t d;
    d = plan_desc[ring];
    expect_status(plan_slot[ring], done, code, 0, 1'b0, generated, scored, 1'b1, ring);
    if (d.mode != 2) begin
      want_tokens = plan_tokens[ring];
      expect_tokens(d, generated);
      if (leading_ok(token_items[ring]) != generated)
        $fatal(1, "ring %0d: the bus answered %0d tokens", ring, leading_ok(token_items[ring]));
    end else if (leading_ok(row_items[ring]) != scored) begin
      $fatal(1, "ring %0d: the bus answered %0d rows", ring, leading_ok(row_items[ring]));
    end
    expect_rand_reads(d, (d.mode == 1) ? generated : 0);
    if (last_desc_addr[ring] != ring_base(
            ring
        ) + 64 * plan_slot[ring] || last_desc_words[ring] != 12)
      $fatal(1, "ring %0d: descriptor read at %h", ring, last_desc_addr[ring]);
  endtask

  // Status, tokens of both sequences and random words of one ring's planned
  // batched job that ends with OK
  task automatic expect_batched_plan(input int ring, input completion_t done);
    desc_t d;
    int keep[$];
    int keep1[$];
    d = plan_desc[ring];
    expect_batched_status(plan_slot[ring], done, CODE_OK, 0, 0, 1'b0, plan_generated[ring],
                          plan_generated1[ring], ring);
    keep = want_tokens;
    keep1 = want_tokens1;
    want_tokens = plan_tokens[ring];
    want_tokens1 = plan_tokens1[ring];
    expect_batched_tokens(d, plan_generated[ring], plan_generated1[ring]);
    want_tokens  = keep;
    want_tokens1 = keep1;
    if (leading_ok_seq(
            ring, 0
        ) != plan_generated[ring] || leading_ok_seq(
            ring, 1
        ) != plan_generated1[ring])
      $fatal(
          1,
          "ring %0d: the bus answered %0d and %0d tokens",
          ring,
          leading_ok_seq(
              ring, 0
          ),
          leading_ok_seq(
              ring, 1
          )
      );
    expect_batched_rand(d, plan_generated[ring], plan_generated1[ring]);
  endtask

  function automatic int_list_t random_heads(input int count, input int vocab);
    int_list_t heads;
    for (int i = 0; i < count; i++) heads.push_back($urandom_range(vocab - 1, 3));
    return heads;
  endfunction

  `include "sn_tb_seed.sv"

  initial begin
    desc_t d;
    int_list_t heads;
    int_list_t heads1;
    completion_t done;
    int slot;
    int tokens[$];
    int tokens1[$];
    longint abort_cycle;
    int waited;
    int rows_held;
    int rows_in_flight;
    string what;

    seed_random(20260);
    checks = 0;
    count_clear = 1'b0;
    rst_n = 1'b0;
    for (int r = 0; r < RINGS; r++) begin
      tail[r] = 0;
      completions_read[r] = 0;
      ring_enable[r] = 1'b0;
      ring_tail[r] = '0;
      ring_abort[r] = 1'b0;
      ring_layer_switch[r] = 1'b0;
    end
    wld_fault_at = -1;
    nrm_fault_at = -1;
    rd_err_lo = 0;
    rd_err_hi = 0;
    wr_err_lo = 0;
    wr_err_hi = 0;
    rd_err_code = CODE_AXI_SLVERR;
    wr_err_code = CODE_AXI_DECERR;
    aw_stall = 1'b0;
    rd_beat_gap = 0;
    flush_keeps_queued = 1'b0;
    same_prompts = 1'b0;
    b_lat_min = 3;
    b_lat_max = MAX_LATENCY;
    tick(4);
    rst_n = 1'b1;
    tick(2);
    @(negedge clk);
    ring_enable[0] = 1'b1;

    // Greedy generation at C = 16, P below, at and above C
    run_good(make_desc(0, 16, 5, 3, 2, 2, 64, 100), random_heads(3, 100));
    run_good(make_desc(0, 16, 16, 4, 1, 1, 32, 64), random_heads(4, 64));
    run_good(make_desc(0, 16, 21, 3, 1, 4, 48, 200), random_heads(3, 200));
    run_good(make_desc(0, 16, 23, 2, 2, 1, 16, 64), random_heads(2, 64));

    // T = 1, and a stop at EOS
    run_good(make_desc(0, 16, 1, 2, 1, 1, 16, 64), random_heads(2, 64));
    heads = random_heads(5, 64);
    heads[2] = EOS_TOKEN;
    run_good(make_desc(0, 16, 9, 5, 1, 1, 16, 64), heads);

    // Several blocks per phase, and a window that wraps the buffer
    run_good(make_desc(0, 128, 100, 1, 1, 4, 336, 256), random_heads(1, 256));
    run_good(make_desc(0, 2, 3, 140, 1, 1, 16, 64), random_heads(140, 64));
    run_good(make_desc(0, 16, 12, 140, 1, 1, 16, 64), random_heads(140, 64));

    // Scoring
    run_good(make_desc(2, 16, 40, 0, 1, 2, 32, 128), random_heads(40, 128));
    run_good(make_desc(2, 16, 2, 0, 1, 1, 16, 64), random_heads(1, 64));
    run_good(make_desc(2, 16, 17, 9, 2, 1, 16, 64), random_heads(16, 64));

    // Sampled generation at C = 16, P below, at and above C
    run_good(make_desc(1, 16, 5, 3, 2, 2, 64, 100), random_heads(3, 100));
    run_good(make_desc(1, 16, 16, 4, 1, 1, 32, 64), random_heads(4, 64));
    run_good(make_desc(1, 16, 21, 6, 1, 4, 48, 200), random_heads(6, 200));
    heads = random_heads(5, 64);
    heads[3] = EOS_TOKEN;
    run_good(make_desc(1, 16, 30, 5, 1, 1, 16, 64), heads);
    run_good(make_desc(1, 2, 3, 20, 1, 1, 16, 64), random_heads(20, 64));

    // Descriptor checks
    base_desc = make_desc(0, 16, 5, 3, 1, 1, 16, 64);
    begin
      desc_t b;
      b = base_desc;
      b.mode = 5;
      run_bad(b, "mode 5");
      b = base_desc;
      b.mode = 255;
      run_bad(b, "mode 255");
      b = base_desc;
      b.mode = 130;
      run_bad(b, "mode 130");
      b = base_desc;
      b.layers = 0;
      run_bad(b, "L 0");
      b = base_desc;
      b.layers = 13;
      run_bad(b, "L 13");
      b = base_desc;
      b.heads = 0;
      run_bad(b, "H 0");
      b = base_desc;
      b.heads = 17;
      run_bad(b, "H 17");
      b = base_desc;
      b.heads = H_CAP + 1;
      run_bad(b, "H above capacity");
      b = base_desc;
      b.ffn = 0;
      run_bad(b, "F 0");
      b = base_desc;
      b.ffn = 8;
      run_bad(b, "F 8");
      b = base_desc;
      b.ffn = 24;
      run_bad(b, "F not a multiple of 16");
      b = base_desc;
      b.ffn = 1392;
      run_bad(b, "F 1392");
      b = base_desc;
      b.ffn = F_CAP + 16;
      run_bad(b, "F above capacity");
      b = base_desc;
      b.vocab = 60;
      run_bad(b, "V 60");
      b = base_desc;
      b.vocab = 66;
      run_bad(b, "V not a multiple of 4");
      b = base_desc;
      b.vocab = 8196;
      run_bad(b, "V 8196");
      b = base_desc;
      b.window = 0;
      b.p_rope = 16;
      run_bad(b, "C 0");
      b = base_desc;
      b.window = 3;
      b.p_rope = 16;
      run_bad(b, "C odd");
      b = base_desc;
      b.window = 258;
      b.p_rope = 258;
      run_bad(b, "C 258");
      b = base_desc;
      b.window = C_CAP + 2;
      b.p_rope = C_CAP + 2;
      run_bad(b, "C above capacity");
      b = base_desc;
      b.p_rope = 14;
      run_bad(b, "P_ROPE below C");
      b = base_desc;
      b.p_rope = 258;
      run_bad(b, "P_ROPE 258");
      b = base_desc;
      b.p_rope = P_ROPE_CAP + 1;
      run_bad(b, "P_ROPE above capacity");
      b = base_desc;
      b.prompt = 0;
      run_bad(b, "P 0");
      b = base_desc;
      b.count = 0;
      run_bad(b, "N 0");
      b = base_desc;
      b.prompt = 65535;
      b.count = 1;
      run_bad(b, "P + N 65536");
      b = base_desc;
      b.prompt = 1000;
      b.count = 65000;
      run_bad(b, "P + N wraps");
      b = base_desc;
      b.mode = 2;
      b.prompt = 1;
      run_bad(b, "scoring P 1");
      b = base_desc;
      b.mode = 2;
      b.prompt = 0;
      run_bad(b, "scoring P 0");
      b = base_desc;
      b.image += 4;
      run_bad(b, "IMAGE alignment");
      b = base_desc;
      b.tokens += 8;
      run_bad(b, "TOKENS alignment");
      b = base_desc;
      b.logits += 2;
      run_bad(b, "LOGITS alignment");
      b = base_desc;
      b.kv += 1;
      run_bad(b, "KV alignment");
      b = base_desc;
      b.random += 12;
      run_bad(b, "RAND alignment");
    end
    $display("descriptor checks done");

    // Boundaries that pass: scoring ignores N, P_ROPE above C
    d = make_desc(2, 4, 3, 65535, 1, 1, 16, 64);
    d.p_rope = 100;
    run_good(d, random_heads(2, 64));

    // Bad token inside the window of a generation job
    d = make_desc(0, 16, 21, 3, 1, 1, 16, 64);
    slot = tail[0];
    write_tokens(d, tokens);
    put_token(d.tokens + 2 * 3, 64);
    put_token(d.tokens + 2 * 9, 70);
    head_list = random_heads(3, 64);
    want_job(d, tokens);
    post(d);
    wait_done(done, 100_000);
    expect_status(slot, done, CODE_BAD_TOKEN, 9, 1'b0, 0, 0, 1'b1);
    expect_ops(1'b0);
    if (seen_main.size() != 1) $fatal(1, "operations after a bad token");
    $display("bad token in a generation window");

    // Bad token that first shows in the second scoring window
    d = make_desc(2, 16, 30, 0, 1, 1, 16, 64);
    slot = tail[0];
    write_tokens(d, tokens);
    put_token(d.tokens + 2 * 20, 16'hffff);
    head_list = random_heads(30, 64);
    want_job(d, tokens);
    post(d);
    wait_done(done, 200_000);
    expect_status(slot, done, CODE_BAD_TOKEN, 20, 1'b0, 0, 16, 1'b1);
    expect_ops(1'b0);
    $display("bad token in a later scoring window");

    // Loader fault in the middle of the second step
    d = make_desc(0, 16, 6, 4, 2, 1, 16, 64);
    slot = tail[0];
    write_tokens(d, tokens);
    head_list = random_heads(4, 64);
    want_job(d, tokens);
    wld_fault_at = wld_accepted + 40;
    post(d);
    wait_done(done, 200_000);
    expect_status(slot, done, CODE_BAD_TRIT, 32'h0305_0011, 1'b0, leading_ok(token_items[0]), 0,
                  1'b1);
    expect_ops(1'b0);
    if (leading_ok(token_items[0]) == 0 || leading_ok(token_items[0]) >= 4 || flushes != 1)
      $fatal(
          1, "loader fault: %0d tokens written, %0d flushes", leading_ok(token_items[0]), flushes
      );
    expect_tokens(d, leading_ok(token_items[0]));
    wld_fault_at = -1;
    $display("loader fault after %0d tokens", leading_ok(token_items[0]));

    // Norm unit fault, then a clean job
    d = make_desc(2, 16, 20, 0, 1, 1, 16, 64);
    slot = tail[0];
    write_tokens(d, tokens);
    want_job(d, tokens);
    nrm_fault_at = nrm_accepted + 3;
    post(d);
    wait_done(done, 200_000);
    expect_status(slot, done, CODE_AXI_DECERR, 32'h7770, 1'b0, 0, 0, 1'b1);
    expect_ops(1'b0);
    nrm_fault_at = -1;
    run_good(make_desc(0, 16, 7, 2, 1, 1, 16, 64), random_heads(2, 64));

    // Read error on the window tokens
    d = make_desc(0, 16, 40, 2, 1, 1, 16, 64);
    slot = tail[0];
    write_tokens(d, tokens);
    head_list = random_heads(2, 64);
    want_job(d, tokens);
    rd_err_lo   = d.tokens + 2 * 30;
    rd_err_hi   = d.tokens + 2 * 31;
    rd_err_code = CODE_AXI_SLVERR;
    post(d);
    wait_done(done, 100_000);
    expect_status(slot, done, CODE_AXI_SLVERR, (d.tokens + 60) & ~32'hf, 1'b0, 0, 0, 1'b1);
    expect_ops(1'b0);
    rd_err_lo = 0;
    rd_err_hi = 0;
    $display("read error on the window tokens");

    // Write error on the second generated token
    d = make_desc(0, 16, 7, 3, 1, 1, 16, 64);
    slot = tail[0];
    write_tokens(d, tokens);
    head_list = random_heads(3, 64);
    want_job(d, tokens);
    wr_err_lo   = d.tokens + 16;
    wr_err_hi   = d.tokens + 17;
    wr_err_code = CODE_AXI_DECERR;
    post(d);
    wait_done(done, 100_000);
    expect_status(slot, done, CODE_AXI_DECERR, d.tokens + 16, 1'b0, 1, 0, 1'b1);
    expect_ops(1'b0);
    wr_err_lo = 0;
    wr_err_hi = 0;
    $display("write error on a token");

    // Read error on the random word of the second sampled step
    d = make_desc(1, 16, 9, 3, 1, 1, 16, 64);
    slot = tail[0];
    write_tokens(d, tokens);
    head_list = random_heads(3, 64);
    want_job(d, tokens);
    rd_err_lo   = d.random + 4;
    rd_err_hi   = d.random + 8;
    rd_err_code = CODE_AXI_SLVERR;
    post(d);
    wait_done(done, 100_000);
    expect_status(slot, done, CODE_AXI_SLVERR, d.random, 1'b0, 1, 0, 1'b1);
    expect_ops(1'b0);
    expect_rand_reads(d, 2);
    rd_err_lo = 0;
    rd_err_hi = 0;
    $display("read error on a random word");

    // Descriptor read error, then the ring goes on
    d = make_desc(0, 16, 4, 1, 1, 1, 16, 64);
    slot = tail[0];
    rd_err_lo = RING_BASE + 64 * slot + 20;
    rd_err_hi = RING_BASE + 64 * slot + 24;
    rd_err_code = CODE_AXI_DECERR;
    want_main.delete();
    post(d);
    wait_done(done, 10_000);
    expect_status(slot, done, CODE_AXI_DECERR, RING_BASE + 64 * slot, 1'b1, 0, 0, 1'b1);
    if (seen_main.size() != 0 || wr_reqs != 1) $fatal(1, "traffic after a descriptor error");
    rd_err_lo = 0;
    rd_err_hi = 0;
    run_good(make_desc(0, 16, 3, 1, 1, 1, 16, 64), random_heads(1, 64));
    $display("descriptor read error");

    // SLVERR on the second descriptor beat with the last beat held back,
    // which the ring must drop
    d = make_desc(0, 16, 4, 1, 1, 1, 16, 64);
    slot = tail[0];
    rd_err_lo = RING_BASE + 64 * slot + 16;
    rd_err_hi = RING_BASE + 64 * slot + 32;
    rd_err_code = CODE_AXI_SLVERR;
    rd_beat_gap = 8;
    want_main.delete();
    post(d);
    wait_done(done, 10_000);
    expect_status(slot, done, CODE_AXI_SLVERR, RING_BASE + 64 * slot, 1'b1, 0, 0, 1'b1);
    if (seen_main.size() != 0 || wr_reqs != 1) $fatal(1, "traffic after a descriptor error");
    rd_err_lo   = 0;
    rd_err_hi   = 0;
    rd_beat_gap = 0;
    run_good(make_desc(0, 16, 3, 1, 1, 1, 16, 64), random_heads(1, 64));
    $display("descriptor read error with held beats");

    // Status write error: the job's own code with the ring error flag
    d = make_desc(0, 16, 4, 1, 1, 1, 16, 64);
    slot = tail[0];
    write_tokens(d, tokens);
    head_list = random_heads(1, 64);
    want_job(d, tokens);
    wr_err_lo = RING_BASE + 64 * slot + 48;
    wr_err_hi = RING_BASE + 64 * slot + 64;
    post(d);
    wait_done(done, 100_000);
    expect_status(slot, done, CODE_OK, 0, 1'b1, 1, 0, 1'b0);
    expect_ops(1'b1);
    wr_err_lo = 0;
    wr_err_hi = 0;
    $display("status write error");

    // Write error on the second burst of logits row 5. B is slow, so later
    // rows are issued and answered OKAY before the error arrives, and none of
    // them may count.
    d = make_desc(2, 16, 40, 0, 1, 2, 32, 128);
    slot = tail[0];
    write_tokens(d, tokens);
    head_list = random_heads(40, 128);
    want_job(d, tokens);
    b_lat_min   = 120;
    b_lat_max   = 160;
    wr_err_lo   = d.logits + 4 * 5 * 128 + 256;
    wr_err_hi   = wr_err_lo + 16;
    wr_err_code = CODE_AXI_SLVERR;
    post(d);
    wait_done(done, 200_000);
    expect_status(slot, done, CODE_AXI_SLVERR, wr_err_lo, 1'b0, 0, 5, 1'b1);
    expect_ops(1'b0);
    if (row_items[0][5] != ITEM_FAILED || count_items(row_items[0], ITEM_OK) <= 5)
      $fatal(1, "row write error: no later row was answered OKAY");
    $display("write error on logits row 5, %0d later rows answered OKAY", count_items(
             row_items[0], ITEM_OK) - 5);
    wr_err_lo = 0;
    wr_err_hi = 0;
    b_lat_min = 3;
    b_lat_max = MAX_LATENCY;

    // Token write queued behind a stalled AW when an abort comes. The flush
    // drops it, or issues it once AW moves again, and it counts only then.
    for (int keep = 0; keep < 2; keep++) begin
      d = make_desc(0, 16, 6, 4, 1, 1, 16, 64);
      slot = tail[0];
      write_tokens(d, tokens);
      head_list = random_heads(4, 64);
      want_job(d, tokens);
      flush_keeps_queued = 1'(keep);
      post(d);
      waited = 0;
      while (token_items[0].size() != 1 || token_items[0][0] != ITEM_OK) begin
        @(negedge clk);
        if (++waited > 100_000) $fatal(1, "first token never answered");
      end
      aw_stall = 1'b1;
      while (token_items[0].size() < 2) begin
        @(negedge clk);
        if (++waited > 200_000) $fatal(1, "second token never queued");
      end
      tick(20);
      abort_job(abort_cycle);
      tick(40);
      @(negedge clk);
      aw_stall = 1'b0;
      wait_done(done, ABORT_LIMIT);
      expect_status(slot, done, CODE_ABORTED, 0, 1'b0, 1 + keep, 0, 1'b1);
      if (token_items[0][1] != (keep ? ITEM_OK : ITEM_DROPPED))
        $fatal(1, "queued token is %s", token_items[0][1].name());
      expect_tokens(d, 1 + keep);
      expect_ops(1'b0);
      @(negedge clk);
      ring_enable[0] = 1'b1;
      $display("token queued behind a stalled AW at an abort, %0s", keep ? "issued" : "dropped");
    end
    flush_keeps_queued = 1'b0;

    // With a long B delay the abort comes while the row and the token of
    // step 1 wait for their responses, which then arrive OKAY and count
    d = make_desc(0, 16, 6, 4, 1, 1, 16, 64);
    slot = tail[0];
    write_tokens(d, tokens);
    head_list = random_heads(4, 64);
    want_job(d, tokens);
    b_lat_min = 200;
    b_lat_max = 240;
    post(d);
    waited = 0;
    while (token_items[0].size() != 2 || queued.size() != 0) begin
      @(negedge clk);
      if (++waited > 200_000) $fatal(1, "second token never issued");
    end
    if (issued.size() < 2) $fatal(1, "only %0d writes in flight at the abort", issued.size());
    abort_job(abort_cycle);
    wait_done(done, ABORT_LIMIT);
    expect_status(slot, done, CODE_ABORTED, 0, 1'b0, 2, 0, 1'b1);
    expect_tokens(d, 2);
    expect_ops(1'b0);
    @(negedge clk);
    ring_enable[0] = 1'b1;
    $display("abort with a token write in flight");

    // Scoring with a long B delay. Several rows wait for B and a stalled AW
    // holds the next ones at the abort. The rows in flight count, and the
    // held ones are dropped.
    d = make_desc(2, 16, 40, 0, 1, 2, 32, 128);
    slot = tail[0];
    write_tokens(d, tokens);
    head_list = random_heads(40, 128);
    want_job(d, tokens);
    b_lat_min = 150;
    b_lat_max = 200;
    post(d);
    waited = 0;
    while (row_items[0].size() < 6) begin
      @(negedge clk);
      if (++waited > 200_000) $fatal(1, "rows never written");
    end
    aw_stall = 1'b1;
    while (row_items[0].size() < 8) begin
      @(negedge clk);
      if (++waited > 200_000) $fatal(1, "rows never queued");
    end
    rows_held = 0;
    rows_in_flight = 0;
    foreach (row_items[0][r]) begin
      bit held;
      bit flying;
      held   = 1'b0;
      flying = 1'b0;
      foreach (queued[i]) if (queued[i].kind == KIND_ROW && queued[i].item == r) held = 1'b1;
      foreach (issued[i]) if (issued[i].kind == KIND_ROW && issued[i].item == r) flying = 1'b1;
      rows_held += int'(held);
      rows_in_flight += int'(flying && !held);
    end
    if (rows_held < 2 || rows_in_flight < 3)
      $fatal(1, "%0d rows held and %0d in flight at the abort", rows_held, rows_in_flight);
    abort_job(abort_cycle);
    tick(40);
    @(negedge clk);
    aw_stall = 1'b0;
    wait_done(done, ABORT_LIMIT);
    expect_status(slot, done, CODE_ABORTED, 0, 1'b0, 0, row_items[0].size() - rows_held, 1'b1);
    expect_ops(1'b0);
    @(negedge clk);
    ring_enable[0] = 1'b1;
    b_lat_min = 3;
    b_lat_max = MAX_LATENCY;
    $display("abort with %0d rows in flight and %0d held", rows_in_flight, rows_held);

    // Abort while idle does nothing
    @(negedge clk);
    ring_abort[0] = 1'b1;
    @(negedge clk);
    ring_abort[0] = 1'b0;
    tick(50);
    if (completions_pending(0) != 0 || ring_busy[0])
      $fatal(1, "abort while idle started something");

    // Abort in the middle of jobs, under traffic
    for (int trial = 0; trial < 12; trial++) begin
      d = make_desc(trial % 3, 32, 100, 20, 2, 2, 64, 128);
      slot = tail[0];
      write_tokens(d, tokens);
      head_list = random_heads(100, 128);
      want_job(d, tokens);
      post(d);
      tick(200 + $urandom_range(6000, 0));
      if (completions_pending(0) != 0) $fatal(1, "job ended before the abort");
      abort_job(abort_cycle);
      wait_done(done, ABORT_LIMIT);
      if (done.cycle - abort_cycle > ABORT_LIMIT) $fatal(1, "abort took too long");
      expect_status(slot, done, CODE_ABORTED, 0, 1'b0, (d.mode != 2) ? leading_ok(token_items[0]
                    ) : 0, (d.mode == 2) ? leading_ok(row_items[0]) : 0, 1'b1);
      expect_ops(1'b0);
      if (!dma_ctl.rd_idle || !dma_ctl.wr_idle) $fatal(1, "bus busy after an abort");
      $display("abort after %0d ops, idle in %0d cycles", seen_main.size(),
               done.cycle - abort_cycle);
      @(negedge clk);
      ring_enable[0] = 1'b1;
    end
    run_good(make_desc(0, 16, 5, 2, 1, 1, 16, 64), random_heads(2, 64));

    // Abort while the descriptor is fetched
    d = make_desc(0, 16, 5, 2, 1, 1, 16, 64);
    slot = tail[0];
    want_main.delete();
    post(d);
    while (!ring_busy[0]) @(negedge clk);
    ring_abort[0] = 1'b1;
    @(negedge clk);
    ring_abort[0] = 1'b0;
    wait_done(done, ABORT_LIMIT);
    expect_status(slot, done, CODE_ABORTED, 0, 1'b0, 0, 0, 1'b1);

    // An abort this early may come before the descriptor read request is
    // taken, and then there is no read at all
    if (seen_main.size() != 0 || rd_reqs > 1 || wr_reqs != 1)
      $fatal(1, "traffic after an abort during the descriptor fetch");
    $display("abort during the descriptor fetch");

    // Abort with the descriptor read taken and its beats held back
    d = make_desc(0, 16, 5, 2, 1, 1, 16, 64);
    slot = tail[0];
    rd_beat_gap = 8;
    want_main.delete();
    post(d);
    while (rd_reqs == 0) @(negedge clk);
    tick(2);
    ring_abort[0] = 1'b1;
    @(negedge clk);
    ring_abort[0] = 1'b0;
    wait_done(done, ABORT_LIMIT);
    expect_status(slot, done, CODE_ABORTED, 0, 1'b0, 0, 0, 1'b1);
    if (seen_main.size() != 0 || rd_reqs != 1 || wr_reqs != 1)
      $fatal(1, "traffic after an abort with the descriptor read outstanding");
    rd_beat_gap = 0;
    run_good(make_desc(0, 16, 5, 2, 1, 1, 16, 64), random_heads(2, 64));
    $display("abort with the descriptor read outstanding");

    // K/V cache at C = 16: P below C, P = C - 1 and P above C, each long
    // enough to slide, then sampled, two layers, T = 1 and fills of more
    // than one block
    d = make_desc(0, 16, 5, 14, 1, 1, 16, 64);
    d.kv_en = 1;
    run_kv(d, 11);
    d = make_desc(0, 16, 15, 4, 2, 1, 16, 64);
    d.kv_en = 1;
    run_kv(d, 1);
    d = make_desc(0, 16, 21, 3, 1, 2, 32, 64);
    d.kv_en = 1;
    run_kv(d, 0);
    d = make_desc(1, 16, 6, 13, 2, 1, 16, 64);
    d.kv_en = 1;
    run_kv(d, 10);
    d = make_desc(0, 16, 1, 3, 1, 1, 16, 64);
    d.kv_en = 1;
    run_kv(d, 2);
    d = make_desc(0, 128, 100, 3, 1, 1, 16, 64);
    d.kv_en = 1;
    run_kv(d, 2);

    // Greedy generation with the cache, ended by EOS in a decode step
    d = make_desc(0, 16, 3, 8, 1, 1, 16, 64);
    d.kv_en = 1;
    heads = random_heads(8, 64);
    heads[4] = EOS_TOKEN;
    run_good(d, heads);
    if (want_decodes != 4) $fatal(1, "%0d decode steps before EOS, want 4", want_decodes);

    // Ring 1 alone, with ring 0 enabled and empty
    @(negedge clk);
    ring_enable[1] = 1'b1;
    run_good(make_desc(0, 16, 5, 3, 2, 2, 64, 100, 1), random_heads(3, 100), 1);
    run_good(make_desc(1, 16, 21, 4, 1, 4, 48, 200, 1), random_heads(4, 200), 1);
    run_good(make_desc(2, 16, 30, 0, 1, 2, 32, 128, 1), random_heads(30, 128), 1);
    d = make_desc(0, 16, 5, 4, 1, 1, 16, 64, 1);
    d.kv_en = 1;
    run_good(d, random_heads(4, 64), 1);
    if (want_decodes != 3) $fatal(1, "%0d decode steps on ring 1, want 3", want_decodes);
    d = make_desc(0, 16, 5, 3, 1, 1, 16, 64, 1);
    d.ffn = 24;
    run_bad(d, "ring 1 F not a multiple of 16", 1);
    $display("ring 1 alone");

    // A bad descriptor and a failed descriptor read on ring 1 while ring 0
    // runs. Neither reaches ring 0, whose operations stay exactly its own.
    d = make_desc(0, 32, 40, 6, 2, 2, 64, 128);
    slot = tail[0];
    write_tokens(d, tokens);
    head_list = random_heads(6, 128);
    want_job(d, tokens);
    post(d);
    waited = 0;
    while (seen_main.size() < 20) begin
      @(negedge clk);
      if (++waited > 100_000) $fatal(1, "ring 0 job never started");
    end
    begin
      desc_t bad;
      completion_t done1;
      int slot1;
      int reads1;
      int writes1;
      reads1  = ring_reads[1];
      writes1 = ring_writes[1];
      head_list.delete();
      bad = make_desc(0, 16, 5, 3, 1, 1, 16, 64, 1);
      bad.layers = 13;
      slot1 = tail[1];
      post(bad, 1, 1'b0);
      wait_done(done1, 20_000, 1);
      if (completions_pending(0) != 0 || !ring_busy[0])
        $fatal(1, "ring 0 ended before the bad descriptor of ring 1");
      expect_status(slot1, done1, CODE_BAD_DESCRIPTOR, 0, 1'b0, 0, 0, 1'b1, 1);
      bad = make_desc(0, 16, 5, 3, 1, 1, 16, 64, 1);
      slot1 = tail[1];
      rd_err_lo = RING1_BASE + 64 * slot1 + 36;
      rd_err_hi = RING1_BASE + 64 * slot1 + 40;
      rd_err_code = CODE_AXI_DECERR;
      post(bad, 1, 1'b0);
      wait_done(done1, 20_000, 1);
      if (completions_pending(0) != 0 || !ring_busy[0])
        $fatal(1, "ring 0 ended before the failed descriptor read of ring 1");
      expect_status(slot1, done1, CODE_AXI_DECERR, RING1_BASE + 64 * slot1, 1'b1, 0, 0, 1'b1, 1);
      rd_err_lo = 0;
      rd_err_hi = 0;
      if (ring_reads[1] - reads1 != 2 || ring_writes[1] - writes1 != 2)
        $fatal(
            1,
            "ring 1: %0d descriptor reads and %0d status writes, want 2 and 2",
            ring_reads[1] - reads1,
            ring_writes[1] - writes1
        );
    end
    wait_done(done, 2_000_000);
    expect_status(slot, done, CODE_OK, 0, 1'b0, want_generated, want_scored, 1'b1);
    expect_ops(1'b1);
    foreach (seen_session[i]) begin
      if (seen_session[i] != 0) $fatal(1, "operation %0d issued for ring 1", i);
    end
    expect_tokens(d, want_generated);
    if (flushes != 0) $fatal(1, "%0d flushes while ring 1 failed beside ring 0", flushes);
    $display("bad descriptor and failed descriptor read on ring 1 while ring 0 runs");

    // Doorbells of both rings in one cycle while idle. Both jobs use the same
    // image and shape, so the tables stay on chip across the switches.
    plan_job(0, make_desc(0, 16, 5, 3, 1, 1, 16, 64), random_heads(3, 64));
    plan_job(1, make_desc(0, 16, 9, 5, 1, 1, 16, 64, 1), random_heads(5, 64));
    post_both();
    wait_done(done, 2_000_000, 0);
    expect_plan(0, done, CODE_OK, plan_generated[0], plan_scored[0]);
    wait_done(done, 2_000_000, 1);
    expect_plan(1, done, CODE_OK, plan_generated[1], plan_scored[1]);
    merge_turns(1'b0, -1);
    expect_merged();
    if (flushes != 0) $fatal(1, "%0d flushes between two good jobs", flushes);
    $display("both rings, same tables: %0d ops in %0d turns, %0d switches so far",
             seen_main.size(), turns_seen(), bus_switches);

    // Sampled generation beside scoring of another model, so every resumed
    // turn loads its tables again
    begin
      desc_t second;
      second = make_desc(2, 16, 30, 0, 1, 1, 16, 64, 1);
      second.image = 32'h0200_0000;
      plan_job(0, make_desc(1, 16, 6, 3, 2, 2, 64, 100), random_heads(3, 100));
      plan_job(1, second, random_heads(30, 64));
    end
    post_both();
    wait_done(done, 2_000_000, 0);
    expect_plan(0, done, CODE_OK, plan_generated[0], plan_scored[0]);
    wait_done(done, 2_000_000, 1);
    expect_plan(1, done, CODE_OK, plan_generated[1], plan_scored[1]);
    merge_turns(1'b1, -1);
    expect_merged();
    if (flushes != 0) $fatal(1, "%0d flushes between two good jobs", flushes);
    $display("both rings, other tables: %0d ops in %0d turns, %0d switches so far",
             seen_main.size(), turns_seen(), bus_switches);

    // ABORT of ring 1 while it is parked after its first step. It ends at
    // once with the token of that step, and ring 0 runs on as if alone.
    begin
      desc_t second;
      second = make_desc(1, 16, 8, 4, 1, 2, 32, 64, 1);
      second.image = 32'h0200_0000;
      plan_job(0, make_desc(0, 16, 5, 4, 1, 1, 16, 64), random_heads(4, 64));
      plan_job(1, second, random_heads(4, 64));
    end
    post_both();
    waited = 0;
    while (turns_seen() < 3) begin
      @(negedge clk);
      if (++waited > 200_000) $fatal(1, "ring 0 never got its second turn");
    end
    tick(20);
    if (completions_pending(0) != 0 || completions_pending(1) != 0)
      $fatal(1, "a job ended before the abort of the parked one");
    abort_job(abort_cycle, 1);
    wait_done(done, ABORT_LIMIT, 1);
    if (done.cycle - abort_cycle > ABORT_LIMIT) $fatal(1, "abort of the parked job took too long");
    expect_plan(1, done, CODE_ABORTED, 1, 0);
    wait_done(done, 2_000_000, 0);
    expect_plan(0, done, CODE_OK, plan_generated[0], plan_scored[0]);
    merge_turns(1'b1, 1);
    expect_merged();
    if (flushes != 0) $fatal(1, "%0d flushes for the abort of a parked job", flushes);
    @(negedge clk);
    ring_enable[1] = 1'b1;
    $display("abort of the parked ring 1 job, done in %0d cycles", done.cycle - abort_cycle);

    // Ring 1 switches by layer, so its turns also end before layer 1 and
    // before the final norm. Its live rows are saved there and restored when
    // it resumes: the whole window of a prefill, the last row of a cached
    // decode. The second run clears LAYER_SWITCH in the first busy cycle and
    // the third sets it there. Both writes come after the cycle the slot was
    // taken in, so neither changes how the job switches.
    for (int late = 0; late < 3; late++) begin
      begin
        desc_t second;
        second = make_desc(0, 16, 5, 3, 2, 1, 16, 64, 1);
        second.kv_en = 1;
        second.save = 32'h0098_0008;
        plan_job(0, make_desc(0, 16, 4, 4, 1, 1, 16, 64), random_heads(4, 64));
        plan_job(1, second, random_heads(3, 64));
      end
      @(negedge clk);
      ring_layer_switch[1] = (late != 2);
      post_both();
      if (late != 0) begin
        waited = 0;
        while (!ring_busy[1]) begin
          @(negedge clk);
          if (++waited > 1000) $fatal(1, "ring 1 never took its slot");
        end
        ring_layer_switch[1] = (late == 2);
      end
      wait_done(done, 2_000_000, 0);
      expect_plan(0, done, CODE_OK, plan_generated[0], plan_scored[0]);
      wait_done(done, 2_000_000, 1);
      expect_plan(1, done, CODE_OK, plan_generated[1], plan_scored[1]);
      merge_turns(1'b1, -1);
      expect_merged();
      if (flushes != 0) $fatal(1, "%0d flushes between two good jobs", flushes);
      @(negedge clk);
      ring_layer_switch[1] = 1'b0;
      if (late == 0) what = "switching by layer";
      else if (late == 1) what = "switching by layer, cleared after the take";
      else what = "set after the take";
      $display("ring 1 %s: %0d ops in %0d turns", what, seen_main.size(), turns_seen());
    end


    // Batched jobs. Sequence 0 stops first and sequence 1 runs on alone.
    run_batched_good(make_batched(3, 16, 5, 3, 9, 5, 2, 2, 64, 100), random_heads(3, 100),
                     random_heads(5, 100));

    // Both prompts longer than C with odd window starts, sequence 1 stops
    // first
    run_batched_good(make_batched(3, 16, 21, 4, 19, 2, 1, 1, 16, 64), random_heads(4, 64),
                     random_heads(2, 64));

    // EOS of sequence 1 in its first step, then EOS of sequence 0
    heads = random_heads(5, 64);
    heads[2] = EOS_TOKEN;
    heads1 = random_heads(4, 64);
    heads1[0] = EOS_TOKEN;
    run_batched_good(make_batched(3, 16, 5, 5, 7, 4, 1, 1, 16, 64), heads, heads1);

    // Both sequences stop in the same step
    run_batched_good(make_batched(3, 16, 5, 3, 8, 3, 1, 2, 32, 128), random_heads(3, 128),
                     random_heads(3, 128));

    // Sampled, one random word per live sequence and step
    run_batched_good(make_batched(4, 16, 6, 4, 11, 6, 1, 2, 32, 128), random_heads(4, 128),
                     random_heads(6, 128));

    // C = 2 and T = 1
    run_batched_good(make_batched(3, 2, 1, 4, 1, 3, 1, 1, 16, 64), random_heads(4, 64),
                     random_heads(3, 64));

    // C at half the capacity: blocks of two ranges in every phase, both
    // sequences spilling in the prefill, then both decoding after fills, then
    // sequence 1 alone
    d = make_batched(3, C_CAP / 2, 50, 2, 60, 3, 1, 1, 16, 64);
    d.kv_en = 1;
    run_batched_good(d, random_heads(2, 64), random_heads(3, 64));
    if (want_decodes != 3) $fatal(1, "%0d decode rows in the batched job, want 3", want_decodes);

    // Cached decodes of sequence 0 beside prefills of sequence 1 whose window
    // has slid, sampled, two layers
    d = make_batched(4, 16, 3, 15, 14, 6, 2, 1, 16, 64);
    d.kv_en = 1;
    run_batched_good(d, random_heads(15, 64), random_heads(6, 64));

    // Identical prompts in both sequences
    same_prompts = 1'b1;
    run_batched_good(make_batched(3, 16, 6, 3, 6, 3, 1, 1, 16, 64), random_heads(3, 64),
                     random_heads(3, 64));
    same_prompts = 1'b0;

    // Batched descriptor checks. The sequence block is read whenever SEQ1 is
    // aligned, before the checks are decided.
    begin
      desc_t b;
      base_desc = make_batched(3, 16, 5, 3, 6, 2, 1, 1, 16, 64);
      b = base_desc;
      b.window = C_CAP / 2 + 2;
      b.p_rope = C_CAP / 2 + 2;
      run_bad(b, "batched C above half the capacity", 0, 2);
      b = base_desc;
      b.prompt1 = 0;
      run_bad(b, "sequence 1 P 0", 0, 2);
      b = base_desc;
      b.count1 = 0;
      run_bad(b, "sequence 1 N 0", 0, 2);
      b = base_desc;
      b.prompt1 = 65535;
      b.count1 = 1;
      run_bad(b, "sequence 1 P + N 65536", 0, 2);
      b = base_desc;
      b.mode = 4;
      b.seq1 += 8;
      run_bad(b, "SEQ1 alignment", 0, 1);
      b = base_desc;
      b.tokens1 += 8;
      run_bad(b, "sequence 1 TOKENS alignment", 0, 2);
      b = base_desc;
      b.logits1 += 4;
      run_bad(b, "sequence 1 LOGITS alignment", 0, 2);
      b = base_desc;
      b.kv1 += 2;
      run_bad(b, "sequence 1 KV alignment", 0, 2);
      b = base_desc;
      b.random1 += 12;
      run_bad(b, "sequence 1 RAND alignment", 0, 2);
      b = base_desc;
      b.prompt = 0;
      run_bad(b, "batched sequence 0 P 0", 0, 2);
    end
    d = make_batched(4, 16, 65534, 1, 65534, 1, 1, 1, 16, 64);
    d.window = 4;
    d.p_rope = 4;
    run_batched_good(d, random_heads(1, 64), random_heads(1, 64));
    $display("batched descriptor checks done");

    // Failed sequence block read: a fetch error with the slot address, and
    // no job traffic
    d = make_batched(3, 16, 5, 3, 6, 2, 1, 1, 16, 64);
    slot = tail[0];
    rd_err_lo = d.seq1 + 16;
    rd_err_hi = d.seq1 + 20;
    rd_err_code = CODE_AXI_DECERR;
    want_main.delete();
    post(d);
    wait_done(done, 10_000);
    expect_batched_status(slot, done, CODE_AXI_DECERR, 0, RING_BASE + 64 * slot, 1'b1, 0, 0);
    if (seen_main.size() != 0 || rd_reqs != 2 || wr_reqs != 1 || block_reads[0] != 1)
      $fatal(1, "traffic after a failed sequence block read");
    rd_err_lo = 0;
    rd_err_hi = 0;
    $display("failed sequence block read");

    // Bad tokens in sequence 1's window: the lowest index of that sequence,
    // source 2
    d = make_batched(3, 16, 5, 3, 21, 3, 1, 1, 16, 64);
    slot = tail[0];
    write_batched_tokens(d, tokens, tokens1);
    put_token(d.tokens1 + 2 * 12, 70);
    put_token(d.tokens1 + 2 * 9, 64);
    put_token(d.tokens1 + 2 * 3, 99);
    head_list  = random_heads(3, 64);
    head_list1 = random_heads(3, 64);
    want_batched_job(d, tokens, tokens1);
    post(d);
    wait_done(done, 100_000);
    expect_batched_status(slot, done, CODE_BAD_TOKEN, 2, 9, 1'b0, 0, 0);
    expect_ops(1'b0);
    if (seen_main.size() != 1) $fatal(1, "operations after a bad token");

    // Bad tokens in both windows: sequence 0's, read first
    d = make_batched(3, 16, 7, 3, 5, 3, 1, 1, 16, 64);
    slot = tail[0];
    write_batched_tokens(d, tokens, tokens1);
    put_token(d.tokens + 2 * 6, 64);
    put_token(d.tokens1 + 2 * 1, 64);
    want_batched_job(d, tokens, tokens1);
    post(d);
    wait_done(done, 100_000);
    expect_batched_status(slot, done, CODE_BAD_TOKEN, 1, 6, 1'b0, 0, 0);
    $display("bad tokens in batched windows");

    // Read error on sequence 1's random word of step 1, after both words of
    // step 0
    d = make_batched(4, 16, 5, 3, 6, 3, 1, 1, 16, 64);
    slot = tail[0];
    write_batched_tokens(d, tokens, tokens1);
    head_list  = random_heads(3, 64);
    head_list1 = random_heads(3, 64);
    want_batched_job(d, tokens, tokens1);
    rd_err_lo   = d.random1 + 4;
    rd_err_hi   = d.random1 + 8;
    rd_err_code = CODE_AXI_SLVERR;
    post(d);
    wait_done(done, 200_000);
    expect_batched_status(slot, done, CODE_AXI_SLVERR, 2, d.random1, 1'b0, 1, 1);
    expect_ops(1'b0);
    expect_batched_rand(d, 2, 2);
    rd_err_lo = 0;
    rd_err_hi = 0;

    // Read error on sequence 0's window
    d = make_batched(3, 16, 40, 3, 6, 3, 1, 1, 16, 64);
    slot = tail[0];
    write_batched_tokens(d, tokens, tokens1);
    want_batched_job(d, tokens, tokens1);
    rd_err_lo = d.tokens + 2 * 30;
    rd_err_hi = d.tokens + 2 * 31;
    post(d);
    wait_done(done, 100_000);
    expect_batched_status(slot, done, CODE_AXI_SLVERR, 1, (d.tokens + 60) & ~32'hf, 1'b0, 0, 0);
    rd_err_lo = 0;
    rd_err_hi = 0;

    // Write error on sequence 1's first token: sequence 0's token of the same
    // step is answered first and counts
    d = make_batched(3, 16, 5, 3, 6, 3, 1, 1, 16, 64);
    slot = tail[0];
    write_batched_tokens(d, tokens, tokens1);
    head_list  = random_heads(3, 64);
    head_list1 = random_heads(3, 64);
    want_batched_job(d, tokens, tokens1);
    wr_err_lo   = d.tokens1 + 2 * 6;
    wr_err_hi   = wr_err_lo + 2;
    wr_err_code = CODE_AXI_DECERR;
    post(d);
    wait_done(done, 100_000);
    expect_batched_status(slot, done, CODE_AXI_DECERR, 2, (d.tokens1 + 12) & ~32'hf, 1'b0, 1, 0);
    expect_ops(1'b0);
    wr_err_lo = 0;
    wr_err_hi = 0;

    // Write error on a logits row of sequence 1 in step 1
    d = make_batched(3, 16, 5, 3, 6, 3, 1, 1, 16, 64);
    slot = tail[0];
    write_batched_tokens(d, tokens, tokens1);
    head_list  = random_heads(3, 64);
    head_list1 = random_heads(3, 64);
    want_batched_job(d, tokens, tokens1);
    wr_err_lo   = d.logits1 + 4 * 64 + 32;
    wr_err_hi   = wr_err_lo + 16;
    wr_err_code = CODE_AXI_SLVERR;
    post(d);
    wait_done(done, 100_000);
    expect_batched_status(slot, done, CODE_AXI_SLVERR, 2, d.logits1 + 4 * 64, 1'b0, leading_ok_seq(
                          0, 0), leading_ok_seq(0, 1));
    if (leading_ok_seq(0, 1) < 1) $fatal(1, "sequence 1's first token not counted");
    expect_ops(1'b0);
    wr_err_lo = 0;
    wr_err_hi = 0;
    $display("bus errors of batched jobs");

    // Loader fault in the second step: shared source
    d = make_batched(3, 16, 6, 4, 8, 4, 2, 1, 16, 64);
    slot = tail[0];
    write_batched_tokens(d, tokens, tokens1);
    head_list  = random_heads(4, 64);
    head_list1 = random_heads(4, 64);
    want_batched_job(d, tokens, tokens1);
    wld_fault_at = wld_accepted + 40;
    post(d);
    wait_done(done, 200_000);
    expect_batched_status(slot, done, CODE_BAD_TRIT, 0, 32'h0305_0011, 1'b0, leading_ok_seq(0, 0),
                          leading_ok_seq(0, 1));
    expect_ops(1'b0);
    if (leading_ok_seq(0, 0) == 0 || leading_ok_seq(0, 1) == 0 || flushes != 1)
      $fatal(
          1,
          "loader fault: %0d and %0d tokens, %0d flushes",
          leading_ok_seq(
              0, 0
          ),
          leading_ok_seq(
              0, 1
          ),
          flushes
      );
    expect_batched_tokens(d, leading_ok_seq(0, 0), leading_ok_seq(0, 1));
    wld_fault_at = -1;
    $display("loader fault in a batched job");

    // Aborts of batched jobs under traffic
    for (int trial = 0; trial < 6; trial++) begin
      d = make_batched(3 + trial % 2, 32, 40, 10, 25, 12, 2, 2, 64, 128);
      d.kv_en = trial / 2 % 2;
      slot = tail[0];
      write_batched_tokens(d, tokens, tokens1);
      head_list  = random_heads(10, 128);
      head_list1 = random_heads(12, 128);
      want_batched_job(d, tokens, tokens1);
      post(d);
      tick(200 + $urandom_range(8000, 0));
      if (completions_pending(0) != 0) $fatal(1, "batched job ended before the abort");
      abort_job(abort_cycle);
      wait_done(done, ABORT_LIMIT);
      if (done.cycle - abort_cycle > ABORT_LIMIT) $fatal(1, "abort took too long");
      expect_batched_status(slot, done, CODE_ABORTED, 0, 0, 1'b0, leading_ok_seq(0, 0),
                            leading_ok_seq(0, 1));
      expect_ops(1'b0);
      if (!dma_ctl.rd_idle || !dma_ctl.wr_idle) $fatal(1, "bus busy after an abort");
      $display("batched abort after %0d ops, idle in %0d cycles", seen_main.size(),
               done.cycle - abort_cycle);
      @(negedge clk);
      ring_enable[0] = 1'b1;
    end
    run_batched_good(make_batched(3, 16, 5, 2, 4, 2, 1, 1, 16, 64), random_heads(2, 64),
                     random_heads(2, 64));

    // A batched job on ring 1 that switches by layer, beside a job of ring 0:
    // its layer boundaries save and restore the live rows of both sequences
    @(negedge clk);
    ring_enable[1] = 1'b1;
    begin
      desc_t second;
      second = make_batched(4, 16, 5, 3, 7, 2, 2, 1, 16, 64, 1);
      second.kv_en = 1;
      second.save = 32'h0098_0008;
      plan_job(0, make_desc(0, 16, 4, 4, 1, 1, 16, 64), random_heads(4, 64));
      plan_batched(1, second, random_heads(3, 64), random_heads(2, 64));
    end
    @(negedge clk);
    ring_layer_switch[1] = 1'b1;
    post_both();
    wait_done(done, 4_000_000, 0);
    expect_plan(0, done, CODE_OK, plan_generated[0], plan_scored[0]);
    wait_done(done, 4_000_000, 1);
    expect_batched_plan(1, done);
    merge_turns(1'b1, -1);
    expect_merged();
    if (flushes != 0) $fatal(1, "%0d flushes between two good jobs", flushes);
    @(negedge clk);
    ring_layer_switch[1] = 1'b0;
    $display("batched ring 1 switching by layer: %0d ops in %0d turns", seen_main.size(),
             turns_seen());

    // The same with sequence 0 stopping after its first step, so the later
    // layer boundaries save sequence 1's rows alone
    begin
      desc_t second;
      second = make_batched(3, 16, 5, 1, 7, 3, 2, 1, 16, 64, 1);
      second.kv_en = 1;
      second.save = 32'h0098_0008;
      plan_job(0, make_desc(1, 16, 6, 3, 1, 1, 16, 64), random_heads(3, 64));
      plan_batched(1, second, random_heads(1, 64), random_heads(3, 64));
    end
    @(negedge clk);
    ring_layer_switch[1] = 1'b1;
    post_both();
    wait_done(done, 4_000_000, 0);
    expect_plan(0, done, CODE_OK, plan_generated[0], plan_scored[0]);
    wait_done(done, 4_000_000, 1);
    expect_batched_plan(1, done);
    merge_turns(1'b1, -1);
    expect_merged();
    @(negedge clk);
    ring_layer_switch[1] = 1'b0;
    $display("batched ring 1 switching by layer, sequence 1 alone: %0d ops in %0d turns",
             seen_main.size(), turns_seen());

    // Batched jobs on both rings, same tables
    plan_batched(0, make_batched(3, 16, 5, 3, 9, 2, 1, 1, 16, 64), random_heads(3, 64),
                 random_heads(2, 64));
    plan_batched(1, make_batched(4, 16, 7, 2, 3, 4, 1, 1, 16, 64, 1), random_heads(2, 64),
                 random_heads(4, 64));
    post_both();
    wait_done(done, 4_000_000, 0);
    expect_batched_plan(0, done);
    wait_done(done, 4_000_000, 1);
    expect_batched_plan(1, done);
    merge_turns(1'b0, -1);
    expect_merged();
    $display("batched jobs on both rings: %0d ops in %0d turns", seen_main.size(), turns_seen());

    if (checks == 0) $fatal(1, "no checks ran");
    $display("%0d checks", checks);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #40_000_000;
    $fatal(1, "testbench timeout");
  end

endmodule
