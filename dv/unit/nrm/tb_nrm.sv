// Unit testbench for sn_nrm, driven by the vectors from gen.py
module tb_nrm;
  import sn_pkg::*;

  localparam int TIMEOUT = 400000;

  logic clk;
  logic rst_n;
  int ready_pct;
  int ops_run;
  logic lenient;

  // RMS sum and root of every norm row, in row order
  longint rms_expected[$];
  longint root_expected[$];
  int root_checks = 0;

  sn_job_if job ();
  sn_op_if op ();
  sn_tbl_if tbl ();
  sn_vec_rd_if vec_rd ();
  sn_vec_wr_if vec_wr ();
  sn_code_wr_if code_wr ();
  sn_vdiv_if vdiv ();

  sn_nrm #(
      .H_CAP(H_MAX)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .job(job.unit),
      .op(op.unit),
      .tbl(tbl.owner),
      .vec_rd(vec_rd.client),
      .vec_wr(vec_wr.client),
      .code_wr(code_wr.client),
      .vdiv(vdiv.client)
  );

  nrm_spm_model u_spm (
      .clk(clk),
      .rst_n(rst_n),
      .flush(job.flush),
      .lenient(lenient),
      .ready_pct(ready_pct),
      .vec_rd(vec_rd.spm),
      .vec_wr(vec_wr.spm),
      .code_wr(code_wr.spm)
  );

  nrm_vdiv_model u_div (
      .clk(clk),
      .rst_n(rst_n),
      .flush(job.flush),
      .ready_pct(ready_pct),
      .vdiv(vdiv.divider)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Eight signed values from the file into one scratchpad word
  function automatic logic [LANES*ACT_W-1:0] read_word(input int fd);
    logic [LANES*ACT_W-1:0] word;
    int value;
    for (int lane = 0; lane < LANES; lane++) begin
      void'($fscanf(fd, "%d", value));
      word[lane*ACT_W+:ACT_W] = ACT_W'(value);
    end
    return word;
  endfunction

  // RMS sums and roots as they leave sn_nrm_sumsq and sn_nrm_root
  always @(posedge clk) begin
    if (rst_n && !lenient && !job.flush) begin
      if (dut.u_sumsq.out_valid) begin
        if (rms_expected.size() == 0) $fatal(1, "unexpected RMS sum %0d", dut.u_sumsq.out_sum);
        if (longint'(dut.u_sumsq.out_sum) != rms_expected[0]) begin
          $fatal(1, "RMS sum %0d, want %0d", dut.u_sumsq.out_sum, rms_expected[0]);
        end
        void'(rms_expected.pop_front());
      end
      if (dut.u_root.out_valid) begin
        if (root_expected.size() == 0) $fatal(1, "unexpected root %0d", dut.u_root.out_root);
        if (longint'(dut.u_root.out_root) != root_expected[0]) begin
          $fatal(1, "root %0d, want %0d", dut.u_root.out_root, root_expected[0]);
        end
        void'(root_expected.pop_front());
        root_checks++;
      end
    end
  end

  `include "sn_tb_op_tasks.sv"
  `include "sn_tb_seed.sv"

  task automatic run_op(input op_t req);
    int cycles;
    u_spm.start_op();
    issue_op(req);
    wait_done(cycles);
    repeat (4) @(posedge clk);
    if (u_spm.outstanding() != 0) begin
      $fatal(1, "%0d expected writes missing after done", u_spm.outstanding());
    end
    if (rms_expected.size() != 0 || root_expected.size() != 0) begin
      $fatal(1, "%0d RMS sums and %0d roots missing after done", rms_expected.size(),
             root_expected.size());
    end
    ops_run++;
    $display("op %0d kind %0d count %0d done in %0d cycles", ops_run, req.kind, req.count, cycles);
  endtask

  initial begin
    string path;
    string cmd;
    int fd;
    int a;
    int b;
    int c;
    int d;
    int e;
    int f;
    int g;
    int cycles;
    longint rms;
    longint root;
    op_t req;
    job_t shape;

    if (!$value$plusargs("vectors=%s", path)) path = ".";
    fd = $fopen({path, "/nrm_vectors.txt"}, "r");
    if (fd == 0) $fatal(1, "no vector file in %s", path);

    seed_random(7);
    ready_pct = 100;
    ops_run = 0;
    lenient = 1'b0;
    shape = '0;
    reset_unit();

    while ($fscanf(
        fd, "%s", cmd
    ) == 1) begin
      case (cmd)
        "J": begin
          void'($fscanf(fd, "%d %d", a, b));
          shape.heads = (HEAD_W + 1)'(a);
          shape.d = DIM_W'(32 * a);
          shape.f = FDIM_W'(b);
          job.job = shape;
        end
        "P": begin
          void'($fscanf(fd, "%d", a));
          ready_pct = a;
        end
        "W": begin
          // A few entries of another table go first and must be ignored
          void'($fscanf(fd, "%d %d", a, b));
          for (int i = 0; i < 4; i++) begin
            @(negedge clk);
            tbl.valid = 1'b1;
            tbl.id = TBL_EXP;
            tbl.index = TBL_INDEX_W'(D_MAX * a + i);
            tbl.data = 32'h0001_5555;
          end
          for (int i = 0; i < b; i++) begin
            void'($fscanf(fd, "%d", c));
            @(negedge clk);
            tbl.valid = 1'b1;
            tbl.id = TBL_NORM;
            tbl.index = TBL_INDEX_W'(D_MAX * a + i);
            tbl.data = 32'(c);
          end
          @(negedge clk);
          tbl.valid = 1'b0;
        end
        "M": begin
          void'($fscanf(fd, "%d %d %d", a, b, c));
          u_spm.load(a, b, c, read_word(fd));
        end
        "U": begin
          void'($fscanf(fd, "%d %d", rms, root));
          rms_expected.push_back(rms);
          root_expected.push_back(root);
        end
        "H": begin
          void'($fscanf(fd, "%d %d", a, b));
          u_spm.expect_h(a, b, read_word(fd));
        end
        "C": begin
          logic [LANES*CODE_W-1:0] codes;
          void'($fscanf(fd, "%d %d %d %d", a, b, c, d));
          for (int lane = 0; lane < LANES; lane++) begin
            void'($fscanf(fd, "%d", e));
            codes[lane*CODE_W+:CODE_W] = CODE_W'(e);
          end
          u_spm.expect_code(a, b, c, d, codes);
        end
        "O": begin
          void'($fscanf(fd, "%d %d %d %d %d %d %d", a, b, c, d, e, f, g));
          req = '0;
          req.kind = op_kind_e'(a);
          req.row = POS_W'(b);
          req.count = BCOUNT_W'(c);
          req.slot = SLOT_W'(d);
          req.wsel = e[0];
          req.src = vreg_e'(f);
          req.codes = creg_e'(g);
          run_op(req);
        end
        "F": begin
          void'($fscanf(fd, "%d %d %d %d %d %d %d %d", a, b, c, d, e, f, g, cycles));
          req = '0;
          req.kind = op_kind_e'(a);
          req.row = POS_W'(b);
          req.count = BCOUNT_W'(c);
          req.slot = SLOT_W'(d);
          req.wsel = e[0];
          req.src = vreg_e'(f);
          req.codes = creg_e'(g);
          flush_op(req, cycles);
        end
        default: $fatal(1, "bad vector command %s", cmd);
      endcase
    end

    if (ops_run == 0 || u_spm.checks == 0 || root_checks == 0) $fatal(1, "nothing was checked");
    $display("%0d operations, %0d writes and %0d roots checked", ops_run, u_spm.checks,
             root_checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
