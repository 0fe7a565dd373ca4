// Divider results of sn_nrm into H and code writes, with the H maximum
module sn_nrm_wb
  import sn_pkg::*;
#(
    parameter int CTX_DEPTH = 4,
    parameter int TAG_W = 16
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Destination of each vector, pushed when its first read goes out
    input logic ctx_push,
    input logic ctx_to_codes,
    input creg_e ctx_region,
    input logic [SLOT_W-1:0] ctx_slot,
    input logic [AMAX_W-1:0] ctx_amax,
    output logic ctx_room,

    input logic rsp_valid,
    input logic [LANES-1:0][ACT_W-1:0] rsp_quo,
    input logic [TAG_W-1:0] rsp_tag,
    input logic rsp_last,
    output logic rsp_ready,

    sn_vec_wr_if.client vec_wr,
    sn_code_wr_if.client code_wr,
    output logic hmax_valid,
    output logic [AMAX_W-1:0] hmax,
    output logic row_done
);

  localparam int TAG_FIRST = TAG_W - 1;

  typedef struct packed {
    logic to_codes;
    creg_e region;
    logic [SLOT_W-1:0] slot;
    logic [AMAX_W-1:0] amax;
  } vec_ctx_t;

  vec_ctx_t ctx_in;
  vec_ctx_t ctx_out;
  logic ctx_valid;
  logic [$clog2(CTX_DEPTH+1)-1:0] ctx_count;
  logic rsp_take;
  logic h_valid;
  logic h_first;
  logic h_last;
  logic [POS_W-1:0] h_row;
  logic [VWORD_W-1:0] h_word;
  logic [LANES-1:0][ACT_W-1:0] h_data;
  logic h_free;
  logic c_valid;
  logic c_last;
  creg_e c_region;
  logic [SLOT_W-1:0] c_slot;
  logic [VWORD_W-1:0] c_word;
  logic [LANES-1:0][CODE_W-1:0] c_code;
  logic [AMAX_W-1:0] c_amax;
  logic c_free;

  assign ctx_in.to_codes = ctx_to_codes;
  assign ctx_in.region = ctx_region;
  assign ctx_in.slot = ctx_slot;
  assign ctx_in.amax = ctx_amax;

  sn_fifo #(
      .WIDTH($bits(vec_ctx_t)),
      .DEPTH(CTX_DEPTH)
  ) u_ctx (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(ctx_push),
      .in_ready(ctx_room),
      .in_data(ctx_in),
      .out_valid(ctx_valid),
      .out_ready(rsp_take && rsp_last),
      .out_data(ctx_out),
      .count(ctx_count)
  );

  assign h_free = !h_valid || vec_wr.ready;
  assign c_free = !c_valid || code_wr.ready;
  assign rsp_ready = ctx_valid && (ctx_out.to_codes ? c_free : h_free);
  assign rsp_take = rsp_valid && rsp_ready;

  // Output registers
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      h_valid <= 1'b0;
      c_valid <= 1'b0;
    end else begin
      if (rsp_take && !ctx_out.to_codes) begin
        h_valid <= 1'b1;
      end else if (vec_wr.ready) begin
        h_valid <= 1'b0;
      end
      if (rsp_take && ctx_out.to_codes) begin
        c_valid <= 1'b1;
      end else if (code_wr.ready) begin
        c_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_take && !ctx_out.to_codes) begin
      h_first <= rsp_tag[TAG_FIRST];
      h_last  <= rsp_last;
      h_row   <= POS_W'(ctx_out.slot[0]);
      h_word  <= rsp_tag[VWORD_W-1:0];
      h_data  <= rsp_quo;
    end
    if (rsp_take && ctx_out.to_codes) begin
      c_last   <= rsp_last;
      c_region <= ctx_out.region;
      c_slot   <= ctx_out.slot;
      c_word   <= rsp_tag[VWORD_W-1:0];
      c_amax   <= ctx_out.amax;
      for (int lane = 0; lane < LANES; lane++) begin
        c_code[lane] <= rsp_quo[lane][CODE_W-1:0];
      end
    end
  end

  assign vec_wr.valid = h_valid;
  assign vec_wr.region = VREG_H;
  assign vec_wr.row = h_row;
  assign vec_wr.word = h_word;
  assign vec_wr.data = h_data;

  assign code_wr.valid = c_valid;
  assign code_wr.region = c_region;
  assign code_wr.slot = c_slot;
  assign code_wr.word = c_word;
  assign code_wr.code = c_code;
  assign code_wr.amax_valid = 1'b1;
  assign code_wr.amax = c_amax;

  assign row_done = c_valid && code_wr.ready && c_last;

  // H maximum, counted from the writes the scratchpad has accepted
  sn_nrm_amax u_h_max (
      .clk(clk),
      .rst_n(rst_n),
      .clear(flush),
      .in_valid(h_valid && vec_wr.ready),
      .in_first(h_first),
      .in_last(h_last),
      .in_data(h_data),
      .out_valid(hmax_valid),
      .out_max(hmax)
  );

endmodule
