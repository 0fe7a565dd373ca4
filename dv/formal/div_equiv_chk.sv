// Vector divider core against the restoring reference, for simulation
module div_equiv_chk #(
    parameter int NUM_W = 12,
    parameter int DEN_W = 12,
    parameter int OUT_W = 20,
    parameter int LANES = 8
) (
    input logic clk,
    input logic rst_n,
    input logic out_valid,
    input logic [LANES-1:0][OUT_W-1:0] out_quo,
    input logic expect_valid,
    input logic [LANES-1:0][NUM_W-1:0] expect_num,
    input logic [DEN_W-1:0] expect_den,
    input logic [LANES-1:0][OUT_W-1:0] expect_quo
);

  int errors;
  longint compared;
  longint ties;

  function automatic int lane_ties();
    int count = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      longint value = longint'($signed(expect_num[lane]));
      longint magnitude = (value < 0) ? -value : value;
      if (2 * (magnitude % longint'(expect_den)) == longint'(expect_den)) count++;
    end
    return count;
  endfunction

  task automatic report_lanes();
    logic signed [NUM_W-1:0] num;
    logic signed [OUT_W-1:0] expected;
    logic signed [OUT_W-1:0] got;
    for (int lane = 0; lane < LANES; lane++) begin
      num = expect_num[lane];
      expected = expect_quo[lane];
      got = out_quo[lane];
      if (got != expected && errors <= 20) begin
        $display("div_equiv_chk: num %0d den %0d expected %0d got %0d", num, expect_den, expected,
                 got);
      end
    end
  endtask

  a_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == expect_valid)
  else begin
    errors++;
    $display("div_equiv_chk: out_valid %0b, expected %0b", out_valid, expect_valid);
  end

  a_equal :
  assert property (@(posedge clk) disable iff (!rst_n) expect_valid |-> out_quo == expect_quo)
  else begin
    errors++;
    report_lanes();
  end

  always_ff @(posedge clk) begin
    if (rst_n && expect_valid) begin
      compared <= compared + longint'(LANES);
      ties <= ties + longint'(lane_ties());
    end
  end

endmodule
