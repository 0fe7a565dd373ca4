// Scratchpad unit test over the cut, full and wide-F builds
module tb_spm;

  logic clk;
  logic rst_n;
  logic cut_done;
  logic full_done;
  logic wide_done;
  int   cut_checks;
  int   full_checks;
  int   wide_checks;
  int   cycles;

  initial clk = 1'b0;
  always #1 clk = !clk;

  spm_env #(
      .C_CAP(32),
      .H_CAP(4),
      .F_CAP(336),
      .RANDOM_CYCLES(20000),
      .SPILL_HEADS_A(3),
      .SPILL_HEADS_B(4),
      .SAVE_HEADS_A(3),
      .SAVE_HEADS_B(4),
      .SAVE_ROWS(24),
      .NAME("cut")
  ) u_cut (
      .clk(clk),
      .rst_n(rst_n),
      .done(cut_done),
      .checks(cut_checks)
  );

  spm_env #(
      .C_CAP(256),
      .H_CAP(16),
      .F_CAP(1376),
      .RANDOM_CYCLES(20000),
      .SPILL_HEADS_A(16),
      .SPILL_HEADS_B(5),
      .SPILL_RECORDS(9),
      .SAVE_HEADS_A(16),
      .SAVE_HEADS_B(3),
      .SAVE_ROWS(64),
      .NAME("full")
  ) u_full (
      .clk(clk),
      .rst_n(rst_n),
      .done(full_done),
      .checks(full_checks)
  );

  // Cut K/V bank with the widest F: two FFN slots
  spm_env #(
      .C_CAP(32),
      .H_CAP(4),
      .F_CAP(1376),
      .RANDOM_CYCLES(5000),
      .SPILL_HEADS_A(1),
      .SPILL_HEADS_B(2),
      .SAVE_HEADS_A(1),
      .SAVE_HEADS_B(2),
      .SAVE_ROWS(8),
      .NAME("wide")
  ) u_wide (
      .clk(clk),
      .rst_n(rst_n),
      .done(wide_done),
      .checks(wide_checks)
  );

  `include "sn_tb_seed.sv"

  initial begin
    seed_random(1);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    cycles = 0;
    while (!(cut_done && full_done && wide_done)) begin
      @(posedge clk);
      cycles++;
      if (cycles > 400000) $fatal(1, "timeout");
    end
    $display("cut: %0d checks, full: %0d checks, wide: %0d checks, %0d cycles", cut_checks,
             full_checks, wide_checks, cycles);
    if (cut_checks > 0 && full_checks > 0 && wide_checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "no checks ran");
    end
    $finish;
  end

endmodule
