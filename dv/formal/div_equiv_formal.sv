// Formal top: the vector divider core equals the restoring reference
module div_equiv_formal #(
    parameter int NUM_W = 12,
    parameter int DEN_W = 12,
    parameter int OUT_W = 20,
    parameter int LANES = 1
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic in_valid,
    input logic in_first,
    input logic [LANES-1:0][NUM_W-1:0] in_num,
    input logic [DEN_W-1:0] in_den
);

  logic has_den;
  logic [DEN_W-1:0] held_den;
  logic pending_first;
  logic [DEN_W-1:0] pending_den;
  logic out_valid;
  logic [LANES-1:0][OUT_W-1:0] out_quo;
  logic expect_valid;
  logic expect_first;
  logic [LANES-1:0][OUT_W-1:0] expect_quo;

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
      .in_ready(),
      .accept(),
      .has_den(has_den),
      .held_den(held_den),
      .pending_first(pending_first),
      .pending_den(pending_den),
      .out_valid(out_valid),
      .out_quo(out_quo),
      .expect_valid(expect_valid),
      .expect_first(expect_first),
      .expect_num(),
      .expect_den(),
      .expect_quo(expect_quo)
  );

  // Reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // Client side of the interface
  assume property (@(posedge clk) started || !rst_n);
  assume property (@(posedge clk) !(in_valid && in_first) || (in_den != '0));
  assume property (@(posedge clk) !(in_valid && !in_first) || has_den);
  assume property (@(posedge clk) !(in_valid && pending_first) ||
      (in_first && (in_den == pending_den)));

  // Same beats, same quotients
  a_equal :
  assert property (@(posedge clk) !started ||
      ((out_valid == expect_valid) && (!expect_valid || (out_quo == expect_quo))));

  c_first :
  cover property (@(posedge clk) started && expect_valid && expect_first);

  c_next :
  cover property (@(posedge clk) started && expect_valid && !expect_first);

`ifndef EQUAL_ONLY
  // Reciprocal state. Induction needs these to start from reachable states.
  // They copy the core's sizing (W = OUT_W + 4) and its state encoding (IDLE,
  // SETUP, LOOP, DONE as 0 to 3), so they must change when the core does. The
  // bounded runs leave them out with EQUAL_ONLY, because checking them at
  // every step makes a 24-step run several times slower.
  localparam int W = OUT_W + 4;
  localparam int ITERATIONS = (W + 2) / 3;
  localparam int E_W = $clog2(DEN_W);

  logic [W:0] pending_recip;
  logic [E_W-1:0] pending_shift;
  logic [W:0] held_recip;
  logic [E_W-1:0] held_shift;

  div_recip_ref #(
      .DEN_W(DEN_W),
      .W(W)
  ) u_pending_recip (
      .den  (pending_den),
      .recip(pending_recip),
      .shift(pending_shift)
  );

  div_recip_ref #(
      .DEN_W(DEN_W),
      .W(W)
  ) u_held_recip (
      .den  (held_den),
      .recip(held_recip),
      .shift(held_shift)
  );

  a_pending_den :
  assert property (@(posedge clk) !started || !pending_first || (pending_den != '0));

  a_held_den :
  assert property (@(posedge clk) !started || !has_den || (held_den != '0));

  a_busy :
  assert property (@(posedge clk) !started ||
      (pending_first == (u_bench.u_core.recip_state != 2'd0)));

  a_iteration :
  assert property (@(posedge clk) !started || (u_bench.u_core.recip_state != 2'd2) ||
      (int'(u_bench.u_core.iteration) < ITERATIONS));

  a_norm_den :
  assert property (@(posedge clk) !started || (u_bench.u_core.recip_state == 2'd0) ||
      (u_bench.u_core.norm_den == pending_den));

  a_done :
  assert property (@(posedge clk) !started || (u_bench.u_core.recip_state != 2'd3) ||
      ((u_bench.u_core.next_params.recip == pending_recip) &&
       (u_bench.u_core.next_params.shift == pending_shift)));

  a_current :
  assert property (@(posedge clk) !started || !has_den ||
      ((u_bench.u_core.current.den == held_den) &&
       (u_bench.u_core.current.recip == held_recip) &&
       (u_bench.u_core.current.shift == held_shift)));
`endif

endmodule
