// Assertions for the vector divider arbiter and response FIFO
module sn_rnd_vdiv_chk #(
    parameter int DEPTH = 12,
    parameter int OCC_W = 4
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic [OCC_W-1:0] occupancy,
    input logic out_valid,
    input logic rsp_in_ready,
    input logic [OCC_W-1:0] rsp_count,
    input logic core_first,
    input logic nrm_req_first,
    input logic att_req_first,
    input logic nrm_req_accept,
    input logic att_req_accept,
    input logic nrm_rsp_valid,
    input logic att_rsp_valid,
    input logic nrm_rsp_accept,
    input logic att_rsp_accept
);

  a_occupancy_bound :
  assert property (@(posedge clk) disable iff (!rst_n || flush) occupancy <= OCC_W'(DEPTH));

  a_rsp_room :
  assert property (@(posedge clk) disable iff (!rst_n || flush) out_valid |-> rsp_in_ready);

  a_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n || flush) !(nrm_req_accept && att_req_accept));

  // The divider takes the first flag from the previous last flag
  a_nrm_first :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      nrm_req_accept |-> (nrm_req_first == core_first));

  a_att_first :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      att_req_accept |-> (att_req_first == core_first));

  a_one_response :
  assert property (@(posedge clk) disable iff (!rst_n || flush) !(nrm_rsp_valid && att_rsp_valid));

  // Every response goes to a client with a beat outstanding
  logic [OCC_W-1:0] nrm_outstanding;
  logic [OCC_W-1:0] att_outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      nrm_outstanding <= '0;
      att_outstanding <= '0;
    end else begin
      nrm_outstanding <= nrm_outstanding + OCC_W'(nrm_req_accept) - OCC_W'(nrm_rsp_accept);
      att_outstanding <= att_outstanding + OCC_W'(att_req_accept) - OCC_W'(att_rsp_accept);
    end
  end

  a_nrm_routing :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      nrm_rsp_valid |-> (nrm_outstanding != '0));

  a_att_routing :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      att_rsp_valid |-> (att_outstanding != '0));

  a_outstanding_total :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (nrm_outstanding + att_outstanding) == occupancy);

  a_fifo_within_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n || flush) rsp_count <= occupancy);

endmodule

bind sn_rnd_vdiv sn_rnd_vdiv_chk #(
    .DEPTH(DEPTH),
    .OCC_W(OCC_W)
) u_sn_rnd_vdiv_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .occupancy(occupancy),
    .out_valid(out_valid),
    .rsp_in_ready(rsp_in_ready),
    .rsp_count(rsp_count),
    .core_first(core_first),
    .nrm_req_first(vdiv_nrm.req_first),
    .att_req_first(vdiv_att.req_first),
    .nrm_req_accept(vdiv_nrm.req_valid && vdiv_nrm.req_ready),
    .att_req_accept(vdiv_att.req_valid && vdiv_att.req_ready),
    .nrm_rsp_valid(vdiv_nrm.rsp_valid),
    .att_rsp_valid(vdiv_att.rsp_valid),
    .nrm_rsp_accept(vdiv_nrm.rsp_valid && vdiv_nrm.rsp_ready),
    .att_rsp_accept(vdiv_att.rsp_valid && vdiv_att.rsp_ready)
);
