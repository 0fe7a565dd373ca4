// Ternary array. Tiles from sn_wld load into one of two tile registers while
// the other is in use. For each loaded tile we read one 32-code slice per
// block row from the code region (weight-stationary), multiply it by the
// tile in sn_tmx_dot and accumulate per row in sn_tmx_acc, which drains each
// finished panel into the epilogue. A new matmul is taken as soon as the
// last request of the current one has gone out, so its first panel can
// accumulate while the previous one drains.
module sn_tmx #(
    // Fewer tile rows only in the layout build
    parameter int BUILT_ROWS = sn_pkg::TILE_ROWS
) (
    input logic clk,
    input logic rst_n,
    sn_job_if.tmx job,
    sn_op_if.unit op,
    sn_tile_if.array tile,
    sn_code_rd_if.client code_rd,
    sn_epi_if.source epi,
    sn_perf_if.tmx perf
);
  import sn_pkg::*;

  localparam int TAG_ROW_W = 6;
  localparam int MINUS_W = 6;
  localparam int SUM_W = 13;
  localparam int BEAT_ROWS = TILE_ROWS / 16;
  localparam int TAG_W = 1 + TAG_ROW_W + 1 + 1 + 1 + 1;
  localparam int TAGS = 8;

  logic flush;
  assign flush = job.flush;

  // Tile registers
  logic [1:0][BUILT_ROWS-1:0][TILE_COLS-1:0][1:0] tiles;
  logic [1:0][BUILT_ROWS-1:0][MINUS_W-1:0] minus;
  logic [BEAT_ROWS-1:0][MINUS_W-1:0] beat_minus;
  logic [1:0][SLICE_W-1:0] tile_slice;
  logic [1:0] tile_last;
  logic [1:0] tile_panel_last;
  logic [1:0][FDIM_W-1:0] tile_out_base;
  logic [1:0][BCOUNT_W-1:0] tile_out_rows;
  logic [1:0] mask_low;
  logic [1:0] mask_high;
  logic [1:0] loaded;
  logic loading;
  logic [1:0] issued;
  logic load_sel;
  logic free_valid;
  logic free_sel;
  logic load_end;
  logic [FDIM_W-1:0] in_dim;
  logic [FDIM_W-1:0] slice_col;

  assign tile.ready = !loaded[load_sel];
  assign load_end = tile.valid && tile.ready && (tile.beat == 4'd15);
  assign in_dim = (tile.matrix == MAT_DOWN) ? job.job.f : FDIM_W'(job.job.d);
  assign slice_col = FDIM_W'(tile.slice) << 5;

  always_comb begin
    for (int q = 0; q < BEAT_ROWS; q++) begin
      beat_minus[q] = '0;
      for (int c = 0; c < TILE_COLS; c++) begin
        beat_minus[q] = beat_minus[q] + MINUS_W'(tile.trits[q][c] == 2'd2);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tile.valid && tile.ready) begin
      for (int r = 0; r < BUILT_ROWS; r++) begin
        if (tile.beat == 4'(r / BEAT_ROWS)) begin
          tiles[load_sel][r] <= tile.trits[r%BEAT_ROWS];
          minus[load_sel][r] <= beat_minus[r%BEAT_ROWS];
        end
      end
      tile_slice[load_sel] <= tile.slice;
      tile_last[load_sel] <= tile.tile_last;
      tile_panel_last[load_sel] <= tile.panel_last;
      tile_out_base[load_sel] <= tile.out_base;
      tile_out_rows[load_sel] <= tile.out_rows;
      mask_low[load_sel] <= (slice_col >= in_dim);
      mask_high[load_sel] <= (slice_col + FDIM_W'(TILE_COLS / 2) >= in_dim);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      loaded   <= '0;
      load_sel <= 1'b0;
      loading  <= 1'b0;
    end else begin
      if (tile.valid && tile.ready) begin
        loading <= !load_end;
      end
      if (load_end) begin
        load_sel <= !load_sel;
      end
      for (int x = 0; x < 2; x++) begin
        if (load_end && load_sel == 1'(x)) begin
          loaded[x] <= 1'b1;
        end else if (free_valid && free_sel == 1'(x)) begin
          loaded[x] <= 1'b0;
        end
      end
    end
  end

  // Operation
  logic op_open;
  logic [LAYER_W-1:0] op_layer;
  matrix_e op_matrix;
  logic [POS_W-1:0] op_row;
  logic op_seq;
  logic [BCOUNT_W-1:0] op_split;
  logic [POS_W-1:0] op_row1;
  logic [BCOUNT_W-1:0] op_count;
  logic [SLOT_W-1:0] op_slot;
  creg_e op_codes;
  logic [1:0] ops;
  logic op_take;
  logic op_end;
  logic done;

  assign op.ready = !op_open && (ops != 2'd2);
  assign op_take  = op.valid && op.ready;

  always_ff @(posedge clk) begin
    if (op_take) begin
      op_layer <= op.op.layer;
      op_matrix <= op.op.matrix;
      op_row <= op.op.row;
      op_seq <= op.op.seq;
      op_split <= op.op.split;
      op_row1 <= op.op.row1;
      op_count <= op.op.count;
      op_slot <= op.op.slot;
      op_codes <= op.op.codes;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      op_open <= 1'b0;
      ops <= '0;
      op.done <= 1'b0;
    end else begin
      if (op_take) begin
        op_open <= 1'b1;
      end else if (op_end) begin
        op_open <= 1'b0;
      end
      ops <= ops + 2'(op_take) - 2'(done);
      op.done <= done;
    end
  end

  assign done = epi.valid && epi.ready && epi.beat.tags.last;
  assign op.done_data = '0;
  assign op.fault = 1'b0;
  assign op.fault_code = CODE_NONE;
  assign op.fault_data = '0;
  assign perf.bitlinear = (ops != '0);

  // Code requests, block rows up and down on alternate tiles
  logic issue_sel;
  logic [TAG_ROW_W-1:0] issue_n;
  logic down;
  logic acc_sel;
  logic [1:0] acc_free;
  logic first_req;
  logic last_req;
  logic [TAG_ROW_W-1:0] issue_row;
  logic tag_room;
  logic req_fire;

  assign first_req = (issue_n == '0) && (tile_slice[issue_sel] == '0);
  assign last_req = (BCOUNT_W'(issue_n) == op_count - 1'b1);
  assign issue_row = down ? TAG_ROW_W'(op_count - 1'b1) - issue_n : issue_n;
  assign code_rd.req_valid = op_open && loaded[issue_sel] && !issued[issue_sel] && tag_room &&
      (!first_req || acc_free[acc_sel]);
  assign code_rd.req_region = op_codes;
  assign code_rd.req_slot = op_slot + SLOT_W'(issue_row);
  assign code_rd.req_slice = tile_slice[issue_sel];
  assign req_fire = code_rd.req_valid && code_rd.req_ready;
  assign op_end = req_fire && last_req && tile_last[issue_sel] && tile_panel_last[issue_sel];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      issue_sel <= 1'b0;
      issue_n <= '0;
      down <= 1'b0;
      acc_sel <= 1'b0;
      issued <= '0;
    end else begin
      if (req_fire) begin
        if (last_req) begin
          issue_n <= '0;
          issue_sel <= !issue_sel;
          down <= !down;
          if (tile_last[issue_sel]) begin
            acc_sel <= !acc_sel;
          end
        end else begin
          issue_n <= issue_n + 1'b1;
        end
      end
      for (int x = 0; x < 2; x++) begin
        if (req_fire && last_req && issue_sel == 1'(x)) begin
          issued[x] <= 1'b1;
        end else if (free_valid && free_sel == 1'(x)) begin
          issued[x] <= 1'b0;
        end
      end
    end
  end

  // Request tags, matched to responses in order
  logic [TAG_W-1:0] tag_in;
  logic [TAG_W-1:0] tag_out;
  logic tag_valid;
  logic [$clog2(TAGS+1)-1:0] tag_count;
  logic tag_sel;
  logic [TAG_ROW_W-1:0] tag_row;
  logic tag_acc;
  logic tag_init;
  logic tag_tile_end;
  logic tag_panel_end;
  logic rsp_valid;

  assign tag_in = {
    issue_sel,
    issue_row,
    acc_sel,
    (tile_slice[issue_sel] == '0),
    last_req,
    last_req && tile_last[issue_sel]
  };
  assign rsp_valid = code_rd.rsp_valid && tag_valid;

  sn_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(TAGS)
  ) u_tag_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(req_fire),
      .in_ready(tag_room),
      .in_data(tag_in),
      .out_valid(tag_valid),
      .out_ready(code_rd.rsp_valid),
      .out_data(tag_out),
      .count(tag_count)
  );

  assign {tag_sel, tag_row, tag_acc, tag_init, tag_tile_end, tag_panel_end} = tag_out;

  // Dot stages
  logic s2_valid;
  logic [TAG_ROW_W-1:0] s2_row;
  logic s2_acc;
  logic s2_init;
  logic s3_valid;
  logic [TAG_ROW_W-1:0] s3_row;
  logic s3_acc;
  logic s3_init;
  logic s3_panel_end;
  logic [AMAX_W-1:0] s3_amax;
  logic [BUILT_ROWS-1:0][SUM_W-1:0] s3_sum;
  logic dot_busy;

  sn_tmx_dot #(
      .BUILT_ROWS(BUILT_ROWS)
  ) u_dot (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .rsp_valid(rsp_valid),
      .rsp_code(code_rd.rsp_code),
      .rsp_amax(code_rd.rsp_amax),
      .tag_sel(tag_sel),
      .tag_row(tag_row),
      .tag_acc(tag_acc),
      .tag_init(tag_init),
      .tag_tile_end(tag_tile_end),
      .tag_panel_end(tag_panel_end),
      .tiles(tiles),
      .minus(minus),
      .mask_low(mask_low),
      .mask_high(mask_high),
      .free_valid(free_valid),
      .free_sel(free_sel),
      .s2_valid(s2_valid),
      .s2_row(s2_row),
      .s2_acc(s2_acc),
      .s2_init(s2_init),
      .s3_valid(s3_valid),
      .s3_row(s3_row),
      .s3_acc(s3_acc),
      .s3_init(s3_init),
      .s3_panel_end(s3_panel_end),
      .s3_amax(s3_amax),
      .s3_sum(s3_sum),
      .busy(dot_busy)
  );

  assign perf.array_busy = dot_busy;

  // Accumulators and drain
  sn_tmx_acc #(
      .BUILT_ROWS(BUILT_ROWS)
  ) u_acc (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .claim_valid(req_fire && first_req),
      .claim_acc(acc_sel),
      .claim_row(op_row),
      .claim_seq(op_seq),
      .claim_split(op_split),
      .claim_row1(op_row1),
      .claim_slot(op_slot),
      .claim_count(op_count),
      .claim_matrix(op_matrix),
      .claim_layer(op_layer),
      .claim_out_base(tile_out_base[issue_sel]),
      .claim_out_rows(tile_out_rows[issue_sel]),
      .claim_last(tile_panel_last[issue_sel]),
      .acc_free(acc_free),
      .s2_valid(s2_valid),
      .s2_row(s2_row),
      .s2_acc(s2_acc),
      .s2_init(s2_init),
      .s3_valid(s3_valid),
      .s3_row(s3_row),
      .s3_acc(s3_acc),
      .s3_init(s3_init),
      .s3_panel_end(s3_panel_end),
      .s3_amax(s3_amax),
      .s3_sum(s3_sum),
      .epi_valid(epi.valid),
      .epi_ready(epi.ready),
      .epi_beat(epi.beat)
  );

  // Empty flag for a session switch
  // The flag is a flop, so an operation or a tile beat offered in the cycle
  // before holds it low, because either could be taken at that edge.
  logic empty_now;

  assign empty_now = (ops == 2'd0) && !op_open && (loaded == 2'b00) && !loading &&
      (tag_count == '0) && !dot_busy && !s2_valid && !s3_valid && (acc_free == 2'b11) && !epi.valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job.tile_empty <= 1'b0;
    end else begin
      job.tile_empty <= empty_now && !op.valid && !tile.valid;
    end
  end

endmodule
