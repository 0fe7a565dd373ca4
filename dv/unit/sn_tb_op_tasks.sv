// Shared tasks for the unit testbenches of units on sn_op_if
//
// This file is included inside the testbench module, which must declare clk,
// rst_n, op, job, tbl, lenient and TIMEOUT before the include.

// Idle the job, operation and table ports and pulse reset
task automatic reset_unit();
  job.job = '0;
  job.flush = 1'b0;
  op.valid = 1'b0;
  op.op = '0;
  tbl.valid = 1'b0;
  tbl.id = TBL_EXP;
  tbl.index = '0;
  tbl.data = '0;
  rst_n = 1'b0;
  repeat (4) @(posedge clk);
  @(negedge clk);
  rst_n = 1'b1;
endtask

// Present one operation and wait until the unit takes it
task automatic issue_op(input op_t req);
  @(negedge clk);
  op.valid = 1'b1;
  op.op = req;
  do @(posedge clk); while (!op.ready);
  @(negedge clk);
  op.valid = 1'b0;
endtask

// Wait for done and return the cycles it took
task automatic wait_done(output int cycles);
  cycles = 0;
  while (!op.done) begin
    @(posedge clk);
    cycles++;
    if (cycles > TIMEOUT) $fatal(1, "operation timed out");
  end
endtask

// Start an operation, flush it part way through and check that the unit
// is idle again
task automatic flush_op(input op_t req, input int cycles);
  lenient = 1'b1;
  issue_op(req);
  repeat (cycles) @(negedge clk);
  if (op.ready) $fatal(1, "operation ended before the flush");
  job.flush = 1'b1;
  @(negedge clk);
  job.flush = 1'b0;
  @(negedge clk);
  if (!op.ready) $fatal(1, "unit not idle after flush");
  lenient = 1'b0;
  $display("flush after %0d cycles", cycles);
endtask
