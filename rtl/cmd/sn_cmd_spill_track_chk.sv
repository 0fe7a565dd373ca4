// Open spill of sn_cmd_layer and the bank writers that must stay clear of it,
// for the layer checker and the sequencer proof
module sn_cmd_spill_track_chk
  import sn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic halt,
    input op_t  op,
    input logic tmx_valid,
    input logic nrm_valid,
    input logic spm_valid,
    input logic spm_ready,
    input logic spm_done,

    output logic spill_take,
    output logic spill_closing,
    output logic spill_open,
    output logic [POS_W-1:0] spill_row,
    output logic [BCOUNT_W-1:0] spill_count,
    output logic [COUNT_W:0] spill_end,
    output logic f_store_issue,
    output logic kv_issue,
    output logic kv_in_spill
);

  logic [COUNT_W:0] op_end;
  logic [COUNT_W:0] op_end1;
  logic [BCOUNT_W-1:0] op_count0;
  logic [BCOUNT_W-1:0] op_count1;
  logic hit0;
  logic hit1;

  // Spill from the spm handshake to its done
  assign spill_take = spm_valid && spm_ready && (op.kind == OP_SPILL);
  assign spill_closing = spill_open && spm_done;

  always_ff @(posedge clk) begin
    if (!rst_n || halt) begin
      spill_open <= 1'b0;
    end else if (spill_take) begin
      spill_open  <= 1'b1;
      spill_row   <= op.row;
      spill_count <= op.count;
    end else if (spill_closing) begin
      spill_open <= 1'b0;
    end
  end

  // F store and F code writers, and K/V stores into the spill's rows
  assign f_store_issue = (tmx_valid && op.kind == OP_MATMUL &&
                          (op.matrix == MAT_GATE || op.matrix == MAT_UP)) ||
      (nrm_valid && op.kind == OP_A8 && op.codes == CREG_FCODES);
  assign kv_issue = tmx_valid && op.kind == OP_MATMUL && (op.matrix == MAT_K || op.matrix == MAT_V);
  // A block of two sequences stores into two ranges: split rows from row and
  // the rest from row1
  assign op_count0 = (op.split != '0) ? op.split : op.count;
  assign op_count1 = (op.split != '0) ? op.count - op.split : '0;
  assign op_end = (COUNT_W + 1)'(op.row) + (COUNT_W + 1)'(op_count0);
  assign op_end1 = (COUNT_W + 1)'(op.row1) + (COUNT_W + 1)'(op_count1);
  assign spill_end = (COUNT_W + 1)'(spill_row) + (COUNT_W + 1)'(spill_count);
  assign hit0 = (op_count0 != '0) && ((COUNT_W + 1)'(op.row) < spill_end) &&
      ((COUNT_W + 1)'(spill_row) < op_end);
  assign hit1 = (op_count1 != '0) && ((COUNT_W + 1)'(op.row1) < spill_end) &&
      ((COUNT_W + 1)'(spill_row) < op_end1);
  assign kv_in_spill = (spill_count != '0) && (hit0 || hit1);

endmodule
