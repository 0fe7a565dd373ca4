// Weight loader. Matmuls are fetched panel by panel into two panel buffers
// and streamed to sn_tmx as 64x32 tiles, so the next panel (or the next
// matmul's first panel) lands while the array works on the current one.
// Table loads share the read port and run only while no matmul is open.
module sn_wld #(
    parameter int F_CAP = sn_pkg::F_MAX,
    // Line slots filled by the unpacker, fewer only in the layout build
    parameter int BUILT_SLOTS = 8,
    // Line banks (rows of a tile beat) built, fewer only in the layout build
    parameter int BUILT_BANKS = 4,
    // Beats of the table landing queue, at least 8, fewer only in the layout
    // build
    parameter int TBL_DEPTH = 16
) (
    input logic clk,
    input logic rst_n,
    sn_job_if.wld job,
    sn_op_if.unit op,
    sn_dma_rd_if.client dma_rd,
    sn_tile_if.loader tile,
    sn_tbl_if.loader tbl
);
  import sn_pkg::*;

  localparam int LINES = (F_CAP + 127) / 128;
  localparam int LINE_AW = (LINES > 1) ? $clog2(LINES) : 1;
  localparam int BANKS = 4;
  localparam int LINE_W = 256;
  localparam int BANK_AW = 4 + LINE_AW;
  localparam int SEG_WORDS_W = 13;
  localparam int ROW_WORDS_W = 7;

  logic flush;
  assign flush = job.flush;

  // Operation accept
  logic offered;
  logic is_matmul;
  logic take;
  logic fetch_idle;
  logic stream_idle;
  logic tbl_busy;
  logic tbl_done;
  logic mm_done;
  logic [1:0] mm_open;

  // An operation is taken at the earliest in the cycle after it is offered,
  // judged by its kind from the cycle before, so ready never waits on the op
  // bus. sn_cmd holds an offered operation until it is taken.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      offered <= 1'b0;
    end else begin
      offered <= op.valid && !take;
    end
  end

  always_ff @(posedge clk) begin
    is_matmul <= (op.op.kind == OP_MATMUL);
  end

  assign op.ready = offered && !tbl_busy && fetch_idle &&
      (is_matmul ? (mm_open < 2'd2) : (mm_open == 2'd0 && stream_idle));
  assign take = op.valid && op.ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      mm_open <= '0;
    end else begin
      mm_open <= mm_open + 2'(take && is_matmul) - 2'(mm_done);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      op.done <= 1'b0;
    end else begin
      op.done <= tbl_done || mm_done;
    end
  end

  assign op.done_data = '0;

  // Code 3 fault, raised once until flushed
  logic bad_valid;
  logic [31:0] bad_detail;
  logic faulted;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      faulted  <= 1'b0;
      op.fault <= 1'b0;
    end else begin
      op.fault <= bad_valid && !faulted;
      if (bad_valid) begin
        faulted <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (bad_valid && !faulted) begin
      op.fault_data <= bad_detail;
    end
  end

  assign op.fault_code = CODE_BAD_TRIT;

  // Table loader
  logic tbl_req_valid;
  logic [ADDR_W-1:0] tbl_req_addr;
  logic [DMA_WORDS_W-1:0] tbl_req_words;

  sn_wld_tbl #(
      .DEPTH(TBL_DEPTH)
  ) u_tbl (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .job_d(job.job.d),
      .job_layers(job.job.layers),
      .job_p_rope(job.job.p_rope),
      .job_exp_base(job.job.exp_base),
      .job_sig_base(job.job.sig_base),
      .job_cos_base(job.job.cos_base),
      .job_sin_base(job.job.sin_base),
      .job_alpha_base(job.job.alpha_base),
      .job_norm_base(job.job.norm_base),
      .start(take && !is_matmul),
      .start_norm(op.op.kind == OP_TBL_NORM),
      .start_norm_sel(op.op.norm_sel),
      .start_wsel(op.op.wsel),
      .busy(tbl_busy),
      .done(tbl_done),
      .req_valid(tbl_req_valid),
      .req_ready(dma_rd.req_ready),
      .req_addr(tbl_req_addr),
      .req_words(tbl_req_words),
      .data_valid(dma_rd.data_valid),
      .data(dma_rd.data),
      .tbl_valid(tbl.valid),
      .tbl_id(tbl.id),
      .tbl_index(tbl.index),
      .tbl_data(tbl.data)
  );

  // Panel fetch
  logic mm_req_valid;
  logic mm_req_ready;
  logic [ADDR_W-1:0] mm_req_addr;
  logic [DMA_WORDS_W-1:0] mm_req_words;
  logic [1:0] buf_busy;
  logic claim_valid;
  logic claim_buf;
  matrix_e claim_matrix;
  logic claim_pair;
  logic [FDIM_W-1:0] claim_out_base;
  logic [BCOUNT_W-1:0] claim_out_rows;
  logic [SLICE_W-1:0] claim_slices;
  logic claim_half;
  logic claim_last;
  logic seg_valid;
  logic seg_pop;
  logic seg_buf;
  logic seg_upper;
  logic [SEG_WORDS_W-1:0] seg_words;
  logic [ROW_WORDS_W-1:0] seg_row_words;
  logic seg_last;
  matrix_e seg_matrix;
  logic [FDIM_W-1:0] seg_row_base;
  logic [LAYER_W-1:0] seg_layer;

  assign mm_req_ready = dma_rd.req_ready && !tbl_busy;

  sn_wld_fetch u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .job_d(job.job.d),
      .job_f(job.job.f),
      .job_trit_base(job.job.trit_base),
      .job_layer_bytes(job.job.layer_bytes),
      .start(take && is_matmul),
      .start_layer(op.op.layer),
      .start_matrix(op.op.matrix),
      .idle(fetch_idle),
      .req_valid(mm_req_valid),
      .req_ready(mm_req_ready),
      .req_addr(mm_req_addr),
      .req_words(mm_req_words),
      .buf_busy(buf_busy),
      .claim_valid(claim_valid),
      .claim_buf(claim_buf),
      .claim_matrix(claim_matrix),
      .claim_pair(claim_pair),
      .claim_out_base(claim_out_base),
      .claim_out_rows(claim_out_rows),
      .claim_slices(claim_slices),
      .claim_half(claim_half),
      .claim_last(claim_last),
      .seg_valid(seg_valid),
      .seg_pop(seg_pop),
      .seg_buf(seg_buf),
      .seg_upper(seg_upper),
      .seg_words(seg_words),
      .seg_row_words(seg_row_words),
      .seg_last(seg_last),
      .seg_matrix(seg_matrix),
      .seg_row_base(seg_row_base),
      .seg_layer(seg_layer)
  );

  // One read client port for both
  assign dma_rd.req_valid = tbl_busy ? tbl_req_valid : mm_req_valid;
  assign dma_rd.req_addr  = tbl_busy ? tbl_req_addr : mm_req_addr;
  assign dma_rd.req_src   = SRC_SHARED;
  assign dma_rd.req_words = tbl_busy ? tbl_req_words : mm_req_words;

  // Unpack into lines
  logic [BANKS-1:0] wr_en;
  logic [BANKS-1:0] wr_buf;
  logic [BANKS-1:0][BANK_AW-1:0] wr_addr;
  logic [BANKS-1:0][LINE_W-1:0] wr_data;
  logic full_valid;
  logic full_buf;

  sn_wld_unpack #(
      .LINE_AW(LINE_AW),
      .BUILT_SLOTS(BUILT_SLOTS)
  ) u_unpack (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .seg_valid(seg_valid),
      .seg_pop(seg_pop),
      .seg_buf(seg_buf),
      .seg_upper(seg_upper),
      .seg_words(seg_words),
      .seg_row_words(seg_row_words),
      .seg_last(seg_last),
      .seg_matrix(seg_matrix),
      .seg_row_base(seg_row_base),
      .seg_layer(seg_layer),
      .data_valid(dma_rd.data_valid && !tbl_busy),
      .data(dma_rd.data),
      .data_err(dma_rd.data_err),
      .wr_en(wr_en),
      .wr_buf(wr_buf),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .full_valid(full_valid),
      .full_buf(full_buf),
      .bad_valid(bad_valid),
      .bad_detail(bad_detail)
  );

  // Panel buffers, four line banks each
  logic [1:0] rd_en;
  logic [BANK_AW-1:0] rd_addr;
  logic [1:0][BANKS-1:0][LINE_W-1:0] rd_data;
  logic [1:0][BANKS-1:0] bank_we;

  for (genvar x = 0; x < 2; x++) begin : g_buf
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      assign bank_we[x][b] = wr_en[b] && (wr_buf[b] == 1'(x));

      if (b < BUILT_BANKS) begin : g_built
        sn_ram_sp #(
            .WIDTH(LINE_W),
            .DEPTH(16 << LINE_AW)
        ) u_ram (
            .clk(clk),
            .en(bank_we[x][b] || rd_en[x]),
            .we(bank_we[x][b]),
            .addr(bank_we[x][b] ? wr_addr[b] : rd_addr),
            .wdata(wr_data[b]),
            .rdata(rd_data[x][b])
        );
      end else begin : g_unbuilt
        // Banks past BUILT_BANKS read zero, so their lines and tile rows
        // fold away
        assign rd_data[x][b] = '0;
      end
    end
  end

  // Tile stream
  sn_wld_stream #(
      .LINE_AW(LINE_AW)
  ) u_stream (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .claim_valid(claim_valid),
      .claim_buf(claim_buf),
      .claim_matrix(claim_matrix),
      .claim_pair(claim_pair),
      .claim_out_base(claim_out_base),
      .claim_out_rows(claim_out_rows),
      .claim_slices(claim_slices),
      .claim_half(claim_half),
      .claim_last(claim_last),
      .full_valid(full_valid),
      .full_buf(full_buf),
      .buf_busy(buf_busy),
      .idle(stream_idle),
      .rd_en(rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .tile_valid(tile.valid),
      .tile_ready(tile.ready),
      .tile_trits(tile.trits),
      .tile_beat(tile.beat),
      .tile_slice(tile.slice),
      .tile_last(tile.tile_last),
      .tile_panel_last(tile.panel_last),
      .tile_matrix(tile.matrix),
      .tile_out_base(tile.out_base),
      .tile_out_rows(tile.out_rows),
      .done(mm_done)
  );

  // Empty flag for a session switch
  // The flag is a flop, so it trails the state by a cycle. An operation on
  // the bus in that cycle could start a fetch or a load, so it holds the
  // flag low as well, and the flag never shows empty for a state that is not.
  logic empty_now;

  assign empty_now = fetch_idle && !seg_valid && stream_idle && !tbl_busy && (mm_open == 2'd0) &&
      !offered;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job.panels_empty <= 1'b0;
    end else begin
      job.panels_empty <= empty_now && !op.valid;
    end
  end

endmodule
