// Attention unit test against vectors from gen.py
module tb_att;
  import sn_pkg::*;

  localparam int C_CAP = 256;
  localparam int D_CAP = HEAD_DIM * H_MAX;
  localparam int D_WORDS = D_CAP / LANES;
  localparam int SLOTS = ATT_BLOCK_MAX;
  localparam int CYCLE_LIMIT = 2400;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = !clk;

  sn_job_if job ();
  sn_op_if op ();
  sn_tbl_if tbl ();
  sn_vec_rd_if vec_rd ();
  sn_vec_wr_if vec_wr ();
  sn_kv_rd_if kv_rd ();
  sn_vdiv_if vdiv ();

  sn_att #(
      .C_CAP(C_CAP)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .job(job.unit),
      .op(op.unit),
      .tbl(tbl.owner),
      .vec_rd(vec_rd.client),
      .vec_wr(vec_wr.client),
      .kv_rd(kv_rd.client),
      .vdiv(vdiv.client)
  );

  // Case data. The bank is indexed by slot, and the query at X row row of
  // sequence seq sits at position last = row - seq C.
  int heads;
  int row;
  int last;
  int slot;
  bit backpressure;
  int seq;
  int c;
  bit batched;
  int bank_slots;
  int twin;
  longint case_cycles[$];
  int k_code[C_CAP][D_CAP];
  int v_code[C_CAP][D_CAP];
  int k_max[C_CAP][H_MAX];
  int v_max[C_CAP][H_MAX];
  int expected[D_CAP];
  logic [ACT_W-1:0] a_mem[SLOTS][D_CAP];
  bit written[D_WORDS];
  int writes;
  int checks;
  int twin_checks;
  longint cycle;

  // Read models: responses in order after a random delay
  typedef struct {
    longint due;
    logic [ATT_LANES-1:0][CODE_W-1:0] code;
    logic [ATT_HEADS-1:0][AMAX_W-1:0] amax;
  } kv_rsp_t;

  typedef struct {
    longint due;
    logic [LANES-1:0][ACT_W-1:0] data;
  } vec_rsp_t;

  typedef struct {
    longint due;
    logic [LANES-1:0][ACT_W-1:0] quo;
    logic [15:0] tag;
    logic last;
  } div_rsp_t;

  kv_rsp_t  kv_queue [$];
  vec_rsp_t vec_queue[$];
  div_rsp_t div_queue[$];
  longint   kv_due;
  longint   vec_due;
  longint   div_due;
  longint   divisor;

  function automatic longint round_div(input longint num, input longint den);
    longint mag;
    longint quo;
    longint rem;
    mag = (num < 0) ? -num : num;
    quo = mag / den;
    rem = mag % den;
    if (2 * rem > den || (2 * rem == den && quo[0])) quo++;
    return (num < 0) ? -quo : quo;
  endfunction

  function automatic longint saturate(input longint value);
    if (value > ACT_MAX) return ACT_MAX;
    if (value < ACT_MIN) return ACT_MIN;
    return value;
  endfunction

  function automatic bit chance(input int percent);
    return !backpressure || ($urandom_range(0, 99) < percent);
  endfunction

  function automatic longint next_due(input longint previous);
    longint due;
    due = cycle + (backpressure ? $urandom_range(1, 5) : 1);
    return (due > previous) ? due : previous;
  endfunction

  int vector_beat;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      kv_rd.req_ready <= 1'b0;
      kv_rd.rsp_valid <= 1'b0;
      vec_rd.req_ready <= 1'b0;
      vec_rd.rsp_valid <= 1'b0;
      vec_wr.ready <= 1'b0;
      vdiv.req_ready <= 1'b0;
      vdiv.rsp_valid <= 1'b0;
      kv_due <= 0;
      vec_due <= 0;
      div_due <= 0;
      vector_beat <= 0;
    end else if (job.flush) begin
      vector_beat <= 0;
      // The other units drop their work on a flush as well
      kv_queue.delete();
      vec_queue.delete();
      div_queue.delete();
      kv_rd.rsp_valid  <= 1'b0;
      vec_rd.rsp_valid <= 1'b0;
      vdiv.rsp_valid   <= 1'b0;
    end else begin
      // K/V lines
      if (kv_rd.req_valid && kv_rd.req_ready) begin
        kv_rsp_t rsp;
        int pos;
        int group;
        pos   = int'(kv_rd.req_pos);
        group = int'(kv_rd.req_group);
        if (pos < seq * c || pos > row || pos >= bank_slots || group * ATT_HEADS >= heads) begin
          $fatal(1, "kv_rd of slot %0d group %0d outside the case", pos, group);
        end
        for (int i = 0; i < ATT_LANES; i++) begin
          rsp.code[i] = CODE_W'(kv_rd.req_is_v ? v_code[pos][ATT_LANES*group+i] :
                                                 k_code[pos][ATT_LANES*group+i]);
        end
        for (int h = 0; h < ATT_HEADS; h++) begin
          rsp.amax[h] = AMAX_W'(kv_rd.req_is_v ? v_max[pos][ATT_HEADS*group+h] :
                                                 k_max[pos][ATT_HEADS*group+h]);
        end
        rsp.due = next_due(kv_due);
        kv_due <= rsp.due;
        kv_queue.push_back(rsp);
      end
      kv_rd.req_ready <= chance(80);
      kv_rd.rsp_valid <= 1'b0;
      if (kv_queue.size() != 0 && kv_queue[0].due <= cycle) begin
        kv_rd.rsp_valid <= 1'b1;
        kv_rd.rsp_code  <= kv_queue[0].code;
        kv_rd.rsp_amax  <= kv_queue[0].amax;
        void'(kv_queue.pop_front());
      end

      // A buffer reads
      if (vec_rd.req_valid && vec_rd.req_ready) begin
        vec_rsp_t rsp;
        if (vec_rd.req_region != VREG_A || int'(vec_rd.req_row) != slot) begin
          $fatal(1, "Q read outside the query slot");
        end
        for (int i = 0; i < LANES; i++) rsp.data[i] = a_mem[slot][LANES*vec_rd.req_word+i];
        rsp.due = next_due(vec_due);
        vec_due <= rsp.due;
        vec_queue.push_back(rsp);
      end
      vec_rd.req_ready <= chance(70);
      vec_rd.rsp_valid <= 1'b0;
      if (vec_queue.size() != 0 && vec_queue[0].due <= cycle) begin
        vec_rd.rsp_valid <= 1'b1;
        vec_rd.rsp_data  <= vec_queue[0].data;
        void'(vec_queue.pop_front());
      end

      // A buffer writes
      if (vec_wr.valid && vec_wr.ready) begin
        int word;
        word = int'(vec_wr.word);
        if (vec_wr.region != VREG_A || int'(vec_wr.row) != slot) begin
          $fatal(1, "result written outside the query slot");
        end
        if (word >= 4 * heads || written[word]) begin
          $fatal(1, "result word %0d written twice or beyond the heads", word);
        end
        written[word] <= 1'b1;
        writes <= writes + 1;
        for (int i = 0; i < LANES; i++) a_mem[slot][LANES*word+i] <= vec_wr.data[i];
      end
      vec_wr.ready <= chance(60);

      // Divider: S(R(num, den)) for every lane
      if (vdiv.req_valid && vdiv.req_ready) begin
        div_rsp_t rsp;
        longint   den;
        // One head is one vector of four beats, from first to last
        if (vdiv.req_first != (vector_beat == 0) || vdiv.req_last != (vector_beat == 3)) begin
          $fatal(1, "divider vector framing: first %0b last %0b on beat %0d", vdiv.req_first,
                 vdiv.req_last, vector_beat);
        end
        vector_beat <= (vector_beat == 3) ? 0 : vector_beat + 1;
        den = vdiv.req_first ? longint'(vdiv.req_den) : divisor;
        if (vdiv.req_first) divisor <= den;
        if (den < 65536) $fatal(1, "softmax denominator %0d below 65536", den);
        for (int i = 0; i < LANES; i++) begin
          rsp.quo[i] = ACT_W'(saturate(round_div(longint'($signed(vdiv.req_num[i])), den)));
        end
        rsp.tag  = vdiv.req_tag;
        rsp.last = vdiv.req_last;
        rsp.due  = next_due(div_due) + 2;
        div_due <= rsp.due;
        div_queue.push_back(rsp);
      end
      vdiv.req_ready <= chance(50);
      if (vdiv.rsp_valid && vdiv.rsp_ready) begin
        void'(div_queue.pop_front());
      end
      vdiv.rsp_valid <= 1'b0;
      if (div_queue.size() != 0 && div_queue[0].due <= cycle && chance(70)) begin
        vdiv.rsp_valid <= 1'b1;
        vdiv.rsp_quo   <= div_queue[0].quo;
        vdiv.rsp_tag   <= div_queue[0].tag;
        vdiv.rsp_last  <= div_queue[0].last;
      end else if (vdiv.rsp_valid && !vdiv.rsp_ready) begin
        vdiv.rsp_valid <= 1'b1;
      end
    end
  end

  // Vector files
  int cases_file;
  int exp_file;
  int case_count;
  int value;
  int status;

  task automatic read_int(input int file, output int result);
    status = $fscanf(file, "%d", result);
    if (status != 1) $fatal(1, "vector file ended early");
  endtask

  task automatic load_case();
    int bp;
    int flag;
    read_int(cases_file, heads);
    read_int(cases_file, row);
    read_int(cases_file, slot);
    read_int(cases_file, bp);
    read_int(cases_file, seq);
    read_int(cases_file, c);
    read_int(cases_file, flag);
    read_int(cases_file, bank_slots);
    read_int(cases_file, twin);
    backpressure = (bp != 0);
    batched = (flag != 0);
    last = row - seq * c;
    if (last < 0 || last >= c || bank_slots > C_CAP) $fatal(1, "case outside the bank");
    for (int i = 0; i < D_CAP; i++) begin
      read_int(cases_file, value);
      a_mem[slot][i] = ACT_W'(value);
    end
    for (int p = 0; p < bank_slots; p++)
      for (int i = 0; i < D_CAP; i++) read_int(cases_file, k_code[p][i]);
    for (int p = 0; p < bank_slots; p++)
      for (int i = 0; i < D_CAP; i++) read_int(cases_file, v_code[p][i]);
    for (int p = 0; p < bank_slots; p++)
      for (int h = 0; h < H_MAX; h++) read_int(cases_file, k_max[p][h]);
    for (int p = 0; p < bank_slots; p++)
      for (int h = 0; h < H_MAX; h++) read_int(cases_file, v_max[p][h]);
    for (int i = 0; i < HEAD_DIM * heads; i++) read_int(cases_file, expected[i]);
  endtask

  // Table load with foreign entries mixed in, which sn_att must ignore
  task automatic load_table();
    for (int j = 0; j < TABLE_ENTRIES; j++) begin
      read_int(exp_file, value);
      tbl.valid <= 1'b1;
      tbl.id <= TBL_EXP;
      tbl.index <= TBL_INDEX_W'(j);
      tbl.data <= 32'(value) | 32'hfffe_0000;
      @(posedge clk);
      tbl.valid <= 1'b1;
      tbl.id <= TBL_SIGMOID;
      tbl.index <= TBL_INDEX_W'(j);
      tbl.data <= $urandom;
      @(posedge clk);
    end
    tbl.valid <= 1'b0;
  endtask

  task automatic run_case(input int index);
    longint start;
    logic [ACT_W-1:0] original[D_CAP];
    for (int i = 0; i < D_CAP; i++) original[i] = a_mem[slot][i];
    for (int w = 0; w < D_WORDS; w++) written[w] = 0;
    writes = 0;
    job.job.heads <= (HEAD_W + 1)'(heads);
    job.job.c <= COUNT_W'(c);
    job.job.batched <= batched;
    @(posedge clk);
    op.valid <= 1'b1;
    op.op <= '0;
    op.op.kind <= OP_ATTEND;
    op.op.row <= POS_W'(row);
    op.op.seq <= 1'(seq);
    op.op.slot <= SLOT_W'(slot);
    @(posedge clk);
    while (!op.ready) @(posedge clk);
    start = cycle;
    op.valid <= 1'b0;
    @(posedge clk);
    while (!op.done) begin
      if (cycle - start > 100000) $fatal(1, "case %0d: no done", index);
      @(posedge clk);
    end
    if (writes != 4 * heads) begin
      $fatal(1, "case %0d: done after %0d of %0d writes", index, writes, 4 * heads);
    end
    for (int i = 0; i < D_CAP; i++) begin
      logic [ACT_W-1:0] want;
      want = (i < HEAD_DIM * heads) ? ACT_W'(expected[i]) : original[i];
      if (a_mem[slot][i] !== want) begin
        $fatal(1, "case %0d: value %0d is %0d, expected %0d", index, i, $signed(a_mem[slot][i]),
               $signed(want));
      end
      checks++;
    end
    $display("case %0d: H=%0d p=%0d row=%0d seq=%0d C=%0d slot=%0d backpressure=%0b, %0d cycles",
             index, heads, last, row, seq, c, slot, backpressure, cycle - start);
    case_cycles.push_back(cycle - start);
    if (twin >= 0) begin
      if (backpressure || twin >= index || case_cycles[twin] != cycle - start) begin
        $fatal(1, "case %0d: %0d cycles, its twin case %0d took %0d", index, cycle - start, twin,
               case_cycles[twin]);
      end
      twin_checks++;
    end
    if (!backpressure && heads == H_MAX && last == C_CAP - 1 && cycle - start > CYCLE_LIMIT) begin
      $fatal(1, "case %0d: %0d cycles, over the %0d-cycle budget", index, cycle - start,
             CYCLE_LIMIT);
    end
  endtask

  // Flush in mid-operation, then the case must still run clean
  task automatic flush_during(input int wait_cycles);
    job.job.heads <= (HEAD_W + 1)'(heads);
    job.job.c <= COUNT_W'(c);
    job.job.batched <= batched;
    op.valid <= 1'b1;
    op.op <= '0;
    op.op.kind <= OP_ATTEND;
    op.op.row <= POS_W'(row);
    op.op.seq <= 1'(seq);
    op.op.slot <= SLOT_W'(slot);
    @(posedge clk);
    while (!op.ready) @(posedge clk);
    op.valid <= 1'b0;
    repeat (wait_cycles) @(posedge clk);
    job.flush <= 1'b1;
    @(posedge clk);
    job.flush <= 1'b0;
    repeat (20) @(posedge clk);
    if (!op.ready) $fatal(1, "not idle after flush");
  endtask

  `include "sn_tb_seed.sv"

  initial begin
    string dir;
    seed_random(1);
    if (!$value$plusargs("vectors=%s", dir)) dir = ".";
    cases_file = $fopen({dir, "/cases.txt"}, "r");
    exp_file   = $fopen({dir, "/exp.txt"}, "r");
    if (cases_file == 0 || exp_file == 0) $fatal(1, "vector files missing in %s", dir);
    checks = 0;
    twin_checks = 0;
    cycle = 0;
    backpressure = 1;
    job.job = '0;
    job.flush = 1'b0;
    op.valid = 1'b0;
    op.op = '0;
    tbl.valid = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    load_table();
    read_int(cases_file, case_count);
    for (int index = 0; index < case_count; index++) begin
      load_case();
      if (index == 1) begin
        logic [ACT_W-1:0] keep[D_CAP];
        for (int i = 0; i < D_CAP; i++) keep[i] = a_mem[slot][i];
        flush_during(40);
        // A flushed run may already have written results, so put Q back
        for (int i = 0; i < D_CAP; i++) a_mem[slot][i] = keep[i];
      end
      run_case(index);
    end
    if (checks == 0 || twin_checks == 0) $fatal(1, "no checks ran");
    $display("%0d values checked, %0d cycle counts against their twins", checks, twin_checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
