// Free unit behind an operation interface for the abort proof
module abort_unit #(
    parameter int DONE_WAIT = 0
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    sn_op_if.unit op,

    input logic ready_choice,
    input logic done_choice,
    input logic [31:0] done_data_choice,
    input logic fault_choice,
    input logic [7:0] fault_code_choice,
    input logic [31:0] fault_data_choice,

    output logic active
);

  localparam int PEND_W = 4;
  localparam int HELD_W = 4;

  logic [PEND_W-1:0] pending;
  logic [HELD_W-1:0] held;
  logic done_due;
  logic take;

  // A unit answers only operations it holds, and a flush empties it
  assign take = op.valid && op.ready;
  assign active = (pending != '0);

  assign op.ready = ready_choice && (pending != '1);
  // With DONE_WAIT set, the oldest operation is done at the latest in the
  // DONE_WAIT-th cycle after its take or after the previous done
  assign done_due = (DONE_WAIT != 0) && (held == HELD_W'(DONE_WAIT - 1));
  assign op.done = (done_choice || done_due) && active;
  assign op.done_data = done_data_choice;
  assign op.fault = fault_choice && active;
  assign op.fault_code = sn_pkg::code_e'(fault_code_choice);
  assign op.fault_data = fault_data_choice;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      pending <= '0;
    end else begin
      pending <= pending + PEND_W'(take) - PEND_W'(op.done);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush || !active || op.done) begin
      held <= '0;
    end else if (held != '1) begin
      held <= held + 1'b1;
    end
  end

endmodule
