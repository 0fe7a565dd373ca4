// Formal top: the bus clients of wld, head and spm stay quiet after a flush
module abort_quiet_formal
  import sn_pkg::*;
#(
    parameter int C_CAP = C_MAX,
    parameter int H_CAP = H_MAX,
    parameter int F_CAP = F_MAX
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input job_t job_choice,

    // Operations, index 0 wld, 1 head, 2 spm
    input logic [2:0] op_valid_choice,
    input op_t  [2:0] op_choice,

    // sn_dma side, index 0 wld, 1 head, 2 spm for reads and 0 head, 1 spm for writes
    input logic [2:0] rd_req_ready_choice,
    input logic [2:0] rd_data_valid_choice,
    input logic [2:0][BEAT_W-1:0] rd_data_choice,
    input logic [2:0] rd_data_last_choice,
    input logic [2:0] rd_data_err_choice,
    input logic [1:0] wr_req_ready_choice,
    input logic [1:0] wr_data_ready_choice,

    // Weight loader ports
    input logic tile_ready_choice,

    // Table entries seen by head
    input logic tbl_valid_choice,
    input tbl_e tbl_id_choice,
    input logic [TBL_INDEX_W-1:0] tbl_index_choice,
    input logic [31:0] tbl_data_choice,

    // Scratchpad clients other than head, index 0 nrm, 1 att, 2 ffn
    input logic [2:0] vec_rd_valid_choice,
    input vreg_e [2:0] vec_rd_region_choice,
    input logic [2:0][POS_W-1:0] vec_rd_row_choice,
    input logic [2:0][VWORD_W-1:0] vec_rd_word_choice,
    input logic [2:0] vec_wr_valid_choice,
    input vreg_e [2:0] vec_wr_region_choice,
    input logic [2:0][POS_W-1:0] vec_wr_row_choice,
    input logic [2:0][VWORD_W-1:0] vec_wr_word_choice,
    input logic [2:0][LANES-1:0][ACT_W-1:0] vec_wr_data_choice,
    input logic tmx_code_valid_choice,
    input creg_e tmx_code_region_choice,
    input logic [SLOT_W-1:0] tmx_code_slot_choice,
    input logic [SLICE_W-1:0] tmx_code_slice_choice,
    input logic nrm_code_valid_choice,
    input creg_e nrm_code_region_choice,
    input logic [SLOT_W-1:0] nrm_code_slot_choice,
    input logic [VWORD_W-1:0] nrm_code_word_choice,
    input logic [LANES-1:0][CODE_W-1:0] nrm_code_choice,
    input logic nrm_amax_valid_choice,
    input logic [AMAX_W-1:0] nrm_amax_choice,
    input logic kv_wr_valid_choice,
    input logic kv_wr_is_v_choice,
    input logic [POS_W-1:0] kv_wr_pos_choice,
    input logic [HEAD_W-1:0] kv_wr_head_choice,
    input logic [1:0] kv_wr_word_choice,
    input logic [LANES-1:0][CODE_W-1:0] kv_wr_code_choice,
    input logic [AMAX_W-1:0] kv_wr_amax_choice,
    input logic kv_wr_last_choice,
    input logic kv_rd_valid_choice,
    input logic kv_rd_is_v_choice,
    input logic [POS_W-1:0] kv_rd_pos_choice,
    input logic [1:0] kv_rd_group_choice
);

  sn_job_if job_bus ();
  sn_op_if op_wld ();
  sn_op_if op_head ();
  sn_op_if op_spm ();
  sn_dma_rd_if rd_wld ();
  sn_dma_rd_if rd_head ();
  sn_dma_rd_if rd_spm ();
  sn_dma_wr_if wr_head ();
  sn_dma_wr_if wr_spm ();
  sn_tile_if tile ();
  sn_tbl_if tbl_wld ();
  sn_tbl_if tbl_head ();
  sn_vec_wr_if vec_wr_head ();
  sn_code_rd_if code_rd_head ();
  sn_vec_rd_if vec_rd_nrm ();
  sn_vec_rd_if vec_rd_att ();
  sn_vec_rd_if vec_rd_ffn ();
  sn_vec_wr_if vec_wr_nrm ();
  sn_vec_wr_if vec_wr_att ();
  sn_vec_wr_if vec_wr_ffn ();
  sn_code_rd_if code_rd_tmx ();
  sn_code_wr_if code_wr_nrm ();
  sn_kv_wr_if kv_wr ();
  sn_kv_rd_if kv_rd ();
  sn_sink_if sink ();

  // Units under proof, as built
  sn_wld #(
      .F_CAP(F_CAP)
  ) u_wld (
      .clk(clk),
      .rst_n(rst_n),
      .job(job_bus.wld),
      .op(op_wld.unit),
      .dma_rd(rd_wld.client),
      .tile(tile.loader),
      .tbl(tbl_wld.loader)
  );

  sn_head #(
      .H_CAP(H_CAP)
  ) u_head (
      .clk(clk),
      .rst_n(rst_n),
      .job(job_bus.unit),
      .op(op_head.unit),
      .tbl(tbl_head.owner),
      .dma_rd(rd_head.client),
      .dma_wr(wr_head.client),
      .vec_wr(vec_wr_head.client),
      .code_rd(code_rd_head.client)
  );

  sn_spm #(
      .C_CAP(C_CAP),
      .H_CAP(H_CAP),
      .F_CAP(F_CAP)
  ) u_spm (
      .clk(clk),
      .rst_n(rst_n),
      .job(job_bus.unit),
      .op(op_spm.unit),
      .vec_rd_nrm(vec_rd_nrm.spm),
      .vec_rd_att(vec_rd_att.spm),
      .vec_rd_ffn(vec_rd_ffn.spm),
      .vec_wr_nrm(vec_wr_nrm.spm),
      .vec_wr_att(vec_wr_att.spm),
      .vec_wr_ffn(vec_wr_ffn.spm),
      .vec_wr_head(vec_wr_head.spm),
      .code_rd_tmx(code_rd_tmx.spm),
      .code_rd_head(code_rd_head.spm),
      .code_wr_nrm(code_wr_nrm.spm),
      .kv_wr(kv_wr.spm),
      .kv_rd(kv_rd.spm),
      .dma_rd(rd_spm.client),
      .dma_wr(wr_spm.client),
      .sink(sink.sink)
  );

  // Job and operations
  assign job_bus.job = job_choice;
  assign job_bus.flush = flush;

  assign op_wld.valid = op_valid_choice[0];
  assign op_wld.op = op_choice[0];
  assign op_head.valid = op_valid_choice[1];
  assign op_head.op = op_choice[1];
  assign op_spm.valid = op_valid_choice[2];
  assign op_spm.op = op_choice[2];

  // sn_dma side
  assign rd_wld.req_ready = rd_req_ready_choice[0];
  assign rd_wld.data_valid = rd_data_valid_choice[0];
  assign rd_wld.data = rd_data_choice[0];
  assign rd_wld.data_last = rd_data_last_choice[0];
  assign rd_wld.data_err = rd_data_err_choice[0];
  assign rd_head.req_ready = rd_req_ready_choice[1];
  assign rd_head.data_valid = rd_data_valid_choice[1];
  assign rd_head.data = rd_data_choice[1];
  assign rd_head.data_last = rd_data_last_choice[1];
  assign rd_head.data_err = rd_data_err_choice[1];
  assign rd_spm.req_ready = rd_req_ready_choice[2];
  assign rd_spm.data_valid = rd_data_valid_choice[2];
  assign rd_spm.data = rd_data_choice[2];
  assign rd_spm.data_last = rd_data_last_choice[2];
  assign rd_spm.data_err = rd_data_err_choice[2];
  assign wr_head.req_ready = wr_req_ready_choice[0];
  assign wr_head.data_ready = wr_data_ready_choice[0];
  assign wr_spm.req_ready = wr_req_ready_choice[1];
  assign wr_spm.data_ready = wr_data_ready_choice[1];

  // Other unit ports
  assign tile.ready = tile_ready_choice;
  assign tbl_head.valid = tbl_valid_choice;
  assign tbl_head.id = tbl_id_choice;
  assign tbl_head.index = tbl_index_choice;
  assign tbl_head.data = tbl_data_choice;

  // Scratchpad clients other than head, free
  assign vec_rd_nrm.req_valid = vec_rd_valid_choice[0];
  assign vec_rd_nrm.req_region = vec_rd_region_choice[0];
  assign vec_rd_nrm.req_row = vec_rd_row_choice[0];
  assign vec_rd_nrm.req_word = vec_rd_word_choice[0];
  assign vec_rd_att.req_valid = vec_rd_valid_choice[1];
  assign vec_rd_att.req_region = vec_rd_region_choice[1];
  assign vec_rd_att.req_row = vec_rd_row_choice[1];
  assign vec_rd_att.req_word = vec_rd_word_choice[1];
  assign vec_rd_ffn.req_valid = vec_rd_valid_choice[2];
  assign vec_rd_ffn.req_region = vec_rd_region_choice[2];
  assign vec_rd_ffn.req_row = vec_rd_row_choice[2];
  assign vec_rd_ffn.req_word = vec_rd_word_choice[2];
  assign vec_wr_nrm.valid = vec_wr_valid_choice[0];
  assign vec_wr_nrm.region = vec_wr_region_choice[0];
  assign vec_wr_nrm.row = vec_wr_row_choice[0];
  assign vec_wr_nrm.word = vec_wr_word_choice[0];
  assign vec_wr_nrm.data = vec_wr_data_choice[0];
  assign vec_wr_att.valid = vec_wr_valid_choice[1];
  assign vec_wr_att.region = vec_wr_region_choice[1];
  assign vec_wr_att.row = vec_wr_row_choice[1];
  assign vec_wr_att.word = vec_wr_word_choice[1];
  assign vec_wr_att.data = vec_wr_data_choice[1];
  assign vec_wr_ffn.valid = vec_wr_valid_choice[2];
  assign vec_wr_ffn.region = vec_wr_region_choice[2];
  assign vec_wr_ffn.row = vec_wr_row_choice[2];
  assign vec_wr_ffn.word = vec_wr_word_choice[2];
  assign vec_wr_ffn.data = vec_wr_data_choice[2];
  assign code_rd_tmx.req_valid = tmx_code_valid_choice;
  assign code_rd_tmx.req_region = tmx_code_region_choice;
  assign code_rd_tmx.req_slot = tmx_code_slot_choice;
  assign code_rd_tmx.req_slice = tmx_code_slice_choice;
  assign code_wr_nrm.valid = nrm_code_valid_choice;
  assign code_wr_nrm.region = nrm_code_region_choice;
  assign code_wr_nrm.slot = nrm_code_slot_choice;
  assign code_wr_nrm.word = nrm_code_word_choice;
  assign code_wr_nrm.code = nrm_code_choice;
  assign code_wr_nrm.amax_valid = nrm_amax_valid_choice;
  assign code_wr_nrm.amax = nrm_amax_choice;
  assign kv_wr.valid = kv_wr_valid_choice;
  assign kv_wr.is_v = kv_wr_is_v_choice;
  assign kv_wr.pos = kv_wr_pos_choice;
  assign kv_wr.head = kv_wr_head_choice;
  assign kv_wr.word = kv_wr_word_choice;
  assign kv_wr.code = kv_wr_code_choice;
  assign kv_wr.amax = kv_wr_amax_choice;
  assign kv_wr.last = kv_wr_last_choice;
  assign kv_rd.req_valid = kv_rd_valid_choice;
  assign kv_rd.req_is_v = kv_rd_is_v_choice;
  assign kv_rd.req_pos = kv_rd_pos_choice;
  assign kv_rd.req_group = kv_rd_group_choice;

  // Reset in the first cycle only
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  assume property (@(posedge clk) rst_n == started);

  // A unit is quiet from a flush until it takes its next operation. sn_cmd
  // offers none from the fault to the end of the job, which covers the drain.
  logic [2:0] take;
  logic [2:0] quiet;

  assign take = {
    op_spm.valid && op_spm.ready, op_head.valid && op_head.ready, op_wld.valid && op_wld.ready
  };

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      quiet <= '1;
    end else begin
      quiet <= quiet & ~take;
    end
  end

  a_wld_quiet :
  assert property (@(posedge clk) !started || !quiet[0] || !rd_wld.req_valid);
  a_head_quiet :
  assert property (@(posedge clk) !started || !quiet[1] ||
      !(rd_head.req_valid || wr_head.req_valid || wr_head.data_valid));
  a_spm_quiet :
  assert property (@(posedge clk) !started || !quiet[2] ||
      !(rd_spm.req_valid || wr_spm.req_valid || wr_spm.data_valid));

  // The requesting state machines of each unit are idle while it is quiet.
  // These name internal signals and must follow the RTL.
`ifndef NO_INVARIANTS
  a_wld_idle :
  assert property (@(posedge clk) !started || !quiet[0] || (!u_wld.tbl_busy && u_wld.fetch_idle));
  a_head_idle :
  assert property (@(posedge clk) !started || !quiet[1] ||
      (op_head.ready && !u_head.u_fetch.req_valid && u_head.u_fetch.e8_left == '0 &&
       u_head.u_fetch.g_left == '0 && !u_head.wr_req && !u_head.wr_open));
  a_spm_idle :
  assert property (@(posedge clk) !started || !quiet[2] ||
      (op_spm.ready && !u_spm.u_spill.issue_active && !u_spm.u_spill.spill_request &&
       !u_spm.u_spill.spill_data && !u_spm.u_spill.request_active));
`endif

  // Each client does request, so the quiet properties are not empty
  c_wld_read :
  cover property (@(posedge clk) started && rd_wld.req_valid);
  c_head_read :
  cover property (@(posedge clk) started && rd_head.req_valid);
  c_head_write :
  cover property (@(posedge clk) started && wr_head.req_valid);
  c_spm_read :
  cover property (@(posedge clk) started && rd_spm.req_valid);
  c_spm_write :
  cover property (@(posedge clk) started && wr_spm.req_valid);
  c_head_after_flush :
  cover property (@(posedge clk) started && $past(flush) && quiet[1] && op_head.valid);

endmodule
