// Unit testbench for sn_rnd and the shared rounding cores
module tb_rnd;
  import sn_pkg::*;

  logic clk;
  logic rst_n;
  int   checks;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Contract reference, on 64-bit integers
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

  function automatic longint rand64();
    return {$urandom, $urandom};
  endfunction

  function automatic longint sext(longint v, int w);
    return (v <<< (64 - w)) >>> (64 - w);
  endfunction

  // Power-of-two and divide-by-127 cores
  logic signed [39:0] p12_num;
  logic signed [28:0] p12_quo;
  logic signed [36:0] p15_num;
  logic signed [22:0] p15_quo;
  logic signed [36:0] p16_num;
  logic signed [21:0] p16_quo;
  logic signed [19:0] p1_num;
  logic signed [19:0] p1_quo;
  logic signed [43:0] d_num;
  logic signed [37:0] d_quo;
  logic signed [26:0] s_num;
  logic signed [20:0] s_quo;
  logic div_en;

  sn_rnd_pow2 #(
      .IN_W (40),
      .SHIFT(12)
  ) u_pow2_12 (
      .num(p12_num),
      .quo(p12_quo)
  );

  sn_rnd_pow2 #(
      .IN_W (37),
      .SHIFT(15)
  ) u_pow2_15 (
      .num(p15_num),
      .quo(p15_quo)
  );

  sn_rnd_pow2 #(
      .IN_W (37),
      .SHIFT(16)
  ) u_pow2_16 (
      .num(p16_num),
      .quo(p16_quo)
  );

  sn_rnd_pow2 #(
      .IN_W (20),
      .SHIFT(1)
  ) u_pow2_1 (
      .num(p1_num),
      .quo(p1_quo)
  );

  sn_rnd_div127 u_div127 (
      .clk(clk),
      .en (div_en),
      .num(d_num),
      .quo(d_quo)
  );

  sn_rnd_div127 #(
      .IN_W(27)
  ) u_div127_small (
      .clk(clk),
      .en (div_en),
      .num(s_num),
      .quo(s_quo)
  );

  task automatic check_pow2(longint n);
    p12_num = 40'(n);
    p15_num = 37'(n);
    p16_num = 37'(n);
    p1_num  = 20'(n);
    #1;
    if (longint'(p12_quo) != ref_r(sext(n, 40), 4096))
      $fatal(1, "pow2 12: R(%0d) got %0d", sext(n, 40), p12_quo);
    if (longint'(p15_quo) != ref_r(sext(n, 37), 32768))
      $fatal(1, "pow2 15: R(%0d) got %0d", sext(n, 37), p15_quo);
    if (longint'(p16_quo) != ref_r(sext(n, 37), 65536))
      $fatal(1, "pow2 16: R(%0d) got %0d", sext(n, 37), p16_quo);
    if (longint'(p1_quo) != ref_r(sext(n, 20), 2))
      $fatal(1, "pow2 1: R(%0d) got %0d", sext(n, 20), p1_quo);
    checks += 4;
  endtask

  task automatic test_pow2();
    longint q;
    for (int i = 0; i < 3000; i++) begin
      q = rand64() >>> (34 + i % 30);
      for (int delta = -2; delta <= 2; delta++) begin
        check_pow2(q * 4096 + 2048 + delta);
        check_pow2(-(q * 4096 + 2048 + delta));
        check_pow2(q * 32768 + 16384 + delta);
        check_pow2(-(q * 32768 + 16384 + delta));
        check_pow2(q * 65536 + 32768 + delta);
        check_pow2(-(q * 65536 + 32768 + delta));
        check_pow2(q * 2 + 1 + delta);
        check_pow2(-(q * 2 + 1 + delta));
      end
    end
    for (int i = 0; i < 40000; i++) check_pow2(rand64());
    check_pow2(-(64'sd1 <<< 39));
    check_pow2((64'sd1 <<< 39) - 1);
    check_pow2(-(64'sd1 <<< 36));
    check_pow2((64'sd1 <<< 36) - 1);
    $display("pow2 cores done");
  endtask

  // The divide-by-127 pipelines get one number per cycle, with gaps on en
  longint div_sent[$];

  task automatic push_div(longint n);
    d_num  = 44'(n);
    s_num  = 27'(n);
    div_en = 1'b1;
    div_sent.push_back(n);
    @(posedge clk);
    #1;
    if (div_sent.size() >= 3) begin
      longint old;
      old = div_sent.pop_front();
      if (longint'(d_quo) != ref_r(sext(old, 44), 127))
        $fatal(1, "div127: R(%0d) got %0d", sext(old, 44), d_quo);
      if (longint'(s_quo) != ref_r(sext(old, 27), 127))
        $fatal(1, "div127 small: R(%0d) got %0d", sext(old, 27), s_quo);
      checks += 2;
    end
    if ($urandom_range(7) == 0) begin
      div_en = 1'b0;
      d_num  = 44'(rand64());
      @(posedge clk);
      #1;
    end
  endtask

  task automatic test_div127();
    longint q;
    div_en = 1'b0;
    for (int i = 0; i < 4000; i++) begin
      q = rand64() >>> (28 + i % 36);
      if (q < 0) q = -q;
      for (int delta = -2; delta <= 3; delta++) begin
        push_div(q * 127 + 63 + delta);
        push_div(-(q * 127 + 63 + delta));
      end
    end
    for (int i = 0; i < 30000; i++) push_div(rand64());
    push_div(-(64'sd1 <<< 43));
    push_div((64'sd1 <<< 43) - 1);
    push_div(-(64'sd1 <<< 26));
    push_div((64'sd1 <<< 26) - 1);
    for (int i = 0; i < 4; i++) push_div(0);
    div_en = 1'b0;
    $display("div127 cores done");
  endtask

  // sn_rnd
  sn_job_if job ();
  sn_tbl_if tbl ();
  sn_epi_if epi_in ();
  sn_epi_if epi_scaled ();
  sn_epi_if epi_rotated ();
  sn_epi_if epi_out ();
  sn_kv_wr_if kv_wr ();
  sn_vdiv_if vdiv_nrm ();
  sn_vdiv_if vdiv_att ();

  sn_rnd u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .job(job.unit),
      .tbl(tbl.owner),
      .epi_in(epi_in.sink),
      .epi_scaled(epi_scaled.source),
      .epi_rotated(epi_rotated.sink),
      .epi_out(epi_out.source),
      .kv_wr(kv_wr.source),
      .vdiv_nrm(vdiv_nrm.divider),
      .vdiv_att(vdiv_att.divider)
  );

  longint alpha_table[L_MAX*7];

  task automatic load_alpha();
    for (int index = 0; index < L_MAX * 7; index++) begin
      case (index % 9)
        0: alpha_table[index] = 262143;
        1: alpha_table[index] = 127;
        2: alpha_table[index] = 0;
        default: alpha_table[index] = $urandom_range(262143);
      endcase
      @(negedge clk);
      tbl.valid = 1'b1;
      tbl.id = TBL_ALPHA;
      tbl.index = TBL_INDEX_W'(index);
      tbl.data = {14'h3fff, 18'(alpha_table[index])};
    end
    @(negedge clk);
    tbl.valid = 1'b1;
    tbl.id = TBL_SIGMOID;
    tbl.index = 13'd3;
    tbl.data = '1;
    @(negedge clk);
    tbl.valid = 1'b0;
  endtask

  typedef struct {
    longint value[LANES];
    int row;
    int slot;
    int col;
    int matrix;
    int layer;
    longint amax;
    bit last;
  } beat_t;

  function automatic beat_t read_epi(virtual sn_epi_if bus);
    beat_t beat;
    for (int lane = 0; lane < LANES; lane++)
    beat.value[lane] = sext(longint'(bus.beat.value[lane]), 20);
    beat.row = int'(bus.beat.tags.row);
    beat.slot = int'(bus.beat.tags.slot);
    beat.col = int'(bus.beat.tags.col);
    beat.matrix = int'(bus.beat.tags.matrix);
    beat.layer = int'(bus.beat.tags.layer);
    beat.amax = longint'(bus.beat.tags.amax);
    beat.last = bus.beat.tags.last;
    return beat;
  endfunction

  task automatic drive_epi(virtual sn_epi_if bus, beat_t beat, int idle_percent);
    while ($urandom_range(99) < idle_percent) @(negedge clk);
    for (int lane = 0; lane < LANES; lane++) bus.beat.value[lane] = ACT_W'(beat.value[lane]);
    bus.beat.tags.row = POS_W'(beat.row);
    bus.beat.tags.slot = SLOT_W'(beat.slot);
    bus.beat.tags.col = FDIM_W'(beat.col);
    bus.beat.tags.matrix = matrix_e'(beat.matrix);
    bus.beat.tags.layer = LAYER_W'(beat.layer);
    bus.beat.tags.amax = AMAX_W'(beat.amax);
    bus.beat.tags.last = beat.last;
    bus.valid = 1'b1;
    #1;
    while (!bus.ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    bus.valid = 1'b0;
    for (int lane = 0; lane < LANES; lane++) bus.beat.value[lane] = ACT_W'($urandom);
  endtask

  function automatic bit same_tags(beat_t got, beat_t want);
    return got.row == want.row && got.slot == want.slot && got.col == want.col &&
        got.matrix == want.matrix && got.layer == want.layer && got.amax == want.amax &&
        got.last == want.last;
  endfunction

  // Scale stage
  beat_t scale_expect[$];
  int scale_beats;
  bit scale_done;

  task automatic test_scale();
    beat_t beat;
    beat_t want;
    int index;
    for (int n = 0; n < 3000; n++) begin
      beat.row = $urandom_range(255);
      beat.slot = $urandom_range(63);
      beat.col = 8 * $urandom_range(171);
      beat.layer = $urandom_range(L_MAX - 1);
      beat.matrix = $urandom_range(6);
      beat.last = (n % 50 == 49);
      index = 7 * beat.layer + beat.matrix;
      case (n % 5)
        0: beat.amax = 524288;
        1: beat.amax = 1 << 17;
        2: beat.amax = 1;
        default: beat.amax = $urandom_range(524288, 1);
      endcase
      for (int lane = 0; lane < LANES; lane++) begin
        case ($urandom_range(
            5
        ))
          0: beat.value[lane] = 174752;
          1: beat.value[lane] = -174752;
          2: beat.value[lane] = 2 * $urandom_range(87376) + 1 - 174752;
          3: beat.value[lane] = $urandom_range(20) - 10;
          default: beat.value[lane] = $urandom_range(349504) - 174752;
        endcase
      end
      want = beat;
      for (int lane = 0; lane < LANES; lane++) begin
        want.value[lane] =
            ref_s(ref_r(beat.value[lane] * beat.amax * alpha_table[index], 127 * 262144));
      end
      scale_expect.push_back(want);
      drive_epi(epi_in, beat, 20);
    end
  endtask

  initial begin
    epi_scaled.ready = 1'b0;
    forever begin
      @(negedge clk);
      epi_scaled.ready = ($urandom_range(99) < 70);
    end
  end

  always @(posedge clk) begin
    if (rst_n && !job.flush && epi_scaled.valid && epi_scaled.ready) begin
      beat_t got;
      beat_t want;
      got = read_epi(epi_scaled);
      if (scale_expect.size() == 0) $fatal(1, "scale: unexpected beat");
      want = scale_expect.pop_front();
      for (int lane = 0; lane < LANES; lane++) begin
        if (got.value[lane] != want.value[lane])
          $fatal(1, "scale: lane %0d got %0d want %0d", lane, got.value[lane], want.value[lane]);
      end
      if (!same_tags(got, want)) $fatal(1, "scale: tags differ");
      scale_beats++;
      checks++;
    end
  end

  // Quantize stage
  beat_t quant_expect[$];
  int kv_beats;
  int pass_beats;

  task automatic send_head(int kind, bit last);
    beat_t beats[4];
    longint m;
    longint unit_value;
    int row;
    int head;
    bit is_v;
    row = $urandom_range(255);
    head = $urandom_range(15);
    is_v = $urandom_range(1);
    unit_value = $urandom_range(2000, 1);
    for (int word = 0; word < 4; word++) begin
      beats[word].row = row;
      beats[word].slot = $urandom_range(63);
      beats[word].col = 32 * head + 8 * word;
      beats[word].matrix = is_v ? MAT_V : MAT_K;
      beats[word].layer = $urandom_range(L_MAX - 1);
      beats[word].amax = $urandom_range(524288);
      beats[word].last = last && (word == 3);
      for (int lane = 0; lane < LANES; lane++) begin
        case (kind)
          0: beats[word].value[lane] = 0;
          1: beats[word].value[lane] = ($urandom_range(1) == 1) ? -524288 : 524287;
          2:
          beats[word].value[lane] = unit_value * (2 * $urandom_range(60) + 1) *
              (($urandom_range(1) == 1) ? -1 : 1);
          3: beats[word].value[lane] = $urandom_range(6) - 3;
          default: beats[word].value[lane] = sext($urandom, 20) >>> $urandom_range(19);
        endcase
      end
    end
    if (kind == 2) beats[$urandom_range(3)].value[$urandom_range(7)] = 254 * unit_value;
    if (kind == 1) beats[1].value[2] = -524288;
    m = 1;
    for (int word = 0; word < 4; word++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        longint mag;
        mag = (beats[word].value[lane] < 0) ? -beats[word].value[lane] : beats[word].value[lane];
        if (mag > m) m = mag;
      end
    end
    for (int word = 0; word < 4; word++) begin
      beat_t want;
      want = beats[word];
      want.amax = m;
      for (int lane = 0; lane < LANES; lane++) begin
        want.value[lane] = ref_r(127 * beats[word].value[lane], m);
      end
      quant_expect.push_back(want);
    end
    for (int word = 0; word < 4; word++) drive_epi(epi_rotated, beats[word], 10);
  endtask

  task automatic send_pass(bit last);
    beat_t beat;
    beat.row = $urandom_range(255);
    beat.slot = $urandom_range(63);
    beat.col = 8 * $urandom_range(171);
    beat.matrix = ($urandom_range(1) == 1) ? MAT_Q : 3 + $urandom_range(3);
    beat.layer = $urandom_range(L_MAX - 1);
    beat.amax = $urandom_range(524288);
    beat.last = last;
    for (int lane = 0; lane < LANES; lane++) beat.value[lane] = sext($urandom, 20);
    quant_expect.push_back(beat);
    drive_epi(epi_rotated, beat, 10);
  endtask

  task automatic test_quant();
    for (int n = 0; n < 1500; n++) begin
      if (n % 7 == 6) begin
        for (int k = 0; k < 4; k++) send_pass(k == 3);
      end else begin
        send_head(n % 5, n % 11 == 10);
      end
    end
  endtask

  initial begin
    kv_wr.ready   = 1'b0;
    epi_out.ready = 1'b0;
    forever begin
      @(negedge clk);
      kv_wr.ready   = ($urandom_range(99) < 75);
      epi_out.ready = ($urandom_range(99) < 75);
    end
  end

  always @(posedge clk) begin
    if (rst_n && !job.flush && kv_wr.valid && kv_wr.ready) begin
      beat_t want;
      if (quant_expect.size() == 0) $fatal(1, "quant: unexpected K/V beat");
      want = quant_expect.pop_front();
      if (!(want.matrix inside {MAT_K, MAT_V})) $fatal(1, "quant: K/V beat out of order");
      for (int lane = 0; lane < LANES; lane++) begin
        if (sext(longint'(kv_wr.code[lane]), 8) != want.value[lane])
          $fatal(
              1,
              "quant: lane %0d code %0d want %0d",
              lane,
              $signed(
                  kv_wr.code[lane]
              ),
              want.value[lane]
          );
      end
      if (kv_wr.is_v != (want.matrix == MAT_V) || int'(kv_wr.pos) != want.row ||
          int'(kv_wr.head) != want.col / 32 || int'(kv_wr.word) != (want.col / 8) % 4 ||
          longint'(kv_wr.amax) != want.amax || kv_wr.last != want.last)
        $fatal(1, "quant: K/V fields differ (amax %0d want %0d)", kv_wr.amax, want.amax);
      kv_beats++;
      checks++;
    end
    if (rst_n && !job.flush && epi_out.valid && epi_out.ready) begin
      beat_t got;
      beat_t want;
      got = read_epi(epi_out);
      if (quant_expect.size() == 0) $fatal(1, "quant: unexpected pass beat");
      want = quant_expect.pop_front();
      for (int lane = 0; lane < LANES; lane++) begin
        if (got.value[lane] != want.value[lane]) $fatal(1, "quant: pass value differs");
      end
      if (!same_tags(got, want)) $fatal(1, "quant: pass tags differ");
      pass_beats++;
      checks++;
    end
  end

  // Vector divider, two clients
  typedef struct {
    longint quo[LANES];
    longint num[LANES];
    longint den;
    int tag;
    bit last;
  } vdiv_rsp_t;

  vdiv_rsp_t nrm_expect[$];
  vdiv_rsp_t att_expect[$];
  int nrm_rsps;
  int att_rsps;
  longint den_list[7] = '{1, 2, 3, 127, 65536, 1 << 24, (1 << 25) - 1};

  function automatic longint pick_num(longint den);
    longint q;
    case ($urandom_range(
        6
    ))
      0: return (64'sd1 <<< 43) - 1;
      1: return -(64'sd1 <<< 43);
      2: return sext(rand64(), 44);
      3: begin
        q = $urandom_range(600000);
        return q * den + den / 2;
      end
      4: begin
        q = $urandom_range(600000);
        return -(q * den + den / 2);
      end
      default: begin
        q = $urandom_range(1100000) - 550000;
        return sext(q * den + sext(rand64(), 64) % den, 44);
      end
    endcase
  endfunction

  task automatic send_vector(virtual sn_vdiv_if bus, ref vdiv_rsp_t expect_q[$], input int beats,
                             int tag_base);
    longint den;
    longint num;
    vdiv_rsp_t want;
    den = ($urandom_range(2) == 0) ? $urandom_range(33554431, 1) : den_list[$urandom_range(6)];
    for (int b = 0; b < beats; b++) begin
      while ($urandom_range(99) < 15) @(negedge clk);
      for (int lane = 0; lane < LANES; lane++) begin
        num = sext(pick_num(den), 44);
        bus.req_num[lane] = DIV_NUM_W'(num);
        want.quo[lane] = ref_s(ref_r(num, den));
        want.num[lane] = num;
        want.den = den;
      end
      want.tag = (tag_base + b) & 16'hffff;
      want.last = (b == beats - 1);
      bus.req_den = (b == 0) ? DIV_DEN_W'(den) : DIV_DEN_W'($urandom);
      bus.req_first = (b == 0);
      bus.req_last = want.last;
      bus.req_tag = 16'(want.tag);
      bus.req_valid = 1'b1;
      expect_q.push_back(want);
      #1;
      while (!bus.req_ready) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
      bus.req_valid = 1'b0;
    end
  endtask

  task automatic run_client(virtual sn_vdiv_if bus, ref vdiv_rsp_t expect_q[$], input int vectors,
                            int seed_tag);
    for (int v = 0; v < vectors; v++) begin
      send_vector(bus, expect_q, $urandom_range(12, 1), seed_tag + 64 * v);
      repeat ($urandom_range(6)) @(negedge clk);
    end
  endtask

  initial begin
    vdiv_nrm.rsp_ready = 1'b0;
    vdiv_att.rsp_ready = 1'b0;
    forever begin
      @(negedge clk);
      vdiv_nrm.rsp_ready = ($urandom_range(99) < 70);
      vdiv_att.rsp_ready = ($urandom_range(99) < 60);
    end
  end

  task automatic check_rsp(virtual sn_vdiv_if bus, ref vdiv_rsp_t expect_q[$], input string name);
    vdiv_rsp_t want;
    if (expect_q.size() == 0) $fatal(1, "vdiv %s: unexpected response", name);
    want = expect_q.pop_front();
    for (int lane = 0; lane < LANES; lane++) begin
      if (sext(longint'(bus.rsp_quo[lane]), 20) != want.quo[lane])
        $fatal(
            1,
            "vdiv %s: lane %0d R(%0d, %0d) got %0d want %0d",
            name,
            lane,
            want.num[lane],
            want.den,
            sext(
                longint'(bus.rsp_quo[lane]), 20
            ),
            want.quo[lane]
        );
    end
    if (int'(bus.rsp_tag) != want.tag || bus.rsp_last != want.last)
      $fatal(1, "vdiv %s: tag or last differs", name);
    checks++;
  endtask

  always @(posedge clk) begin
    if (rst_n && !job.flush && vdiv_nrm.rsp_valid && vdiv_nrm.rsp_ready) begin
      check_rsp(vdiv_nrm, nrm_expect, "nrm");
      nrm_rsps++;
    end
    if (rst_n && !job.flush && vdiv_att.rsp_valid && vdiv_att.rsp_ready) begin
      check_rsp(vdiv_att, att_expect, "att");
      att_rsps++;
    end
  end

  task automatic reset_all();
    rst_n = 1'b0;
    job.flush = 1'b0;
    job.job = '0;
    tbl.valid = 1'b0;
    tbl.id = TBL_EXP;
    tbl.index = '0;
    tbl.data = '0;
    epi_in.valid = 1'b0;
    epi_rotated.valid = 1'b0;
    vdiv_nrm.req_valid = 1'b0;
    vdiv_att.req_valid = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  task automatic wait_drained();
    int guard;
    guard = 0;
    while ((scale_expect.size() != 0 || quant_expect.size() != 0 || nrm_expect.size() != 0 ||
            att_expect.size() != 0) && guard < 5000) begin
      @(negedge clk);
      guard++;
    end
    if (guard == 5000) $fatal(1, "outputs did not drain");
  endtask

  `include "sn_tb_seed.sv"

  initial begin
    checks = 0;
    seed_random(20260);
    reset_all();
    test_pow2();
    test_div127();
    load_alpha();

    fork
      test_scale();
      test_quant();
      run_client(vdiv_nrm, nrm_expect, 300, 0);
      run_client(vdiv_att, att_expect, 300, 20000);
    join
    wait_drained();
    $display("scale %0d beats, K/V %0d, pass %0d, vdiv nrm %0d att %0d", scale_beats, kv_beats,
             pass_beats, nrm_rsps, att_rsps);

    // Flush with partial heads and vectors in flight, then a clean run
    fork
      begin
        beat_t beat;
        beat.row = 1;
        beat.slot = 0;
        beat.col = 64;
        beat.matrix = MAT_K;
        beat.layer = 0;
        beat.amax = 5;
        beat.last = 0;
        for (int lane = 0; lane < LANES; lane++) beat.value[lane] = 77;
        drive_epi(epi_rotated, beat, 0);
        beat.col = 72;
        drive_epi(epi_rotated, beat, 0);
      end
      begin
        vdiv_rsp_t dummy[$];
        send_vector(vdiv_nrm, dummy, 2, 0);
      end
    join
    @(negedge clk);
    job.flush = 1'b1;
    quant_expect.delete();
    nrm_expect.delete();
    @(negedge clk);
    job.flush = 1'b0;
    fork
      for (int n = 0; n < 40; n++) send_head(4, n == 39);
      run_client(vdiv_nrm, nrm_expect, 20, 0);
      run_client(vdiv_att, att_expect, 20, 0);
    join
    wait_drained();

    if (checks > 0) $display("TEST PASSED (%0d checks)", checks);
    $finish;
  end

endmodule
