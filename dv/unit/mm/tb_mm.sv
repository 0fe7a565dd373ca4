// Weight loader and ternary array together, against vectors from gen.py
module tb_mm;
  import sn_pkg::*;

  localparam int MEM_WORDS = 1 << 19;
  localparam int MAX_RANGES = 256;
  localparam int MAX_EPI = 1 << 17;
  localparam int MAX_TBL = 1 << 14;
  localparam int CODE_LINES = 2 * 64 * 43;

  logic clk;
  logic rst_n;

  sn_job_if job ();
  sn_op_if op_wld ();
  sn_op_if op_tmx ();
  sn_dma_rd_if rd ();
  sn_tile_if tile ();
  sn_tbl_if tbl ();
  sn_code_rd_if code_rd ();
  sn_epi_if epi ();
  sn_perf_if perf ();

  sn_wld #(
      .F_CAP(F_MAX)
  ) u_wld (
      .clk(clk),
      .rst_n(rst_n),
      .job(job.wld),
      .op(op_wld.unit),
      .dma_rd(rd.client),
      .tile(tile.loader),
      .tbl(tbl.loader)
  );

  sn_tmx u_tmx (
      .clk(clk),
      .rst_n(rst_n),
      .job(job.tmx),
      .op(op_tmx.unit),
      .tile(tile.array),
      .code_rd(code_rd.client),
      .epi(epi.source),
      .perf(perf.tmx)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Vectors
  logic [31:0] mem[MEM_WORDS];
  logic [31:0] ranges[2*MAX_RANGES];
  logic [255:0] codes[CODE_LINES];
  logic [19:0] amax[128];
  int mem_words;
  int range_count;
  int epi_total;
  int tbl_total;
  int fault_checks;
  int cycle;

  always @(posedge clk) cycle <= cycle + 1;

  // Group settings
  int latency_mode;
  int stall_pct;
  bit discard_epi;

  // Read model: in-order bursts after a latency, with gaps
  typedef struct {
    logic [31:0] addr;
    int words;
    int due;
  } rd_req_t;
  rd_req_t rd_q[$];
  int rd_sent;
  int last_due;

  function automatic int pick_latency();
    case (latency_mode)
      0: return 150;
      1: return 1 + int'($urandom_range(0, 30));
      default: return ($urandom_range(0, 3) == 0) ? 150 : 2 + int'($urandom_range(0, 10));
    endcase
  endfunction

  always @(posedge clk) begin
    if (!rst_n || job.flush) begin
      rd_q.delete();
      rd_sent <= 0;
      rd.req_ready <= 1'b0;
      rd.data_valid <= 1'b0;
    end else begin
      if (rd.req_valid && rd.req_ready) begin
        rd_req_t r;
        int ok;
        ok = 0;
        if (rd.req_addr[1:0] != 2'b00 || rd.req_words == 0) begin
          $fatal(1, "bad read request %h %0d", rd.req_addr, rd.req_words);
        end
        for (int i = 0; i < range_count; i++) begin
          if (rd.req_addr >= ranges[2*i] && rd.req_addr + 32'(rd.req_words) * 4 <= ranges[2*i+1]) begin
            ok = 1;
          end
        end
        if (ok == 0) begin
          $fatal(1, "read %h of %0d words leaves its section", rd.req_addr, rd.req_words);
        end
        r.addr  = rd.req_addr;
        r.words = int'(rd.req_words);
        r.due   = cycle + pick_latency();
        if (r.due < last_due) r.due = last_due;
        last_due = r.due;
        rd_q.push_back(r);
      end
      rd.req_ready  <= ($urandom_range(0, 9) != 0);

      rd.data_valid <= 1'b0;
      if (rd_q.size() > 0 && cycle >= rd_q[0].due && $urandom_range(0, 9) != 0) begin
        logic [127:0] beat;
        int left;
        left = rd_q[0].words - rd_sent;
        beat = '0;
        for (int w = 0; w < 4; w++) begin
          if (w < left) begin
            beat[32*w+:32] = mem[(rd_q[0].addr>>2)+32'(rd_sent+w)];
          end
        end
        rd.data_valid <= 1'b1;
        rd.data <= beat;
        rd.data_err <= 1'b0;
        rd.data_last <= (left <= 4);
        if (left <= 4) begin
          void'(rd_q.pop_front());
          rd_sent <= 0;
        end else begin
          rd_sent <= rd_sent + 4;
        end
      end
    end
  end

  // Code region model: in-order responses after a random delay
  typedef struct {
    logic region;
    logic [5:0] slot;
    logic [5:0] slice;
    int due;
  } code_req_t;
  code_req_t code_q[$];
  int code_last_due;

  always @(posedge clk) begin
    if (!rst_n || job.flush) begin
      code_q.delete();
      code_rd.req_ready <= 1'b0;
      code_rd.rsp_valid <= 1'b0;
    end else begin
      if (code_rd.req_valid && code_rd.req_ready) begin
        code_req_t r;
        r.region = code_rd.req_region;
        r.slot = code_rd.req_slot;
        r.slice = code_rd.req_slice;
        r.due = cycle + 1 + int'($urandom_range(0, 5));
        if (r.due <= code_last_due) r.due = code_last_due + 1;
        code_last_due = r.due;
        code_q.push_back(r);
      end
      code_rd.req_ready <= ($urandom_range(0, 15) != 0);
      code_rd.rsp_valid <= 1'b0;
      if (code_q.size() > 0 && cycle >= code_q[0].due) begin
        code_req_t r;
        r = code_q.pop_front();
        code_rd.rsp_valid <= 1'b1;
        code_rd.rsp_code  <= codes[(int'(r.region)*64+int'(r.slot))*43+int'(r.slice)];
        code_rd.rsp_amax  <= amax[int'(r.region)*64+int'(r.slot)];
      end
    end
  end

  // Epilogue checker with random stalls
  logic [159:0] exp_value[MAX_EPI];
  logic [31:0] exp_tags[MAX_EPI][8];
  int epi_seen;
  int seq1_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      epi.ready <= 1'b0;
      epi_seen  <= 0;
      seq1_seen <= 0;
    end else begin
      if (epi.valid && epi.ready && !discard_epi) begin
        int n;
        epi_tags_t tags;
        n = epi_seen;
        tags = epi.beat.tags;
        if (n >= epi_total) $fatal(1, "unexpected epilogue beat");
        if (epi.beat.value !== exp_value[n] || 32'(tags.row) !== exp_tags[n][0] ||
            32'(tags.slot) !== exp_tags[n][1] || 32'(tags.col) !== exp_tags[n][2] ||
            32'(tags.matrix) !== exp_tags[n][3] || 32'(tags.layer) !== exp_tags[n][4] ||
            32'(tags.amax) !== exp_tags[n][5] || 32'(tags.last) !== exp_tags[n][6] ||
            32'(tags.seq) !== exp_tags[n][7]) begin
          $display("beat %0d: got %h row %h seq %h slot %h col %h mat %h layer %h amax %h last %b",
                   n, epi.beat.value, tags.row, tags.seq, tags.slot, tags.col, tags.matrix,
                   tags.layer, tags.amax, tags.last);
          $display("beat %0d: exp %h row %h seq %h slot %h col %h mat %h layer %h amax %h last %h",
                   n, exp_value[n], exp_tags[n][0], exp_tags[n][7], exp_tags[n][1], exp_tags[n][2],
                   exp_tags[n][3], exp_tags[n][4], exp_tags[n][5], exp_tags[n][6]);
          $fatal(1, "epilogue mismatch");
        end
        epi_seen <= n + 1;
        if (tags.seq) seq1_seen <= seq1_seen + 1;
      end
      epi.ready <= (int'($urandom_range(0, 99)) >= stall_pct);
    end
  end

  // Table write checker
  logic [31:0] exp_tbl[MAX_TBL][3];
  int tbl_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      tbl_seen <= 0;
    end else if (tbl.valid) begin
      if (tbl_seen >= tbl_total) $fatal(1, "unexpected table write");
      if (32'(tbl.id) !== exp_tbl[tbl_seen][0] || 32'(tbl.index) !== exp_tbl[tbl_seen][1] ||
          tbl.data !== exp_tbl[tbl_seen][2]) begin
        $fatal(1, "table write %0d: got %0d %0d %h exp %0d %0d %h", tbl_seen, tbl.id, tbl.index,
               tbl.data, exp_tbl[tbl_seen][0], exp_tbl[tbl_seen][1], exp_tbl[tbl_seen][2]);
      end
      tbl_seen <= tbl_seen + 1;
    end
  end

  // Completions and counters
  int wld_done;
  int tmx_done;
  int faults;
  longint bitlinear_cycles;
  longint busy_cycles;
  int deferred_lines;

  always @(posedge clk) begin
    if (!rst_n) begin
      wld_done <= 0;
      tmx_done <= 0;
      faults <= 0;
      bitlinear_cycles <= 0;
      busy_cycles <= 0;
      deferred_lines <= 0;
    end else begin
      if (op_wld.done) wld_done <= wld_done + 1;
      if (op_tmx.done) tmx_done <= tmx_done + 1;
      if (op_tmx.fault) $fatal(1, "sn_tmx fault");
      if (op_wld.fault) faults <= faults + 1;
      if (perf.bitlinear) bitlinear_cycles <= bitlinear_cycles + 1;
      if (perf.array_busy) busy_cycles <= busy_cycles + 1;
      if (perf.array_busy && !perf.bitlinear) $fatal(1, "array busy outside a matmul");
      if (u_wld.u_unpack.pend != '0) deferred_lines <= deferred_lines + 1;
    end
  end

  // Empty flags. A flag seen high means every operation taken before it has
  // completed and nothing of it is left on the unit's ports.
  int wld_taken;
  int tmx_taken;
  int empty_checks;
  int flag_checks;

  always @(posedge clk) begin
    if (!rst_n) begin
      wld_taken <= 0;
      tmx_taken <= 0;
      empty_checks <= 0;
    end else begin
      if (job.panels_empty) begin
        if (wld_taken != wld_done || tile.valid || rd.req_valid || rd.data_valid || tbl.valid) begin
          $fatal(1, "panels_empty with loader work open: %0d of %0d done, tile %b read %b %b",
                 wld_done, wld_taken, tile.valid, rd.req_valid, rd.data_valid);
        end
      end
      if (job.tile_empty) begin
        if (tmx_taken != tmx_done || epi.valid || code_rd.req_valid || perf.bitlinear) begin
          $fatal(1, "tile_empty with array work open: %0d of %0d done, beat %b code %b", tmx_done,
                 tmx_taken, epi.valid, code_rd.req_valid);
        end
      end
      if (job.flush) begin
        // Operations open at a flush never complete
        wld_taken <= wld_done + int'(op_wld.done);
        tmx_taken <= tmx_done + int'(op_tmx.done);
      end else begin
        if (op_wld.valid && op_wld.ready) wld_taken <= wld_taken + 1;
        if (op_tmx.valid && op_tmx.ready) tmx_taken <= tmx_taken + 1;
      end
      if (job.panels_empty && job.tile_empty) empty_checks <= empty_checks + 1;
    end
  end

  task automatic expect_empty(input string where);
    if (!job.panels_empty || !job.tile_empty) begin
      $fatal(1, "%s: panels_empty %b tile_empty %b", where, job.panels_empty, job.tile_empty);
    end
    flag_checks++;
  endtask

  // Operation driver
  int wld_ops;
  int tmx_ops;

  // Drive and sample at the falling edge, so the handshake seen here is the
  // one the units see at the next rising edge
  task automatic offer_wld(input op_t o);
    @(negedge clk);
    op_wld.valid = 1'b1;
    op_wld.op = o;
    #1;
    while (!op_wld.ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    op_wld.valid = 1'b0;
  endtask

  task automatic offer_tmx(input op_t o);
    @(negedge clk);
    op_tmx.valid = 1'b1;
    op_tmx.op = o;
    #1;
    while (!op_tmx.ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    op_tmx.valid = 1'b0;
  endtask

  task automatic issue(input op_t o, input bit to_tmx);
    fork
      offer_wld(o);
      begin
        if (to_tmx) offer_tmx(o);
      end
    join
    wld_ops++;
    if (to_tmx) tmx_ops++;
  endtask

  task automatic wait_idle();
    int guard;
    guard = 0;
    while (!(wld_done == wld_ops && tmx_done == tmx_ops && (discard_epi || epi_seen == epi_mark) &&
             tbl_seen == tbl_mark)) begin
      @(posedge clk);
      guard++;
      if (guard > 2000000) begin
        $fatal(1, "stuck: wld %0d/%0d tmx %0d/%0d epi %0d/%0d tbl %0d/%0d", wld_done, wld_ops,
               tmx_done, tmx_ops, epi_seen, epi_mark, tbl_seen, tbl_mark);
      end
    end
    repeat (20) @(posedge clk);
    expect_empty("every operation done");
  endtask

  int epi_mark;
  int tbl_mark;
  int group;
  longint group_busy;
  longint group_bitlinear;

  task automatic report_group();
    if (bitlinear_cycles > group_bitlinear) begin
      $display("group %0d: array busy in %0d of %0d matmul cycles (%0d%%)", group,
               busy_cycles - group_busy, bitlinear_cycles - group_bitlinear,
               100 * (busy_cycles - group_busy) / (bitlinear_cycles - group_bitlinear));
    end
    group_busy = busy_cycles;
    group_bitlinear = bitlinear_cycles;
  endtask

  `include "sn_tb_seed.sv"

  initial begin
    int checks;
    int fd;
    int sfd;
    int n;
    string kind;
    string path;
    seed_random(7);
    if (!$value$plusargs("vectors=%s", path)) path = ".";

    fd = $fopen({path, "/sizes.txt"}, "r");
    n  = $fscanf(fd, "%d %d %d %d", mem_words, range_count, epi_total, tbl_total);
    $fclose(fd);
    if (epi_total > MAX_EPI || tbl_total > MAX_TBL || range_count > MAX_RANGES) begin
      $fatal(1, "vectors larger than the testbench arrays");
    end
    $readmemh({path, "/mem.hex"}, mem, 0, mem_words - 1);
    fd = $fopen({path, "/ranges.hex"}, "r");
    for (int i = 0; i < range_count; i++) begin
      n = $fscanf(fd, "%h %h", ranges[2*i], ranges[2*i+1]);
    end
    $fclose(fd);
    fd = $fopen({path, "/epi.hex"}, "r");
    for (int i = 0; i < epi_total; i++) begin
      n = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %h",
          exp_value[i],
          exp_tags[i][0],
          exp_tags[i][1],
          exp_tags[i][2],
          exp_tags[i][3],
          exp_tags[i][4],
          exp_tags[i][5],
          exp_tags[i][6],
          exp_tags[i][7]
      );
    end
    $fclose(fd);
    fd = $fopen({path, "/tbl.hex"}, "r");
    for (int i = 0; i < tbl_total; i++) begin
      n = $fscanf(fd, "%h %h %h", exp_tbl[i][0], exp_tbl[i][1], exp_tbl[i][2]);
    end
    $fclose(fd);

    rst_n = 1'b0;
    job.flush = 1'b0;
    job.job = '0;
    op_wld.valid = 1'b0;
    op_tmx.valid = 1'b0;
    discard_epi = 1'b0;
    stall_pct = 0;
    latency_mode = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    sfd = $fopen({path, "/script.txt"}, "r");
    epi_mark = 0;
    tbl_mark = 0;
    forever begin
      n = $fscanf(sfd, "%s", kind);
      if (n != 1 || kind == "Q") break;
      if (kind == "G") begin
        int gi;
        logic [31:0] f[16];
        longint start_bitlinear;
        n = $fscanf(
            sfd,
            "%d %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
            gi,
            f[0],
            f[1],
            f[2],
            f[3],
            f[4],
            f[5],
            f[6],
            f[7],
            f[8],
            f[9],
            f[10],
            f[11],
            f[12],
            f[13],
            f[14],
            f[15]
        );
        wait_idle();
        report_group();
        job.job.d <= DIM_W'(f[0]);
        job.job.heads <= (HEAD_W + 1)'(f[0] / 32);
        job.job.f <= FDIM_W'(f[1]);
        job.job.layers <= (LAYER_W + 1)'(f[2]);
        job.job.p_rope <= COUNT_W'(f[3]);
        job.job.trit_base <= f[4];
        job.job.layer_bytes <= f[5];
        job.job.alpha_base <= f[6];
        job.job.norm_base <= f[7];
        job.job.cos_base <= f[8];
        job.job.sin_base <= f[9];
        job.job.exp_base <= f[10];
        job.job.sig_base <= f[11];
        job.job.c <= COUNT_W'(f[14]);
        job.job.batched <= f[15][0];
        latency_mode = int'(f[12]);
        stall_pct = int'(f[13]);
        $readmemh($sformatf("%s/codes%0d.hex", path, gi), codes);
        $readmemh($sformatf("%s/amax%0d.hex", path, gi), amax);
        @(posedge clk);
        group = gi;
        $display("group %0d: D=%0d F=%0d L=%0d at cycle %0d", gi, f[0], f[1], f[2], cycle);
      end else if (kind == "O") begin
        logic [31:0] v[14];
        op_t o;
        n = $fscanf(
            sfd,
            "%h %h %h %h %h %h %h %h %h %h %h %h %h %h",
            v[0],
            v[1],
            v[2],
            v[3],
            v[4],
            v[5],
            v[6],
            v[7],
            v[8],
            v[9],
            v[10],
            v[11],
            v[12],
            v[13]
        );
        o = '0;
        o.kind = op_kind_e'(v[0]);
        o.layer = LAYER_W'(v[1]);
        o.matrix = matrix_e'(v[2]);
        o.row = POS_W'(v[3]);
        o.count = BCOUNT_W'(v[4]);
        o.slot = SLOT_W'(v[5]);
        o.codes = creg_e'(v[6][0]);
        o.norm_sel = NORM_SEL_W'(v[7]);
        o.wsel = v[8][0];
        o.seq = v[11][0];
        o.split = BCOUNT_W'(v[12]);
        o.row1 = POS_W'(v[13]);
        epi_mark += int'(v[9]);
        tbl_mark += int'(v[10]);
        issue(o, o.kind == OP_MATMUL);
      end else if (kind == "X") begin
        logic [31:0] code;
        logic [31:0] detail;
        int guard;
        n = $fscanf(sfd, "%h %h", code, detail);
        discard_epi = 1'b1;
        guard = 0;
        while (faults == 0) begin
          @(posedge clk);
          guard++;
          if (guard > 200000) $fatal(1, "no fault");
        end
        if (op_wld.fault_code !== code_e'(code) || op_wld.fault_data !== detail) begin
          $fatal(1, "fault %0d %h, expected %0d %h", op_wld.fault_code, op_wld.fault_data, code,
                 detail);
        end
        fault_checks++;
        $display("fault %h seen at cycle %0d", detail, cycle);
        repeat (int'($urandom_range(20, 200))) @(posedge clk);
        job.flush <= 1'b1;
        @(posedge clk);
        job.flush <= 1'b0;
        repeat (5) @(posedge clk);
        expect_empty("after the flush");
        if (faults != 1) $fatal(1, "fault raised %0d times", faults);
        faults = 0;
        wld_ops = wld_done;
        tmx_ops = tmx_done;
        discard_epi = 1'b0;
      end else if (kind == "W") begin
        wait_idle();
      end
    end
    $fclose(sfd);

    wait_idle();
    report_group();
    checks = epi_seen + tbl_seen + fault_checks + flag_checks;
    $display("deferred line writes: %0d, cycles with both units empty: %0d", deferred_lines,
             empty_checks);
    if (deferred_lines == 0) $fatal(1, "deferred line writes not exercised");
    $display("beats of sequence 1: %0d", seq1_seen);
    if (seq1_seen == 0) $fatal(1, "no beat of sequence 1 checked");
    $display("checks %0d, beats %0d, table writes %0d, cycles %0d", checks, epi_seen, tbl_seen,
             cycle);
    if (checks > 0 && epi_seen == epi_total && tbl_seen == tbl_total) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "incomplete");
    end
    $finish;
  end

endmodule
