// EXP weight of one head: j = R(max - score, 64), then EXP[j], or zero past
// 1024. Each head keeps its own copy of the table so four lookups run per
// cycle. Entries 0 to 1023 sit in RAM and entry 1024 in a register, which
// keeps the RAM at a macro-friendly depth.
module sn_att_weight (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic tbl_valid,
    input logic [sn_pkg::TBL_INDEX_W-1:0] tbl_index,
    input logic [sn_pkg::TBL_W-1:0] tbl_data,

    input logic in_valid,
    input logic signed [sn_pkg::SCORE_W-1:0] score,
    input logic signed [sn_pkg::SCORE_W-1:0] score_max,

    output logic out_valid,
    output logic [sn_pkg::TBL_W-1:0] weight
);
  import sn_pkg::*;

  localparam int RAM_DEPTH = EXP_LIMIT;
  localparam int INDEX_W = $clog2(RAM_DEPTH);
  localparam int DELTA_W = SCORE_W + 2;
  localparam int STEP_SHIFT = 6;
  localparam int STEP_W = DELTA_W - STEP_SHIFT + 1;

  logic [3:1] valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[2:1], in_valid};
    end
  end

  // Delta from the maximum, never negative
  logic signed [DELTA_W-1:0] delta_q;

  always_ff @(posedge clk) begin
    delta_q <= DELTA_W'(score_max) - DELTA_W'(score);
  end

  // Table index
  logic signed [STEP_W-1:0] step;
  logic [INDEX_W-1:0] index_q;
  logic beyond_q;
  logic last_q;
  logic beyond_q2;
  logic last_q2;

  sn_rnd_pow2 #(
      .IN_W (DELTA_W),
      .SHIFT(STEP_SHIFT),
      .OUT_W(STEP_W)
  ) u_step (
      .num(delta_q),
      .quo(step)
  );

  always_ff @(posedge clk) begin
    index_q <= step[INDEX_W-1:0];
    beyond_q <= (step > STEP_W'(EXP_LIMIT));
    last_q <= (step == STEP_W'(EXP_LIMIT));
    beyond_q2 <= beyond_q;
    last_q2 <= last_q;
  end

  // Table copy
  logic ram_write;
  logic [TBL_W-1:0] ram_rdata;
  logic [TBL_W-1:0] exp_last;

  assign ram_write = tbl_valid && (tbl_index < TBL_INDEX_W'(RAM_DEPTH));

  sn_ram_sp #(
      .WIDTH(TBL_W),
      .DEPTH(RAM_DEPTH)
  ) u_table (
      .clk(clk),
      .en(ram_write || valid_q[2]),
      .we(ram_write),
      .addr(ram_write ? tbl_index[INDEX_W-1:0] : index_q),
      .wdata(tbl_data),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk) begin
    if (tbl_valid && (tbl_index == TBL_INDEX_W'(EXP_LIMIT))) begin
      exp_last <= tbl_data;
    end
  end

  assign out_valid = valid_q[3];
  assign weight = beyond_q2 ? '0 : (last_q2 ? exp_last : ram_rdata);

endmodule
