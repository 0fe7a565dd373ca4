// Assertions for sn_dma_realign
module sn_dma_realign_chk #(
    parameter int CLIENTS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic [CLIENTS-1:0] spill_valid,
    input logic [CLIENTS-1:0] take_first,
    input logic [CLIENTS-1:0] take_second,
    input logic beat_valid,
    input logic beat_extra,
    input logic [1:0] beat_offset
);

  // A spilled beat leaves room for at most one new beat of its client
  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    a_spill_room :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
        spill_valid[c] |-> !(take_first[c] && take_second[c]));
  end

  a_extra_offset :
  assert property (@(posedge clk) disable iff (!rst_n) (beat_valid && beat_extra) |->
      (beat_offset != 2'd0));

endmodule

bind sn_dma_realign sn_dma_realign_chk #(.CLIENTS(CLIENTS)) u_sn_dma_realign_chk (.*);
