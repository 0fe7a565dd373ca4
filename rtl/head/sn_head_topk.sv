// Streaming top-K list for sampled generation. Entries stay sorted by logit
// descending and, within equal logits, by arrival order, which is ID ascending
// because IDs arrive in increasing order. Each registered logit is compared
// with every entry at once and inserted by shifting the lower entries down.
module sn_head_topk
  import sn_pkg::*;
#(
    parameter int ENTRIES = TOP_K
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic in_valid,
    input logic signed [LOGIT_W-1:0] in_logit,
    input logic [TOKEN_W-1:0] in_id,
    output logic [ENTRIES-1:0] list_valid,
    output logic [ENTRIES-1:0][LOGIT_W-1:0] list_logit,
    output logic [ENTRIES-1:0][TOKEN_W-1:0] list_id
);

  logic pending_valid;
  logic signed [LOGIT_W-1:0] pending_logit;
  logic [TOKEN_W-1:0] pending_id;
  logic [ENTRIES-1:0] beats;

  // Input register
  // We register the logit first so that its fanout to every comparator
  // starts from a flop.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      pending_valid <= 1'b0;
    end else begin
      pending_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      pending_logit <= in_logit;
      pending_id <= in_id;
    end
  end

  // Entry compare
  // An equal logit never beats an entry, so ties keep the lower ID first.
  always_comb begin
    for (int k = 0; k < ENTRIES; k++) begin
      beats[k] = !list_valid[k] || (pending_logit > $signed(list_logit[k]));
    end
  end

  // Valid bits
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      list_valid <= '0;
    end else if (pending_valid) begin
      list_valid <= {list_valid[ENTRIES-2:0], 1'b1};
    end
  end

  // Insert and shift
  // Entry k takes the new logit where the beat mask starts and the entry
  // above it everywhere below that point. The last entry falls off.
  always_ff @(posedge clk) begin
    if (pending_valid && beats[0]) begin
      list_logit[0] <= pending_logit;
      list_id[0] <= pending_id;
    end
  end

  for (genvar k = 1; k < ENTRIES; k++) begin : g_entry
    always_ff @(posedge clk) begin
      if (pending_valid && beats[k-1]) begin
        list_logit[k] <= list_logit[k-1];
        list_id[k] <= list_id[k-1];
      end else if (pending_valid && beats[k]) begin
        list_logit[k] <= pending_logit;
        list_id[k] <= pending_id;
      end
    end
  end

endmodule
