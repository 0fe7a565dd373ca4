// Invariants on the output FIFO of sn_spm_spill: an op_last beat waits there
// only once every bank read of the spill has landed
module spill_out_track #(
    parameter int WIDTH = 130,
    parameter int DEPTH = 8,
    localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int CW = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic [CW-1:0] count,
    input logic [AW-1:0] rd_ptr,
    input logic [AW-1:0] wr_ptr,
    input logic [WIDTH-1:0] mem[DEPTH]
);

`ifndef NO_INVARIANTS
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // The op_last flag is bit 0 of the spill's out_t
  logic last_held;
  logic last_newest;
  logic spill_drained;

  always_comb begin
    last_held   = 1'b0;
    last_newest = 1'b1;
    for (int k = 0; k < DEPTH; k++) begin
      if (k < int'(count) && mem[(int'(rd_ptr)+k)%DEPTH][0]) begin
        last_held   = 1'b1;
        last_newest = last_newest && (k == int'(count) - 1);
      end
    end
  end

  assign spill_drained = !sn_spm_spill.issue_active && !sn_spm_spill.pipe[0].valid &&
      !sn_spm_spill.pipe[1].valid && !sn_spm_spill.pipe[2].valid;

  i_out_pointers :
  assert property (@(posedge clk) !started || ((int'(count) <= DEPTH) &&
      (int'(wr_ptr) == (int'(rd_ptr) + int'(count)) % DEPTH)));

  i_out_last :
  assert property (@(posedge clk) !started || !last_held || (spill_drained && last_newest));

`endif

endmodule
