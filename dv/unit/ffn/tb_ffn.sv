// Unit testbench for sn_ffn with a small scratchpad model
module tb_ffn
  import sn_pkg::*;
#(
    // Layout sizes of sn_ffn, set with -G for a run at the layout size
    parameter int COPIES = LANES / 2,
    parameter bit LOW_LANES = 1'b1
);

  logic clk;
  logic rst_n;
  int checks;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  sn_job_if job ();
  sn_tbl_if tbl ();
  sn_epi_if epi_in ();
  sn_vec_rd_if vec_rd ();
  sn_vec_wr_if vec_wr ();
  sn_sink_if sink ();

  sn_ffn #(
      .COPIES(COPIES),
      .LOW_LANES(LOW_LANES)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .job(job.unit),
      .tbl(tbl.owner),
      .epi_in(epi_in.sink),
      .vec_rd(vec_rd.client),
      .vec_wr(vec_wr.client),
      .sink(sink.sink)
  );

  // Contract reference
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

  function automatic longint sext20(longint v);
    return (v <<< 44) >>> 44;
  endfunction

  logic [16:0] sigmoid[1025];

  function automatic longint ref_silu(longint gate);
    longint j;
    longint s;
    j = ref_r((gate < 0) ? -gate : gate, 64);
    if (j > 1024) j = 1024;
    s = (gate >= 0) ? longint'(sigmoid[j]) : 65536 - longint'(sigmoid[j]);
    return ref_s(ref_r(gate * s, 65536));
  endfunction

  // A lane left out of a reduced build writes zero
  function automatic bit lane_built(int lane);
    int copy;
    copy = lane % (LANES / 2);
    return (copy < COPIES) && (LOW_LANES || lane >= LANES / 2);
  endfunction

  // Scratchpad model
  longint x_mem[256][172][LANES];
  longint x_shadow[256][172][LANES];

  typedef struct {
    int region;
    int row;
    int word;
    longint data[LANES];
    bit last;
  } write_t;

  write_t write_expect[$];
  longint read_ready_at[$];
  longint read_row[$];
  longint read_word[$];
  longint last_write_cycle;
  int writes_seen;

  initial begin
    vec_rd.req_ready = 1'b0;
    vec_wr.ready = 1'b0;
    forever begin
      @(negedge clk);
      vec_rd.req_ready = ($urandom_range(99) < 75);
      vec_wr.ready = ($urandom_range(99) < 70);
    end
  end

  always @(posedge clk) begin
    if (rst_n && vec_rd.req_valid && vec_rd.req_ready) begin
      if (vec_rd.req_region != VREG_X) $fatal(1, "read of a region other than X");
      read_ready_at.push_back(cycle + $urandom_range(4, 1));
      read_row.push_back(longint'(vec_rd.req_row));
      read_word.push_back(longint'(vec_rd.req_word));
    end
    if (rst_n && vec_wr.valid && vec_wr.ready) begin
      write_t want;
      if (write_expect.size() == 0) $fatal(1, "unexpected write");
      want = write_expect.pop_front();
      if (int'(vec_wr.region) != want.region || int'(vec_wr.row) != want.row ||
          int'(vec_wr.word) != want.word)
        $fatal(
            1,
            "write address %0d/%0d/%0d, want %0d/%0d/%0d",
            vec_wr.region,
            vec_wr.row,
            vec_wr.word,
            want.region,
            want.row,
            want.word
        );
      for (int lane = 0; lane < LANES; lane++) begin
        longint expected;
        expected = lane_built(lane) ? want.data[lane] : 0;
        if (sext20(longint'(vec_wr.data[lane])) != expected)
          $fatal(
              1,
              "write region %0d lane %0d got %0d want %0d",
              want.region,
              lane,
              sext20(
                  longint'(vec_wr.data[lane])
              ),
              expected
          );
        if (want.region == VREG_X) x_mem[want.row][want.word][lane] = want.data[lane];
      end
      if (want.last) last_write_cycle = cycle;
      writes_seen++;
      checks++;
    end
    if (rst_n && sink.last_done) begin
      if (last_write_cycle != cycle - 1) $fatal(1, "last_done not one cycle after the last write");
      checks++;
    end else if (rst_n && last_write_cycle == cycle - 1) begin
      $fatal(1, "last_done missing");
    end
  end

  // Read responses in order, after a short random delay
  always @(negedge clk) begin
    vec_rd.rsp_valid = 1'b0;
    if (read_ready_at.size() != 0 && read_ready_at[0] <= cycle) begin
      longint row;
      longint word;
      void'(read_ready_at.pop_front());
      row = read_row.pop_front();
      word = read_word.pop_front();
      vec_rd.rsp_valid = 1'b1;
      for (int lane = 0; lane < LANES; lane++)
      vec_rd.rsp_data[lane] = ACT_W'(x_mem[row][word][lane]);
    end
  end

  // Epilogue driver
  task automatic drive(int matrix, int row, int slot, int col, longint value[LANES], bit last);
    while ($urandom_range(99) < 15) @(negedge clk);
    for (int lane = 0; lane < LANES; lane++) epi_in.beat.value[lane] = ACT_W'(value[lane]);
    epi_in.beat.tags.matrix = matrix_e'(matrix);
    epi_in.beat.tags.row = POS_W'(row);
    epi_in.beat.tags.slot = SLOT_W'(slot);
    epi_in.beat.tags.col = FDIM_W'(col);
    epi_in.beat.tags.layer = LAYER_W'($urandom_range(11));
    epi_in.beat.tags.amax = AMAX_W'($urandom);
    epi_in.beat.tags.last = last;
    epi_in.valid = 1'b1;
    #1;
    while (!epi_in.ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    epi_in.valid = 1'b0;
  endtask

  task automatic send_q(int beats);
    longint value[LANES];
    write_t want;
    for (int b = 0; b < beats; b++) begin
      for (int lane = 0; lane < LANES; lane++) value[lane] = sext20($urandom);
      want.region = VREG_A;
      want.row = b % 32;
      want.word = b / 32;
      want.data = value;
      want.last = (b == beats - 1);
      write_expect.push_back(want);
      drive(MAT_Q, $urandom_range(255), want.row, 8 * want.word, value, want.last);
    end
  endtask

  task automatic send_residual(int matrix, int beats, int mode);
    longint value[LANES];
    write_t want;
    int row;
    int word;
    for (int b = 0; b < beats; b++) begin
      row  = b % 256;
      word = (b / 256) + 4 * mode;
      for (int lane = 0; lane < LANES; lane++) begin
        case ((lane + b) % 4)
          0: value[lane] = $urandom_range(5000);
          1: value[lane] = -$urandom_range(5000);
          default: value[lane] = sext20($urandom);
        endcase
        want.data[lane] = ref_s(x_shadow[row][word][lane] + value[lane]);
        x_shadow[row][word][lane] = want.data[lane];
      end
      want.region = VREG_X;
      want.row = row;
      want.word = word;
      want.last = (b == beats - 1);
      write_expect.push_back(want);
      drive(matrix, row, $urandom_range(63), 8 * word, value, want.last);
    end
  endtask

  function automatic longint pick_gate(int lane, int b);
    case ((lane + 3 * b) % 12)
      0: return 65472;
      1: return -65472;
      2: return 65500;
      3: return 65504;
      4: return -65504;
      5: return 65440 + $urandom_range(100);
      6: return 524287;
      7: return -524288;
      8: return -$urandom_range(70000);
      default: return sext20($urandom);
    endcase
  endfunction

  task automatic send_gate_up(int pairs);
    longint gate[LANES];
    longint up[LANES];
    write_t want;
    int row;
    for (int b = 0; b < pairs; b++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        gate[lane] = pick_gate(lane, b);
        up[lane] = ((b + lane) % 5 == 0) ? (($urandom_range(1) == 1) ? 524287 : -524288) :
            sext20($urandom);
        want.data[lane] = ref_s(ref_r(ref_silu(gate[lane]) * up[lane], 4096));
      end
      want.region = VREG_F;
      want.row = b % 64;
      want.word = b / 64;
      want.last = (b == pairs - 1);
      write_expect.push_back(want);
      row = $urandom_range(255);
      drive(MAT_GATE, row, want.row, 8 * want.word, gate, 1'b0);
      drive(MAT_UP, row, want.row, 8 * want.word, up, want.last);
    end
  endtask

  task automatic wait_drained();
    int guard;
    guard = 0;
    while (write_expect.size() != 0 && guard < 10000) begin
      @(negedge clk);
      guard++;
    end
    if (guard == 10000) $fatal(1, "writes did not drain");
    repeat (3) @(negedge clk);
  endtask

  string vectors;

  `include "sn_tb_seed.sv"

  initial begin
    checks = 0;
    cycle = 0;
    last_write_cycle = -10;
    seed_random(4711);
    if (!$value$plusargs("vectors=%s", vectors)) vectors = ".";
    $readmemh({vectors, "/sigmoid.hex"}, sigmoid);

    rst_n = 1'b0;
    job.flush = 1'b0;
    job.job = '0;
    tbl.valid = 1'b0;
    epi_in.valid = 1'b0;
    vec_rd.rsp_valid = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // X rows near both limits
    for (int row = 0; row < 256; row++) begin
      for (int word = 0; word < 172; word++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          case ((row + lane) % 4)
            0: x_mem[row][word][lane] = 524287 - $urandom_range(3000);
            1: x_mem[row][word][lane] = -524288 + $urandom_range(3000);
            default: x_mem[row][word][lane] = sext20($urandom) >>> 2;
          endcase
          x_shadow[row][word][lane] = x_mem[row][word][lane];
        end
      end
    end

    // SIGMOID through the table port, with another table's entries mixed in
    for (int index = 0; index < 1025; index++) begin
      @(negedge clk);
      tbl.valid = 1'b1;
      tbl.id = TBL_SIGMOID;
      tbl.index = TBL_INDEX_W'(index);
      tbl.data = {15'h7fff, sigmoid[index]};
      if (index % 100 == 50) begin
        @(negedge clk);
        tbl.id   = TBL_EXP;
        tbl.data = '0;
      end
    end
    @(negedge clk);
    tbl.valid = 1'b0;

    send_q(200);
    wait_drained();
    send_residual(MAT_O, 600, 0);
    wait_drained();
    send_gate_up(600);
    wait_drained();
    send_residual(MAT_DOWN, 600, 1);
    send_q(50);
    send_gate_up(100);
    wait_drained();

    // Flush drops whatever is in flight
    fork
      send_gate_up(3);
    join_none
    repeat (6) @(negedge clk);
    disable fork;
    epi_in.valid = 1'b0;
    job.flush = 1'b1;
    write_expect.delete();
    @(negedge clk);
    job.flush = 1'b0;
    repeat (8) @(negedge clk);
    read_ready_at.delete();
    read_row.delete();
    read_word.delete();
    send_gate_up(40);
    send_q(20);
    wait_drained();

    $display("%0d writes checked", writes_seen);
    if (checks > 0) $display("TEST PASSED (%0d checks)", checks);
    $finish;
  end

endmodule
