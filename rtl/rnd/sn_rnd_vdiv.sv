// Vector divider shared by the norm and attention units. A client owns the
// divider from its first beat to its last, responses go back to the client
// that sent them, and a beat is admitted only when the response FIFO is sure
// to have room, since the core pipeline cannot be held.
module sn_rnd_vdiv
  import sn_pkg::*;
#(
    parameter int BUILT_LANES = LANES
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    sn_vdiv_if.divider vdiv_nrm,
    sn_vdiv_if.divider vdiv_att
);

  localparam int TAG_W = 16;
  localparam int LATENCY = 9;
  localparam int DEPTH = LATENCY + 3;
  localparam int OCC_W = $clog2(DEPTH + 1);

  typedef enum logic [1:0] {
    OWNER_NONE,
    OWNER_NRM,
    OWNER_ATT
  } owner_e;

  typedef struct packed {
    logic to_att;
    logic [TAG_W-1:0] tag;
    logic last;
  } side_t;

  typedef struct packed {
    logic [LANES-1:0][ACT_W-1:0] quo;
    side_t side;
  } response_t;

  // Ownership, alternating when both clients wait
  owner_e owner;
  logic prefer_att;
  logic [OCC_W-1:0] occupancy;
  logic room;
  logic core_valid;
  logic core_ready;
  logic core_first;
  logic [LANES-1:0][DIV_NUM_W-1:0] core_num;
  logic [DIV_DEN_W-1:0] core_den;
  side_t core_side;
  logic core_accept;
  logic core_last;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      owner <= OWNER_NONE;
      prefer_att <= 1'b0;
    end else begin
      case (owner)
        OWNER_NONE: begin
          if (vdiv_att.req_valid && (prefer_att || !vdiv_nrm.req_valid)) begin
            owner <= OWNER_ATT;
            prefer_att <= 1'b0;
          end else if (vdiv_nrm.req_valid) begin
            owner <= OWNER_NRM;
            prefer_att <= 1'b1;
          end
        end
        default: begin
          if (core_accept && core_last) begin
            owner <= OWNER_NONE;
          end
        end
      endcase
    end
  end

  assign room = (occupancy < OCC_W'(DEPTH));

  // The first flag of a beat follows from the last flag of the beat before.
  // We use that instead of req_first to keep the client's first flag off
  // req_ready, which the core derives from it.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      core_first <= 1'b1;
    end else if (core_accept) begin
      core_first <= core_last;
    end
  end

  always_comb begin
    if (owner == OWNER_ATT) begin
      core_valid = vdiv_att.req_valid && room;
      core_num   = vdiv_att.req_num;
      core_den   = vdiv_att.req_den;
      core_last  = vdiv_att.req_last;
      core_side  = '{to_att: 1'b1, tag: vdiv_att.req_tag, last: vdiv_att.req_last};
    end else begin
      core_valid = vdiv_nrm.req_valid && room && (owner == OWNER_NRM);
      core_num   = vdiv_nrm.req_num;
      core_den   = vdiv_nrm.req_den;
      core_last  = vdiv_nrm.req_last;
      core_side  = '{to_att: 1'b0, tag: vdiv_nrm.req_tag, last: vdiv_nrm.req_last};
    end
  end

  assign core_accept = core_valid && core_ready;
  assign vdiv_nrm.req_ready = (owner == OWNER_NRM) && room && core_ready;
  assign vdiv_att.req_ready = (owner == OWNER_ATT) && room && core_ready;

  // Core
  logic out_valid;
  logic [LANES-1:0][ACT_W-1:0] out_quo;
  side_t out_side;

  sn_rnd_vdiv_core #(
      .NUM_W (DIV_NUM_W),
      .DEN_W (DIV_DEN_W),
      .OUT_W (ACT_W),
      .LANES (LANES),
      .SIDE_W($bits(side_t))
  ) u_core (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(core_valid),
      .in_ready(core_ready),
      .in_first(core_first),
      .in_num(core_num),
      .in_den(core_den),
      .in_side(core_side),
      .out_valid(out_valid),
      .out_quo(out_quo),
      .out_side(out_side)
  );

  // Responses in order, each to its own client
  logic rsp_in_ready;
  logic [OCC_W-1:0] rsp_count;
  logic rsp_valid;
  logic rsp_pop;
  response_t rsp_head;
  logic [LANES-1:0][ACT_W-1:0] built_quo;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      built_quo[lane] = (lane < BUILT_LANES) ? out_quo[lane] : '0;
    end
  end

  sn_fifo #(
      .WIDTH($bits(response_t)),
      .DEPTH(DEPTH)
  ) u_rsp_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(out_valid),
      .in_ready(rsp_in_ready),
      .in_data({built_quo, out_side}),
      .out_valid(rsp_valid),
      .out_ready(rsp_pop),
      .out_data(rsp_head),
      .count(rsp_count)
  );

  assign vdiv_nrm.rsp_valid = rsp_valid && !rsp_head.side.to_att;
  assign vdiv_att.rsp_valid = rsp_valid && rsp_head.side.to_att;
  assign rsp_pop = rsp_head.side.to_att ? vdiv_att.rsp_ready : vdiv_nrm.rsp_ready;

  assign vdiv_nrm.rsp_quo = rsp_head.quo;
  assign vdiv_nrm.rsp_tag = rsp_head.side.tag;
  // Last flags are qualified by valid, so an empty FIFO never shows an X
  assign vdiv_nrm.rsp_last = vdiv_nrm.rsp_valid && rsp_head.side.last;
  assign vdiv_att.rsp_quo = rsp_head.quo;
  assign vdiv_att.rsp_tag = rsp_head.side.tag;
  assign vdiv_att.rsp_last = vdiv_att.rsp_valid && rsp_head.side.last;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      occupancy <= '0;
    end else begin
      occupancy <= occupancy + OCC_W'(core_accept) - OCC_W'(rsp_valid && rsp_pop);
    end
  end

endmodule
