// Unit testbench for sn_rope
module tb_rope;
  import sn_pkg::*;

  logic clk;
  logic rst_n;
  int   checks;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  sn_job_if job ();
  sn_tbl_if tbl ();
  sn_epi_if epi_in ();
  sn_epi_if epi_out ();

  sn_rope u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .job(job.unit),
      .tbl(tbl.owner),
      .epi_in(epi_in.sink),
      .epi_out(epi_out.source)
  );

  function automatic longint ref_r(longint n, longint d);
    longint a;
    longint q;
    longint r;
    a = (n < 0) ? -n : n;
    q = a / d;
    r = a % d;
    if ((2 * r > d) || ((2 * r == d) && (q % 2 == 1))) q++;
    return (n < 0) ? -q : q;
  endfunction

  function automatic longint ref_s(longint n);
    if (n > 524287) return 524287;
    if (n < -524288) return -524288;
    return n;
  endfunction

  function automatic longint sext(longint v, int w);
    return (v <<< (64 - w)) >>> (64 - w);
  endfunction

  logic [16:0] cos_raw[P_ROPE_MAX*ROPE_PAIRS];
  logic [16:0] sin_raw[P_ROPE_MAX*ROPE_PAIRS];

  typedef struct {
    longint value[LANES];
    int row;
    bit seq;
    int slot;
    int col;
    int matrix;
    int layer;
    longint amax;
    bit last;
  } beat_t;

  beat_t expect_q[$];
  int rotated_beats;
  int passed_beats;
  int seq1_rotated_beats;

  task automatic drive(beat_t beat);
    while ($urandom_range(99) < 12) @(negedge clk);
    for (int lane = 0; lane < LANES; lane++) epi_in.beat.value[lane] = ACT_W'(beat.value[lane]);
    epi_in.beat.tags.row = POS_W'(beat.row);
    epi_in.beat.tags.seq = beat.seq;
    epi_in.beat.tags.slot = SLOT_W'(beat.slot);
    epi_in.beat.tags.col = FDIM_W'(beat.col);
    epi_in.beat.tags.matrix = matrix_e'(beat.matrix);
    epi_in.beat.tags.layer = LAYER_W'(beat.layer);
    epi_in.beat.tags.amax = AMAX_W'(beat.amax);
    epi_in.beat.tags.last = beat.last;
    epi_in.valid = 1'b1;
    #1;
    while (!epi_in.ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    epi_in.valid = 1'b0;
  endtask

  function automatic longint pick_value(int kind);
    case (kind)
      0: return ($urandom_range(1) == 1) ? 524287 : -524288;
      1: return $urandom_range(40) - 20;
      default: return sext($urandom, 20);
    endcase
  endfunction

  // X row of a beat: any row outside a batched job, otherwise a row of
  // either sequence, at position row - seq C
  int c;
  bit batched;

  function automatic void pick_row(output int row, output bit seq);
    if (!batched) begin
      row = $urandom_range(255);
      seq = 1'b0;
    end else begin
      seq = 1'($urandom_range(1));
      row = int'(seq) * c + $urandom_range(c - 1);
    end
  endfunction

  task automatic send_head(bit last);
    beat_t beats[4];
    longint x[32];
    int row;
    int position;
    bit seq;
    int kind;
    pick_row(row, seq);
    position = row - int'(seq) * c;
    kind = $urandom_range(3);
    for (int i = 0; i < 32; i++) x[i] = pick_value(kind);
    for (int word = 0; word < 4; word++) begin
      beats[word].row = row;
      beats[word].seq = seq;
      beats[word].slot = $urandom_range(63);
      beats[word].col = 32 * $urandom_range(15) + 8 * word;
      beats[word].matrix = ($urandom_range(1) == 1) ? MAT_Q : MAT_K;
      beats[word].layer = $urandom_range(11);
      beats[word].amax = $urandom_range(524288);
      beats[word].last = last && (word == 3);
      for (int lane = 0; lane < LANES; lane++) beats[word].value[lane] = x[8*word+lane];
    end
    for (int word = 1; word < 4; word++) begin
      beats[word].matrix = beats[0].matrix;
      beats[word].col = beats[0].col + 8 * word;
    end
    for (int word = 0; word < 4; word++) begin
      beat_t want;
      want = beats[word];
      for (int lane = 0; lane < LANES; lane++) begin
        int i;
        longint a;
        longint b;
        longint co;
        longint si;
        i = (8 * word + lane) % 16;
        a = x[i];
        b = x[i+16];
        co = sext(longint'(cos_raw[16*position+i]), 17);
        si = sext(longint'(sin_raw[16*position+i]), 17);
        want.value[lane] = (word < 2) ? ref_s(ref_r(a * co - b * si, 32768)) :
            ref_s(ref_r(b * co + a * si, 32768));
      end
      expect_q.push_back(want);
    end
    for (int word = 0; word < 4; word++) drive(beats[word]);
  endtask

  task automatic send_pass(bit last);
    beat_t beat;
    pick_row(beat.row, beat.seq);
    beat.slot = $urandom_range(63);
    beat.col = 8 * $urandom_range(171);
    beat.matrix = 2 + $urandom_range(4);
    beat.layer = $urandom_range(11);
    beat.amax = $urandom_range(524288);
    beat.last = last;
    for (int lane = 0; lane < LANES; lane++) beat.value[lane] = sext($urandom, 20);
    expect_q.push_back(beat);
    drive(beat);
  endtask

  initial begin
    epi_out.ready = 1'b0;
    forever begin
      @(negedge clk);
      epi_out.ready = ($urandom_range(99) < 75);
    end
  end

  always @(posedge clk) begin
    if (rst_n && !job.flush && epi_out.valid && epi_out.ready) begin
      beat_t want;
      epi_tags_t tags;
      tags = epi_out.beat.tags;
      if (expect_q.size() == 0) $fatal(1, "unexpected beat");
      want = expect_q.pop_front();
      for (int lane = 0; lane < LANES; lane++) begin
        if (sext(longint'(epi_out.beat.value[lane]), 20) != want.value[lane])
          $fatal(
              1,
              "matrix %0d row %0d col %0d lane %0d got %0d want %0d",
              want.matrix,
              want.row,
              want.col,
              lane,
              sext(
                  longint'(epi_out.beat.value[lane]), 20
              ),
              want.value[lane]
          );
      end
      if (int'(tags.row) != want.row || tags.seq != want.seq || int'(tags.slot) != want.slot ||
          int'(tags.col) != want.col || int'(tags.matrix) != want.matrix ||
          int'(tags.layer) != want.layer || longint'(tags.amax) != want.amax ||
          tags.last != want.last)
        $fatal(1, "tags differ at row %0d col %0d", want.row, want.col);
      if (want.matrix inside {MAT_Q, MAT_K}) rotated_beats++;
      else passed_beats++;
      if (want.seq && (want.matrix inside {MAT_Q, MAT_K})) seq1_rotated_beats++;
      checks++;
    end
  end

  task automatic wait_drained();
    int guard;
    guard = 0;
    while (expect_q.size() != 0 && guard < 5000) begin
      @(negedge clk);
      guard++;
    end
    if (guard == 5000) $fatal(1, "output did not drain");
  endtask

  task automatic load(tbl_e id, ref logic [16:0] raw[P_ROPE_MAX*ROPE_PAIRS]);
    for (int index = 0; index < P_ROPE_MAX * ROPE_PAIRS; index++) begin
      @(negedge clk);
      tbl.valid = 1'b1;
      tbl.id = id;
      tbl.index = TBL_INDEX_W'(index);
      tbl.data = {{15{raw[index][16]}}, raw[index]};
    end
    @(negedge clk);
    tbl.valid = 1'b0;
  endtask

  string vectors;
  int batch_c[3] = '{128, 2, 62};

  `include "sn_tb_seed.sv"

  initial begin
    checks = 0;
    seed_random(1234);
    if (!$value$plusargs("vectors=%s", vectors)) vectors = ".";
    $readmemh({vectors, "/cos.hex"}, cos_raw);
    $readmemh({vectors, "/sin.hex"}, sin_raw);
    rst_n = 1'b0;
    job.flush = 1'b0;
    job.job = '0;
    c = 0;
    batched = 1'b0;
    tbl.valid = 1'b0;
    epi_in.valid = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    load(TBL_COS, cos_raw);
    load(TBL_SIN, sin_raw);

    for (int n = 0; n < 2500; n++) begin
      if (n % 6 == 5) begin
        for (int k = 0; k < 1 + n % 5; k++) send_pass(0);
      end else begin
        send_head(n % 13 == 12);
      end
    end
    wait_drained();

    // Flush with half a head inside, then a clean head
    begin
      beat_t beat;
      beat.row = 3;
      beat.slot = 1;
      beat.col = 0;
      beat.matrix = MAT_Q;
      beat.layer = 0;
      beat.amax = 9;
      beat.last = 0;
      for (int lane = 0; lane < LANES; lane++) beat.value[lane] = 1000;
      drive(beat);
      beat.col = 8;
      drive(beat);
    end
    job.flush = 1'b1;
    @(negedge clk);
    job.flush = 1'b0;
    for (int n = 0; n < 50; n++) send_head(n == 49);
    wait_drained();

    // Batched jobs, C at its largest, at its smallest and at an odd size
    foreach (batch_c[k]) begin
      c = batch_c[k];
      batched = 1'b1;
      job.job.c = COUNT_W'(c);
      job.job.batched = 1'b1;
      for (int n = 0; n < 400; n++) begin
        if (n % 7 == 3) send_pass(0);
        else send_head(n == 399);
      end
      wait_drained();
    end

    $display("%0d rotated and %0d passed beats checked, %0d rotated beats of sequence 1",
             rotated_beats, passed_beats, seq1_rotated_beats);
    if (seq1_rotated_beats == 0) $fatal(1, "no rotated beat of sequence 1");
    if (checks > 0) $display("TEST PASSED (%0d checks)", checks);
    $finish;
  end

endmodule
