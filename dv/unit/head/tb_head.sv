// Unit testbench for sn_head, driven by the vectors from gen.py
module tb_head;
  import sn_pkg::*;

  localparam int TIMEOUT = 2000000;

  logic clk;
  logic rst_n;
  int   ready_pct;
  int   latency;
  int   ops_run;
  int   logit_checks;
  int   choice_checks;
  int   pair_checks;
  logic lenient;

  sn_job_if job ();
  sn_op_if op ();
  sn_tbl_if tbl ();
  sn_dma_rd_if dma_rd ();
  sn_dma_wr_if dma_wr ();
  sn_vec_wr_if vec_wr ();
  sn_code_rd_if code_rd ();

  sn_head dut (
      .clk(clk),
      .rst_n(rst_n),
      .job(job.unit),
      .op(op.unit),
      .tbl(tbl.owner),
      .dma_rd(dma_rd.client),
      .dma_wr(dma_wr.client),
      .vec_wr(vec_wr.client),
      .code_rd(code_rd.client)
  );

  head_mem_model u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .flush(job.flush),
      .latency(latency),
      .ready_pct(ready_pct),
      .rd(dma_rd.dma),
      .wr(dma_wr.dma)
  );

  head_spm_model u_spm (
      .clk(clk),
      .rst_n(rst_n),
      .flush(job.flush),
      .lenient(lenient),
      .ready_pct(ready_pct),
      .code_rd(code_rd.spm),
      .vec_wr(vec_wr.spm)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  `include "sn_tb_op_tasks.sv"
  `include "sn_tb_seed.sv"

  task automatic run_op(input op_t req, output logic [31:0] result);
    int cycles;
    issue_op(req);
    wait_done(cycles);
    result = op.done_data;
    repeat (4) @(posedge clk);
    ops_run++;
    $display("op %0d kind %0d done in %0d cycles", ops_run, req.kind, cycles);
  endtask

  function automatic src_e seq_src(input int seq);
    return (seq != 0) ? SRC_SEQ1 : SRC_SEQ0;
  endfunction

  // Every logit of a row against the vector file, then its beat count
  task automatic check_logits(input int row, input int base, input int want[$], input int vocab);
    if (want.size() != vocab) $fatal(1, "vector file has %0d logits for row %0d", want.size(), row);
    for (int v = 0; v < want.size(); v++) begin
      logic [31:0] got;
      got = u_mem.peek(base + 4 * v);
      if (got != 32'(want[v])) begin
        $fatal(1, "row %0d logit %0d: got %0d, want %0d", row, v, $signed(got), want[v]);
      end
      logit_checks++;
    end
    if (u_mem.wr_beats_seen[row] != vocab / 4) begin
      $fatal(1, "row %0d written as %0d beats", row, u_mem.wr_beats_seen[row]);
    end
  endtask

  // EXP entries, each followed by a SIGMOID write to the same index that the
  // head must ignore
  task automatic write_exp(input int entries[$]);
    foreach (entries[j]) begin
      @(negedge clk);
      tbl.valid = 1'b1;
      tbl.id = TBL_EXP;
      tbl.index = TBL_INDEX_W'(j);
      tbl.data = 32'(entries[j]);
      @(negedge clk);
      tbl.id   = TBL_SIGMOID;
      tbl.data = $urandom;
    end
    @(negedge clk);
    tbl.valid = 1'b0;
  endtask

  initial begin
    string path;
    string cmd;
    string name;
    int fd;
    int a;
    int b;
    int c;
    int d;
    int want_id;
    int want_choice;
    int want_id1;
    int want_choice1;
    int seq;
    int count;
    int logit_base1;
    logic sampled;
    logic [31:0] want_result;
    logic [31:0] rand_word;
    logic [31:0] rand_word1;
    int entries[$];
    int cycles;
    int logit_base;
    int expected[$];
    int expected1[$];
    logic [31:0] result;
    op_t req;
    job_t shape;

    if (!$value$plusargs("vectors=%s", path)) path = ".";
    fd = $fopen({path, "/head_vectors.txt"}, "r");
    if (fd == 0) $fatal(1, "no vector file in %s", path);

    seed_random(11);
    ready_pct = 100;
    latency = 20;
    ops_run = 0;
    logit_checks = 0;
    choice_checks = 0;
    pair_checks = 0;
    rand_word = '0;
    rand_word1 = '0;
    want_choice = -1;
    want_choice1 = -1;
    lenient = 1'b0;
    want_id = 0;
    want_id1 = 0;
    seq = 0;
    count = 0;
    shape = '0;
    reset_unit();

    while ($fscanf(
        fd, "%s", cmd
    ) == 1) begin
      case (cmd)
        "J": begin
          void'($fscanf(fd, "%d %d %h %h", a, b, c, d));
          shape.heads = (HEAD_W + 1)'(a);
          shape.d = DIM_W'(32 * a);
          shape.v = VOCAB_W'(b);
          shape.emb_base = ADDR_W'(c);
          shape.scale_base = ADDR_W'(d);
          job.job = shape;
        end
        "P": begin
          void'($fscanf(fd, "%d %d", a, b));
          ready_pct = a;
          latency   = b;
        end
        "L": begin
          void'($fscanf(fd, "%s", name));
          u_mem.load({path, "/", name});
        end
        "S": begin
          logic [TILE_COLS*CODE_W-1:0] code;
          void'($fscanf(fd, "%d %d %d", a, b, c));
          for (int i = 0; i < TILE_COLS; i++) begin
            void'($fscanf(fd, "%d", d));
            code[i*CODE_W+:CODE_W] = CODE_W'(d);
          end
          u_spm.set_slice(a, b, c, code);
        end
        "X": begin
          logic [LANES*ACT_W-1:0] word;
          void'($fscanf(fd, "%d %d", a, b));
          for (int lane = 0; lane < LANES; lane++) begin
            void'($fscanf(fd, "%d", d));
            word[lane*ACT_W+:ACT_W] = ACT_W'(d);
          end
          u_spm.expect_x(a, b, word);
        end
        "M": begin
          void'($fscanf(fd, "%d", a));
          shape.mode = mode_e'(a);
          job.job = shape;
        end
        "T": begin
          void'($fscanf(fd, "%d", a));
          entries.delete();
          for (int j = 0; j < a; j++) begin
            void'($fscanf(fd, "%d", d));
            entries.push_back(d);
          end
          write_exp(entries);
        end
        "R": begin
          void'($fscanf(fd, "%d", rand_word));
        end
        "R1": begin
          void'($fscanf(fd, "%d", rand_word1));
        end
        "C": begin
          void'($fscanf(fd, "%d", want_choice));
        end
        "C1": begin
          void'($fscanf(fd, "%d", want_choice1));
        end
        "G": begin
          void'($fscanf(fd, "%d", a));
          expected.push_back(a);
        end
        "G1": begin
          void'($fscanf(fd, "%d", a));
          expected1.push_back(a);
        end
        "A": begin
          void'($fscanf(fd, "%d", want_id));
        end
        "A1": begin
          void'($fscanf(fd, "%d", want_id1));
        end
        "Q": begin
          void'($fscanf(fd, "%d %d", seq, count));
        end
        "E": begin
          void'($fscanf(fd, "%d %d", a, b));
          req = '0;
          req.kind = OP_EMBED;
          req.row = POS_W'(a);
          req.token = TOKEN_W'(b);
          req.seq = 1'(seq);
          u_mem.expect_rows(seq_src(seq), 0, 0, 0, SRC_SHARED, SRC_SHARED, 0);
          run_op(req, result);
          if (u_spm.x_expected.size() != 0) $fatal(1, "X writes missing after done");
        end
        "H": begin
          void'($fscanf(fd, "%d %h", a, logit_base));
          req = '0;
          req.kind = OP_HEAD;
          req.slot = SLOT_W'(a);
          req.addr = ADDR_W'(logit_base);
          req.rand_word = rand_word;
          req.seq = 1'(seq);
          req.count = BCOUNT_W'(count);
          u_mem.expect_rows(SRC_SHARED, 1, logit_base, 0, seq_src(seq), SRC_SHARED,
                            4 * int'(shape.v));
          run_op(req, result);
          check_logits(0, logit_base, expected, int'(shape.v));
          if (u_mem.wr_requests != 1) $fatal(1, "row written in %0d requests", u_mem.wr_requests);
          sampled = (shape.mode == MODE_SAMPLED || shape.mode == MODE_BATCH_SAMPLED);
          if (sampled) begin
            if (want_choice < 0) $fatal(1, "sampled row without an expected choice");
            if (result != 32'(want_choice))
              $fatal(1, "word %0d chose %0d, want %0d", rand_word, result, want_choice);
            $display("  %0d logits match, word %0d chose %0d", expected.size(), rand_word, result);
            choice_checks++;
          end else begin
            if (result != 32'(want_id)) $fatal(1, "argmax %0d, want %0d", result, want_id);
            $display("  %0d logits match, argmax %0d", expected.size(), result);
          end
          want_choice = -1;
          expected.delete();
        end
        "H2": begin
          void'($fscanf(fd, "%d %h %h", a, logit_base, logit_base1));
          req = '0;
          req.kind = OP_HEAD;
          req.count = BCOUNT_W'(2);
          req.slot = SLOT_W'(a);
          req.addr = ADDR_W'(logit_base);
          req.addr1 = ADDR_W'(logit_base1);
          req.rand_word = rand_word;
          req.rand_word1 = rand_word1;
          u_mem.expect_rows(SRC_SHARED, 2, logit_base, logit_base1, SRC_SEQ0, SRC_SEQ1,
                            4 * int'(shape.v));
          run_op(req, result);
          check_logits(0, logit_base, expected, int'(shape.v));
          check_logits(1, logit_base1, expected1, int'(shape.v));
          sampled = (shape.mode == MODE_SAMPLED || shape.mode == MODE_BATCH_SAMPLED);
          if (sampled) begin
            if (want_choice < 0 || want_choice1 < 0) $fatal(1, "sampled pair without choices");
            want_result = {3'b000, 13'(want_choice1), 3'b000, 13'(want_choice)};
            choice_checks += 2;
          end else begin
            want_result = {3'b000, 13'(want_id1), 3'b000, 13'(want_id)};
          end
          if (result != want_result) begin
            $fatal(1, "pair tokens %0d and %0d (done_data %h), want %0d and %0d", result[12:0],
                   result[28:16], result, want_result[12:0], want_result[28:16]);
          end
          if (sampled) begin
            $display("  pair of %0d logits each match, words %0d and %0d chose %0d and %0d",
                     expected.size(), rand_word, rand_word1, result[12:0], result[28:16]);
          end else begin
            $display("  pair of %0d logits each match, argmax %0d and %0d", expected.size(),
                     result[12:0], result[28:16]);
          end
          pair_checks++;
          want_choice  = -1;
          want_choice1 = -1;
          expected.delete();
          expected1.delete();
        end
        "F": begin
          void'($fscanf(fd, "%d %d %d %h %d", a, b, c, d, cycles));
          u_mem.expect_rows(op_kind_e'(a) == OP_HEAD ? SRC_SHARED : SRC_SEQ0, 1, d, 0, SRC_SEQ0,
                            SRC_SHARED, 4 * int'(shape.v));
          req = '0;
          req.kind = op_kind_e'(a);
          req.row = POS_W'(b);
          req.token = TOKEN_W'(b);
          req.slot = SLOT_W'(c);
          req.addr = ADDR_W'(d);
          flush_op(req, cycles);
        end
        "F2": begin
          void'($fscanf(fd, "%d %h %h %d", a, logit_base, logit_base1, cycles));
          u_mem.expect_rows(SRC_SHARED, 2, logit_base, logit_base1, SRC_SEQ0, SRC_SEQ1,
                            4 * int'(shape.v));
          req = '0;
          req.kind = OP_HEAD;
          req.count = BCOUNT_W'(2);
          req.slot = SLOT_W'(a);
          req.addr = ADDR_W'(logit_base);
          req.addr1 = ADDR_W'(logit_base1);
          req.rand_word = rand_word;
          req.rand_word1 = rand_word1;
          flush_op(req, cycles);
        end
        default: $fatal(1, "bad vector command %s", cmd);
      endcase
    end

    if (ops_run == 0 || (u_spm.checks == 0 && logit_checks == 0)) $fatal(1, "nothing was checked");
    if (choice_checks == 0) $fatal(1, "no sampled choice was checked");
    if (pair_checks == 0) $fatal(1, "no pair was checked");
    $display("%0d operations, %0d X words, %0d logits, %0d choices and %0d pairs checked", ops_run,
             u_spm.checks, logit_checks, choice_checks, pair_checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
