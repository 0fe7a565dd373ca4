// Unit testbench for sn_head_sample, driven by the vectors from gen.py
module tb_sample;
  import sn_pkg::*;

  localparam int TIMEOUT = 400;
  localparam int LOGITS_MAX = V_MAX;

  logic clk;
  logic rst_n;
  logic flush;
  logic start;
  logic pair;
  logic logit_valid;
  logic signed [LOGIT_W-1:0] logit;
  logic signed [LOGIT_W-1:0] logit1;
  logic [TOKEN_W-1:0] id;
  logic row_done;
  logic [31:0] rand_word;
  logic [31:0] rand_word1;
  logic choice_valid;
  logic [TOKEN_W-1:0] choice;
  logic [TOKEN_W-1:0] choice1;

  string vectors;
  int checks;
  int longest_walk;
  int choices_seen;
  int choices_at_flush;
  int logits[LOGITS_MAX];
  int logits1[LOGITS_MAX];
  int first_total;
  int first_target;
  int first_walks;
  int pair_checks;

  sn_tbl_if tbl ();

  sn_head_sample dut (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .tbl(tbl.owner),
      .start(start),
      .pair(pair),
      .logit_valid(logit_valid),
      .logit(logit),
      .logit1(logit1),
      .id(id),
      .row_done(row_done),
      .rand_word(rand_word),
      .rand_word1(rand_word1),
      .choice_valid(choice_valid),
      .choice(choice),
      .choice1(choice1)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    if (choice_valid) begin
      choices_seen <= choices_seen + 1;
    end
  end

  // The second walk of a pair reuses the sums, so the first row's total and
  // target are taken as its scan ends
  always @(posedge clk) begin
    if (dut.walk_end && dut.pair_q && !dut.walk_row) begin
      first_total  <= int'(dut.total);
      first_target <= int'(dut.target);
      first_walks  <= first_walks + 1;
    end
  end

  // Idle cycles before a logit, each taken with pct percent probability
  function automatic int pause_cycles(input int pct);
    int cycles;
    cycles = 0;
    forever begin
      if (int'($urandom_range(99)) >= pct) return cycles;
      cycles++;
    end
  endfunction

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Table load
  // Every EXP write is followed by a SIGMOID write to the same index with
  // other data, which the unit must ignore. Upper data bits carry junk.
  task automatic load_table(input string path);
    int fd;
    logic [TBL_W-1:0] value;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    for (int j = 0; j < TABLE_ENTRIES; j++) begin
      void'($fscanf(fd, "%d", value));
      @(negedge clk);
      tbl.valid = 1'b1;
      tbl.id = TBL_EXP;
      tbl.index = TBL_INDEX_W'(j);
      tbl.data = {15'($urandom), value};
      @(negedge clk);
      tbl.id   = TBL_SIGMOID;
      tbl.data = $urandom;
    end
    @(negedge clk);
    tbl.valid = 1'b0;
    $fclose(fd);
  endtask

  // Stream one row with random gaps. A nonnegative abort_at raises flush
  // after that many logits, or during the walk when it equals the row length.
  task automatic stream_row(input int count, input int gap_pct, input int abort_at,
                            input logic two_rows = 1'b0);
    @(negedge clk);
    start = 1'b1;
    pair  = two_rows;
    @(negedge clk);
    start = 1'b0;
    for (int k = 0; k < count; k++) begin
      if (k == abort_at && abort_at < count) begin
        logit_valid = 1'b0;
        flush = 1'b1;
        @(negedge clk);
        flush = 1'b0;
        choices_at_flush = choices_seen;
        return;
      end
      logit_valid = 1'b0;
      idle(pause_cycles(gap_pct));
      logit_valid = 1'b1;
      logit = logits[k];
      logit1 = two_rows ? logits1[k] : ~logits[k];
      id = TOKEN_W'(k);
      @(negedge clk);
    end
    logit_valid = 1'b0;
    idle(int'($urandom_range(2)));
    row_done = 1'b1;
    @(negedge clk);
    row_done = 1'b0;
    if (abort_at >= count) begin
      idle(abort_at == count ? 20 + int'($urandom_range(40)) : 100 + int'($urandom_range(30)));
      flush = 1'b1;
      @(negedge clk);
      flush = 1'b0;
      choices_at_flush = choices_seen;
    end
  endtask

  task automatic run_rows(input string path);
    int fd;
    int rows;
    int count;
    longint word;
    int exp_total;
    int exp_target;
    int exp_choice;
    int abort_at;
    int gap_pct;
    int cycles;
    int seen;

    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    void'($fscanf(fd, "%d", rows));
    for (int row = 0; row < rows; row++) begin
      void'($fscanf(
          fd,
          "%d %d %d %d %d %d %d",
          count,
          word,
          exp_total,
          exp_target,
          exp_choice,
          abort_at,
          gap_pct
      ));
      for (int k = 0; k < count; k++) begin
        void'($fscanf(fd, "%d", logits[k]));
      end
      rand_word = word[31:0];

      // Aborted attempt, then the full row. A short walk can end before a
      // flush meant for the walk, so one choice is allowed ahead of that flush
      // but never ahead of row_done.
      if (abort_at >= 0) begin
        seen = choices_seen;
        stream_row(count, gap_pct, abort_at);
        idle(100);
        if (choices_seen != choices_at_flush) $fatal(1, "row %0d: choice after flush", row);
        if (choices_at_flush - seen > (abort_at == count ? 1 : 0)) begin
          $fatal(1, "row %0d: %0d choices before the flush", row, choices_at_flush - seen);
        end
        checks++;
      end
      seen = choices_seen;
      stream_row(count, gap_pct, -1);

      cycles = 0;
      while (choices_seen == seen) begin
        @(negedge clk);
        cycles++;
        if (cycles > TIMEOUT) $fatal(1, "row %0d: no choice", row);
      end

      if (cycles > longest_walk) longest_walk = cycles;

      // Result
      if (int'(dut.total) != exp_total) begin
        $fatal(1, "row %0d: total %0d, expected %0d", row, dut.total, exp_total);
      end
      if (int'(dut.target) != exp_target) begin
        $fatal(1, "row %0d: target %0d, expected %0d", row, dut.target, exp_target);
      end
      if (int'(choice) != exp_choice) begin
        $fatal(1, "row %0d (V %0d, word %0d): choice %0d, expected %0d", row, count, word, choice,
               exp_choice);
      end
      checks++;

      idle(2);
      if (choices_seen != seen + 1) $fatal(1, "row %0d: %0d choices", row, choices_seen - seen);
      idle(int'($urandom_range(3)));
    end
    $fclose(fd);
  endtask

  // Pairs: two rows streamed together, each with its own word, list and choice
  task automatic run_pairs(input string path);
    int fd;
    int rows;
    int count;
    longint word[2];
    int exp_total[2];
    int exp_target[2];
    int exp_choice[2];
    int abort_at;
    int gap_pct;
    int cycles;
    int seen;
    int walks;

    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    void'($fscanf(fd, "%d", rows));
    for (int row = 0; row < rows; row++) begin
      void'($fscanf(fd, "%d %d %d", count, word[0], word[1]));
      for (int r = 0; r < 2; r++) begin
        void'($fscanf(fd, "%d %d %d", exp_total[r], exp_target[r], exp_choice[r]));
      end
      void'($fscanf(fd, "%d %d", abort_at, gap_pct));
      for (int k = 0; k < count; k++) void'($fscanf(fd, "%d", logits[k]));
      for (int k = 0; k < count; k++) void'($fscanf(fd, "%d", logits1[k]));
      rand_word  = word[0][31:0];
      rand_word1 = word[1][31:0];

      // A flush late in the second walk may come after a short walk has
      // already ended, so one choice is allowed ahead of it
      if (abort_at >= 0) begin
        seen = choices_seen;
        stream_row(count, gap_pct, abort_at, 1'b1);
        idle(100);
        if (choices_seen != choices_at_flush) $fatal(1, "pair %0d: choice after flush", row);
        if (choices_at_flush - seen > (abort_at > count ? 1 : 0)) begin
          $fatal(1, "pair %0d: %0d choices before the flush", row, choices_at_flush - seen);
        end
        checks++;
      end
      seen  = choices_seen;
      walks = first_walks;
      stream_row(count, gap_pct, -1, 1'b1);

      cycles = 0;
      while (choices_seen == seen) begin
        @(negedge clk);
        cycles++;
        if (cycles > 2 * TIMEOUT) $fatal(1, "pair %0d: no choice", row);
      end
      if (cycles > longest_walk) longest_walk = cycles;

      if (first_walks != walks + 1)
        $fatal(1, "pair %0d: %0d first walks", row, first_walks - walks);
      if (first_total != exp_total[0] || first_target != exp_target[0]) begin
        $fatal(1, "pair %0d row 0: total %0d target %0d, expected %0d %0d", row, first_total,
               first_target, exp_total[0], exp_target[0]);
      end
      if (int'(dut.total) != exp_total[1] || int'(dut.target) != exp_target[1]) begin
        $fatal(1, "pair %0d row 1: total %0d target %0d, expected %0d %0d", row, dut.total,
               dut.target, exp_total[1], exp_target[1]);
      end
      if (int'(choice) != exp_choice[0] || int'(choice1) != exp_choice[1]) begin
        $fatal(1, "pair %0d (V %0d, words %0d %0d): choices %0d %0d, expected %0d %0d", row, count,
               word[0], word[1], choice, choice1, exp_choice[0], exp_choice[1]);
      end
      checks++;
      pair_checks++;

      idle(2);
      if (choices_seen != seen + 1) $fatal(1, "pair %0d: %0d choices", row, choices_seen - seen);
      idle(int'($urandom_range(3)));
    end
    $fclose(fd);
  endtask

  `include "sn_tb_seed.sv"

  initial begin
    seed_random(260500);
    if (!$value$plusargs("vectors=%s", vectors)) vectors = ".";
    checks = 0;
    pair_checks = 0;
    first_walks = 0;
    longest_walk = 0;
    choices_seen = 0;
    rst_n = 1'b0;
    flush = 1'b0;
    start = 1'b0;
    pair = 1'b0;
    logit_valid = 1'b0;
    logit = '0;
    logit1 = '0;
    id = '0;
    row_done = 1'b0;
    rand_word = '0;
    rand_word1 = '0;
    tbl.valid = 1'b0;
    tbl.id = TBL_EXP;
    tbl.index = '0;
    tbl.data = '0;
    idle(4);
    rst_n = 1'b1;
    idle(2);

    load_table({vectors, "/exp_contract.txt"});
    run_rows({vectors, "/rows_contract.txt"});
    load_table({vectors, "/exp_ramp.txt"});
    run_rows({vectors, "/rows_ramp.txt"});

    // Pairs, then single rows again after them
    load_table({vectors, "/exp_contract.txt"});
    run_pairs({vectors, "/rows_pair.txt"});
    run_rows({vectors, "/rows_contract.txt"});

    if (checks == 0 || pair_checks == 0) $fatal(1, "no checks ran");
    $display("%0d checks (%0d pairs), longest walk %0d cycles after row_done", checks, pair_checks,
             longest_walk);
    $display("TEST PASSED");
    $finish;
  end

endmodule
