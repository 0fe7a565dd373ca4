// Vector divider core against the restoring reference at 12-bit widths
module tb_div_equiv #(
    parameter int OUT_W = 20,
    parameter int RANDOM_VECTORS = 20000
);

  localparam int NUM_W = 12;
  localparam int DEN_W = 12;
  localparam int LANES = 8;
  localparam int BEATS = (1 << NUM_W) / LANES;

  logic clk;
  logic rst_n;
  logic flush;
  logic in_valid;
  logic in_first;
  logic [LANES-1:0][NUM_W-1:0] in_num;
  logic [DEN_W-1:0] in_den;
  logic in_ready;
  logic out_valid;
  logic [LANES-1:0][OUT_W-1:0] out_quo;
  logic expect_valid;
  logic [LANES-1:0][NUM_W-1:0] expect_num;
  logic [DEN_W-1:0] expect_den;
  logic [LANES-1:0][OUT_W-1:0] expect_quo;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  div_equiv_bench #(
      .NUM_W(NUM_W),
      .DEN_W(DEN_W),
      .OUT_W(OUT_W),
      .LANES(LANES)
  ) u_bench (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(in_valid),
      .in_first(in_first),
      .in_num(in_num),
      .in_den(in_den),
      .in_ready(in_ready),
      .accept(),
      .has_den(),
      .held_den(),
      .pending_first(),
      .pending_den(),
      .out_valid(out_valid),
      .out_quo(out_quo),
      .expect_valid(expect_valid),
      .expect_first(),
      .expect_num(expect_num),
      .expect_den(expect_den),
      .expect_quo(expect_quo)
  );

  div_equiv_chk #(
      .NUM_W(NUM_W),
      .DEN_W(DEN_W),
      .OUT_W(OUT_W),
      .LANES(LANES)
  ) u_chk (
      .clk(clk),
      .rst_n(rst_n),
      .out_valid(out_valid),
      .out_quo(out_quo),
      .expect_valid(expect_valid),
      .expect_num(expect_num),
      .expect_den(expect_den),
      .expect_quo(expect_quo)
  );

  // Beat driver, entered and left on a falling edge
  logic random_gaps;

  task automatic send_beat(input logic first, input logic [LANES-1:0][NUM_W-1:0] nums,
                           input logic [DEN_W-1:0] den);
    if (random_gaps && ($urandom_range(7) == 0)) begin
      repeat ($urandom_range(3, 1)) @(negedge clk);
    end
    in_valid = 1'b1;
    in_first = first;
    in_num   = nums;
    in_den   = den;
    forever begin
      #1;
      if (in_ready) break;
      @(negedge clk);

      // A waiting beat may drop valid, and its numerators may change
      if (random_gaps && ($urandom_range(3) == 0)) begin
        in_valid = 1'b0;
        @(negedge clk);
        in_valid = 1'b1;
        for (int lane = 0; lane < LANES; lane++) in_num[lane] = NUM_W'($urandom);
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
  endtask

  function automatic logic [DEN_W-1:0] random_den();
    int pick = $urandom_range(7);
    case (pick)
      0: return DEN_W'($urandom_range(16, 1));
      1: return DEN_W'(1) << $urandom_range(DEN_W - 1);
      2: return DEN_W'((1 << DEN_W) - 1 - $urandom_range(2));
      default: return DEN_W'($urandom_range((1 << DEN_W) - 1, 1));
    endcase
  endfunction

  function automatic logic [NUM_W-1:0] random_num();
    int pick = $urandom_range(7);
    case (pick)
      0: return NUM_W'(1) << (NUM_W - 1);
      1: return NUM_W'($urandom_range(8)) - NUM_W'(4);
      default: return NUM_W'($urandom);
    endcase
  endfunction

  task automatic drain();
    repeat (40) @(negedge clk);
  endtask

  longint exhaustive_target;
  logic [LANES-1:0][NUM_W-1:0] nums;
  logic [DEN_W-1:0] den;
  int beats;

  initial begin
    rst_n = 1'b0;
    flush = 1'b0;
    in_valid = 1'b0;
    in_first = 1'b0;
    in_num = '0;
    in_den = '0;
    random_gaps = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Every numerator against every divisor, one vector per divisor
    for (int divisor = 1; divisor < (1 << DEN_W); divisor++) begin
      for (int beat = 0; beat < BEATS; beat++) begin
        for (int lane = 0; lane < LANES; lane++) nums[lane] = NUM_W'(beat * LANES + lane);
        send_beat(beat == 0, nums, DEN_W'(divisor));
      end
    end
    drain();
    exhaustive_target = longint'((1 << DEN_W) - 1) * (1 << NUM_W);
    $display("exhaustive: %0d quotients compared (%0d ties), %0d expected, %0d errors",
             u_chk.compared, u_chk.ties, exhaustive_target, u_chk.errors);
    if (u_chk.compared != exhaustive_target) begin
      $display("TEST FAILED: exhaustive count");
      $finish;
    end

    // Random vectors with gaps, dropped valid and flushes
    random_gaps = 1'b1;
    for (int vector = 0; vector < RANDOM_VECTORS; vector++) begin
      den   = random_den();
      beats = $urandom_range(12, 1);
      for (int beat = 0; beat < beats; beat++) begin
        for (int lane = 0; lane < LANES; lane++) nums[lane] = random_num();
        send_beat(beat == 0, nums, den);
      end
      if ($urandom_range(63) == 0) begin
        repeat ($urandom_range(10)) @(negedge clk);
        flush = 1'b1;
        @(negedge clk);
        flush = 1'b0;
      end
    end
    drain();
    $display("random: %0d quotients compared in all, %0d errors", u_chk.compared, u_chk.errors);

    if (u_chk.errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", u_chk.errors);
    $finish;
  end

endmodule
