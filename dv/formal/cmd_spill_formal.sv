// Formal top: the sequencer of sn_cmd with its job and units free, for the spill rules
module cmd_spill_formal
  import sn_pkg::*;
#(
    parameter int FFN_ROWS = 64
) (
    input logic clk,
    input logic rst_n,
    input logic halt,

    input logic run_valid,
    input logic run_prefill,
    input logic run_last_only,
    input logic run_decode,
    input logic run_spill,
    input logic [COUNT_W-1:0] run_rows,
    input logic [COUNT_W-1:0] run_head_first,
    input logic [LAYER_W:0] layers,
    input logic [ADDR_W-1:0] logit_addr,
    input logic [31:0] rand_word,

    input logic tok_rd_valid,
    input logic [TOKEN_W-1:0] tok_rd_token,

    input logic wld_ready,
    input logic wld_done,
    input logic tmx_ready,
    input logic tmx_done,
    input logic nrm_ready,
    input logic nrm_done,
    input logic att_ready,
    input logic att_done,
    input logic head_ready,
    input logic head_op_done,
    input logic [TOKEN_W-1:0] head_data,
    input logic spm_ready,
    input logic spm_done,
    input logic bus_wr_idle,
    input logic sink_kv_done,
    input logic sink_ffn_done
);

  logic run_done;
  logic tok_rd;
  logic [POS_W-1:0] tok_rd_row;
  logic head_done;
  logic [TOKEN_W-1:0] head_token;
  op_t op;
  logic wld_valid;
  logic tmx_valid;
  logic nrm_valid;
  logic att_valid;
  logic head_valid;
  logic spm_valid;

  // Design under proof, without layer boundaries
  sn_cmd_layer #(
      .FFN_ROWS(FFN_ROWS)
  ) u_layer (
      .clk(clk),
      .rst_n(rst_n),
      .halt(halt),
      .run_valid(run_valid),
      .run_prefill(run_prefill),
      .run_last_only(run_last_only),
      .run_decode(run_decode),
      .run_spill(run_spill),
      .run_rows(run_rows),
      .run_head_first(run_head_first),
      .layers(layers),
      .logit_addr(logit_addr),
      .rand_word(rand_word),
      .run_done(run_done),
      .run_batched(1'b0),
      .run_live(2'b01),
      .run_decode1(1'b0),
      .run_spill1(1'b0),
      .run_rows1('0),
      .window(COUNT_W'(C_MAX)),
      .logit_addr1('0),
      .rand_word1('0),
      .layer_switch(1'b0),
      .bnd_req(),
      .bnd_go(1'b1),
      .bnd_park(1'b0),
      .park_ctx(),
      .resume_valid(1'b0),
      .resume_ctx('0),
      .tok_rd(tok_rd),
      .tok_rd_row(tok_rd_row),
      .tok_rd_seq(),
      .tok_rd_valid(tok_rd_valid),
      .tok_rd_token(tok_rd_token),
      .head_done(head_done),
      .head_token(head_token),
      .head_token1(),
      .op(op),
      .wld_valid(wld_valid),
      .wld_ready(wld_ready),
      .wld_done(wld_done),
      .tmx_valid(tmx_valid),
      .tmx_ready(tmx_ready),
      .tmx_done(tmx_done),
      .nrm_valid(nrm_valid),
      .nrm_ready(nrm_ready),
      .nrm_done(nrm_done),
      .att_valid(att_valid),
      .att_ready(att_ready),
      .att_done(att_done),
      .head_valid(head_valid),
      .head_ready(head_ready),
      .head_op_done(head_op_done),
      .head_data(head_data),
      .head_data1('0),
      .spm_valid(spm_valid),
      .spm_ready(spm_ready),
      .spm_done(spm_done),
      .bus_wr_idle(bus_wr_idle),
      .sink_kv_done(sink_kv_done),
      .sink_ffn_done(sink_ffn_done)
  );

  // Reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assume property (@(posedge clk) started || !rst_n);

endmodule
