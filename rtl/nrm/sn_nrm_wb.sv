// Divider results of sn_nrm into H and code writes, with the H maximum
module sn_nrm_wb
  import sn_pkg::*;
#(
    parameter int CTX_DEPTH = 4,
    parameter int TAG_W = 16,
    // Output queue entries, one only in the layout build
    parameter int OUT_DEPTH = 2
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
  localparam int OUT_CW = $clog2(OUT_DEPTH + 1);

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
  logic h_push;
  logic h_room;
  logic c_push;
  logic c_room;
  // The queue counts go unused because in_ready already gives the room
  /* verilator lint_off UNUSEDSIGNAL */
  logic [OUT_CW-1:0] h_count;
  logic [OUT_CW-1:0] c_count;
  /* verilator lint_on UNUSEDSIGNAL */

  typedef struct packed {
    logic first;
    logic last;
    logic [POS_W-1:0] row;
    logic [VWORD_W-1:0] word;
    logic [LANES-1:0][ACT_W-1:0] data;
  } h_beat_t;

  typedef struct packed {
    logic last;
    creg_e region;
    logic [SLOT_W-1:0] slot;
    logic [VWORD_W-1:0] word;
    logic [LANES-1:0][CODE_W-1:0] code;
    logic [AMAX_W-1:0] amax;
  } c_beat_t;

  h_beat_t h_in;
  h_beat_t h_out;
  logic h_valid;
  c_beat_t c_in;
  c_beat_t c_out;
  logic c_valid;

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

  // We release the divider from the room of two-entry output queues rather
  // than from the write readies, which keeps vec_wr.ready and code_wr.ready
  // off rsp_ready. Two entries still pass one write per cycle.
  assign rsp_ready = ctx_valid && (ctx_out.to_codes ? c_room : h_room);
  assign rsp_take = rsp_valid && rsp_ready;
  assign h_push = rsp_take && !ctx_out.to_codes;
  assign c_push = rsp_take && ctx_out.to_codes;

  // Output queues
  always_comb begin
    h_in.first = rsp_tag[TAG_FIRST];
    h_in.last = rsp_last;
    h_in.row = POS_W'(ctx_out.slot[0]);
    h_in.word = rsp_tag[VWORD_W-1:0];
    h_in.data = rsp_quo;
    c_in.last = rsp_last;
    c_in.region = ctx_out.region;
    c_in.slot = ctx_out.slot;
    c_in.word = rsp_tag[VWORD_W-1:0];
    c_in.amax = ctx_out.amax;
    for (int lane = 0; lane < LANES; lane++) begin
      c_in.code[lane] = rsp_quo[lane][CODE_W-1:0];
    end
  end

  sn_fifo #(
      .WIDTH($bits(h_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_h_out (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(h_push),
      .in_ready(h_room),
      .in_data(h_in),
      .out_valid(h_valid),
      .out_ready(vec_wr.ready),
      .out_data(h_out),
      .count(h_count)
  );

  sn_fifo #(
      .WIDTH($bits(c_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_c_out (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(c_push),
      .in_ready(c_room),
      .in_data(c_in),
      .out_valid(c_valid),
      .out_ready(code_wr.ready),
      .out_data(c_out),
      .count(c_count)
  );

  assign vec_wr.valid = h_valid;
  assign vec_wr.region = VREG_H;
  assign vec_wr.row = h_out.row;
  assign vec_wr.word = h_out.word;
  assign vec_wr.data = h_out.data;

  assign code_wr.valid = c_valid;
  assign code_wr.region = c_out.region;
  assign code_wr.slot = c_out.slot;
  assign code_wr.word = c_out.word;
  assign code_wr.code = c_out.code;
  assign code_wr.amax_valid = 1'b1;
  assign code_wr.amax = c_out.amax;

  assign row_done = c_valid && code_wr.ready && c_out.last;

  // H maximum, counted from the writes the scratchpad has accepted
  sn_nrm_amax u_h_max (
      .clk(clk),
      .rst_n(rst_n),
      .clear(flush),
      .in_valid(h_valid && vec_wr.ready),
      .in_first(h_out.first),
      .in_last(h_out.last),
      .in_data(h_out.data),
      .out_valid(hmax_valid),
      .out_max(hmax)
  );

endmodule
