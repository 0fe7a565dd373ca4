// RMSNorm and A8 passes over scratchpad rows. A scan reader makes the first
// pass of each row (sum of squares into the root, or the absolute maximum for
// A8) while a divide reader streams the later passes through the vector
// divider: X w over r into H, then H (or the A8 source) over its maximum into
// codes. The scan of the next row overlaps the divide passes of this one.
module sn_nrm
  import sn_pkg::*;
#(
    parameter int H_CAP = H_MAX,
    // Fewer lanes, and the RMS scale left out, for the layout build only.
    // DIVIDE_LANES, at most BUILT_LANES, applies to the divide passes alone.
    parameter int BUILT_LANES = LANES,
    parameter int DIVIDE_LANES = BUILT_LANES,
    parameter bit SCALE = 1'b1,
    // Queue depths, at least 1, smaller only in the layout build
    parameter int DIV_DEPTH = 8,
    parameter int TAG_DEPTH = 16,
    parameter int CTX_DEPTH = 4,
    parameter int OUT_DEPTH = 2
) (
    input logic clk,
    input logic rst_n,
    sn_job_if.unit job,
    sn_op_if.unit op,
    sn_tbl_if.owner tbl,
    sn_vec_rd_if.client vec_rd,
    sn_vec_wr_if.client vec_wr,
    sn_code_wr_if.client code_wr,
    sn_vdiv_if.client vdiv
);

  localparam int D_CAP = H_CAP * HEAD_DIM;
  localparam int WORDS_CAP = D_CAP / LANES;
  localparam int WT_DEPTH = WORDS_CAP;
  localparam int WT_AW = $clog2(WT_DEPTH);
  localparam int WT_BEAT_W = LANES * NORMW_W;
  localparam int WT_PAIR_W = 2 * WT_BEAT_W;
  localparam int NUM_W = NORM_NUM_W;
  localparam int CREDIT_W = $clog2(DIV_DEPTH + 1);
  localparam int TAG_W = 16;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_RUN,
    ST_DONE
  } state_e;

  typedef enum logic {
    PH_NORM,
    PH_CODES
  } phase_e;

  typedef struct packed {
    logic scan;
    logic first;
    logic last;
    logic wmode;
    logic [VWORD_W-1:0] word;
  } rd_tag_t;

  typedef struct packed {
    logic first;
    logic last;
    logic [VWORD_W-1:0] word;
    logic [LANES-1:0][NUM_W-1:0] num;
  } div_beat_t;

  typedef struct packed {
    logic to_codes;
    creg_e region;
    logic [SLOT_W-1:0] slot;
    logic [AMAX_W-1:0] amax;
  } vec_ctx_t;

  localparam int TAG_ENTRY_W = $bits(rd_tag_t);
  localparam int BEAT_ENTRY_W = $bits(div_beat_t);

  state_e state;
  logic flush;

  // Operation fields
  logic is_norm;
  logic [POS_W-1:0] op_row;
  logic [BCOUNT_W-1:0] op_count;
  logic [SLOT_W-1:0] op_slot;
  logic op_wsel;
  vreg_e op_src;
  creg_e op_codes;
  logic [VWORD_W-1:0] d_words;
  logic [VWORD_W-1:0] src_words;
  logic [BCOUNT_W-1:0] rows_done;

  assign flush = job.flush;

  // Lanes past BUILT_LANES read as zero, and past DIVIDE_LANES in the
  // divide passes
  logic [LANES-1:0][ACT_W-1:0] rd_data;
  logic [LANES-1:0][ACT_W-1:0] div_data;
  logic [LANES-1:0][ACT_W-1:0] div_quo;

  if (DIVIDE_LANES > BUILT_LANES) begin : g_bad_lanes
    $error("sn_nrm divides at most the %0d lanes it builds", BUILT_LANES);
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      rd_data[lane]  = (lane < BUILT_LANES) ? vec_rd.rsp_data[lane] : '0;
      div_data[lane] = (lane < DIVIDE_LANES) ? vec_rd.rsp_data[lane] : '0;
      div_quo[lane]  = (lane < DIVIDE_LANES) ? vdiv.rsp_quo[lane] : '0;
    end
  end

  // Operation control
  assign op.ready = (state == ST_IDLE);
  assign op.done_data = '0;
  assign op.fault = 1'b0;
  assign op.fault_code = CODE_NONE;
  assign op.fault_data = '0;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state   <= ST_IDLE;
      op.done <= 1'b0;
    end else begin
      op.done <= 1'b0;
      case (state)
        ST_IDLE: begin
          if (op.valid) begin
            if ((op.op.kind == OP_NORM || op.op.kind == OP_A8) && op.op.count != '0) begin
              state <= ST_RUN;
            end else begin
              state <= ST_DONE;
            end
          end
        end
        ST_RUN: begin
          if (rows_done == op_count) begin
            state   <= ST_IDLE;
            op.done <= 1'b1;
          end
        end
        default: begin
          state   <= ST_IDLE;
          op.done <= 1'b1;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (op.valid && op.ready) begin
      is_norm  <= (op.op.kind == OP_NORM);
      op_row   <= op.op.row;
      op_count <= op.op.count;
      op_slot  <= op.op.slot;
      op_wsel  <= op.op.wsel;
      op_src   <= op.op.src;
      op_codes <= op.op.codes;
      d_words  <= VWORD_W'({job.job.heads, 2'b00});
      if (op.op.kind == OP_A8 && op.op.src == VREG_F) begin
        src_words <= VWORD_W'(job.job.f >> 3);
      end else begin
        src_words <= VWORD_W'({job.job.heads, 2'b00});
      end
    end
  end

  // Norm weights
  // Table entries come one per cycle in index order. We gather sixteen into
  // a RAM word and write it in the next cycle, which takes the port from
  // the divide reader because the RAM has no write mask.
  logic tbl_hit;
  logic tbl_set;
  logic [TBL_INDEX_W-1:0] tbl_entry;
  logic [2*LANES-2:0][NORMW_W-1:0] wt_gather;
  logic wt_write;
  logic [WT_AW-1:0] wt_write_addr;
  logic [WT_PAIR_W-1:0] wt_write_data;
  logic [WT_PAIR_W-1:0] wt_stored;
  logic wt_read;
  logic [WT_AW-1:0] wt_read_addr;
  logic wt_read_q;
  logic wt_half_q;
  logic [WT_PAIR_W-1:0] wt_rdata;
  logic [WT_BEAT_W-1:0] wt_beat;

  assign tbl_set   = (tbl.index >= TBL_INDEX_W'(D_MAX));
  assign tbl_entry = tbl_set ? tbl.index - TBL_INDEX_W'(D_MAX) : tbl.index;
  assign tbl_hit   = tbl.valid && (tbl.id == TBL_NORM) && (tbl_entry < TBL_INDEX_W'(D_CAP));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wt_write <= 1'b0;
    end else begin
      wt_write <= tbl_hit && (tbl_entry[3:0] == 4'd15);
    end
  end

  always_ff @(posedge clk) begin
    if (tbl_hit) begin
      wt_gather[tbl_entry[3:0]] <= tbl.data[NORMW_W-1:0];
      wt_write_data <= {tbl.data[NORMW_W-1:0], wt_gather};
      wt_write_addr <= tbl_set ? WT_AW'(WT_DEPTH / 2) + WT_AW'(tbl_entry >> 4) :
          WT_AW'(tbl_entry >> 4);
    end
  end

  // Weights of lanes past DIVIDE_LANES are stored as zero
  always_comb begin
    for (int entry = 0; entry < 2 * LANES; entry++) begin
      wt_stored[entry*NORMW_W+:NORMW_W] = (entry % LANES < DIVIDE_LANES) ?
          wt_write_data[entry*NORMW_W+:NORMW_W] : '0;
    end
  end

  sn_ram_sp #(
      .WIDTH(WT_PAIR_W),
      .DEPTH(WT_DEPTH),
      .FULL_DEPTH(D_MAX / LANES)
  ) u_weights (
      .clk(clk),
      .en(wt_write || wt_read),
      .we(wt_write),
      .addr(wt_write ? wt_write_addr : wt_read_addr),
      .wdata(wt_stored),
      .rdata(wt_rdata)
  );

  assign wt_beat = wt_half_q ? wt_rdata[WT_PAIR_W-1:WT_BEAT_W] : wt_rdata[WT_BEAT_W-1:0];

  // Row readers
  logic tag_push;
  logic tag_ready;
  logic tag_valid;
  rd_tag_t tag_in;
  rd_tag_t tag_out;
  logic [$clog2(TAG_DEPTH+1)-1:0] tag_count;

  logic rd_valid;
  logic rd_free;
  vreg_e rd_region;
  logic [POS_W-1:0] rd_row;
  logic [VWORD_W-1:0] rd_word;
  logic prefer_scan;

  // Scan reader
  logic sc_active;
  logic sc_wait;
  logic [BCOUNT_W-1:0] sc_index;
  vreg_e sc_region;
  logic [POS_W-1:0] sc_row;
  logic [VWORD_W-1:0] sc_word;
  logic [VWORD_W-1:0] sc_words;
  logic sc_start;
  logic sc_can;
  logic sc_go;
  logic sc_last;

  // Divide reader
  logic dv_active;
  logic [BCOUNT_W-1:0] dv_index;
  phase_e dv_phase;
  vreg_e dv_region;
  logic [POS_W-1:0] dv_row;
  logic [VWORD_W-1:0] dv_word;
  logic [VWORD_W-1:0] dv_words;
  logic dv_wmode;
  logic dv_can;
  logic dv_go;
  logic dv_last;
  logic dv_start;
  logic dv_start_norm;
  logic dv_start_codes;
  logic [CREDIT_W-1:0] credits;

  // Scan results and the H maximum
  logic res_valid;
  logic [DIV_DEN_W-1:0] res_value;
  logic hmax_valid;
  logic [AMAX_W-1:0] hmax_value;
  logic root_valid;
  logic [ROOT_W-1:0] root_value;
  logic sum_valid;
  logic [RMS_SUM_W-1:0] sum_value;
  logic scan_max_valid;
  logic [AMAX_W-1:0] scan_max_value;
  logic trk_valid;
  logic [AMAX_W-1:0] trk_value;

  // Vector context, pushed at the start of each divide vector
  logic ctx_room;
  logic den_room;
  logic den_valid;
  logic [DIV_DEN_W-1:0] den_in;
  logic [DIV_DEN_W-1:0] den_out;
  vec_ctx_t ctx_in;
  logic [$clog2(CTX_DEPTH+1)-1:0] den_count;

  assign rd_free = !rd_valid || vec_rd.req_ready;

  assign sc_start = (state == ST_RUN) && !sc_active && !sc_wait && !res_valid &&
      (sc_index != op_count);
  assign sc_can = sc_active && tag_ready;
  assign sc_last = (sc_word == sc_words - 1'b1);

  assign dv_can = dv_active && tag_ready && (credits != CREDIT_W'(DIV_DEPTH)) &&
      !(dv_wmode && wt_write);
  assign dv_last = (dv_word == dv_words - 1'b1);

  assign sc_go = rd_free && sc_can && (!dv_can || prefer_scan);
  assign dv_go = rd_free && dv_can && !sc_go;

  assign tag_push = sc_go || dv_go;

  always_comb begin
    tag_in.scan = sc_go;
    if (sc_go) begin
      tag_in.first = (sc_word == '0);
      tag_in.last  = sc_last;
      tag_in.wmode = 1'b0;
      tag_in.word  = sc_word;
    end else begin
      tag_in.first = (dv_word == '0);
      tag_in.last  = dv_last;
      tag_in.wmode = dv_wmode;
      tag_in.word  = dv_word;
    end
  end

  assign wt_read = dv_go && dv_wmode;
  assign wt_read_addr = op_wsel ? WT_AW'(WT_DEPTH / 2) + WT_AW'(dv_word >> 1) :
      WT_AW'(dv_word >> 1);

  // Request register
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      rd_valid <= 1'b0;
      prefer_scan <= 1'b0;
    end else begin
      if (sc_go || dv_go) begin
        rd_valid <= 1'b1;
      end else if (vec_rd.req_ready) begin
        rd_valid <= 1'b0;
      end
      if (sc_can && dv_can && rd_free) begin
        prefer_scan <= !prefer_scan;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sc_go) begin
      rd_region <= sc_region;
      rd_row <= sc_row;
      rd_word <= sc_word;
    end else if (dv_go) begin
      rd_region <= dv_region;
      rd_row <= dv_row;
      rd_word <= dv_word;
    end
  end

  assign vec_rd.req_valid = rd_valid;
  assign vec_rd.req_region = rd_region;
  assign vec_rd.req_row = rd_row;
  assign vec_rd.req_word = rd_word;

  // Scan reader
  always_ff @(posedge clk) begin
    if (!rst_n || flush || state == ST_IDLE) begin
      sc_active <= 1'b0;
      sc_wait   <= 1'b0;
      sc_index  <= '0;
    end else begin
      if (sc_start) begin
        sc_active <= 1'b1;
      end else if (sc_go && sc_last) begin
        sc_active <= 1'b0;
        sc_wait   <= 1'b1;
        sc_index  <= sc_index + 1'b1;
      end
      if (root_valid || scan_max_valid) begin
        sc_wait <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sc_start) begin
      sc_word <= '0;
      if (is_norm) begin
        sc_region <= VREG_X;
        sc_row <= op_row + POS_W'(sc_index);
        sc_words <= d_words;
      end else begin
        sc_region <= op_src;
        sc_row <= POS_W'(op_slot) + POS_W'(sc_index);
        sc_words <= src_words;
      end
    end else if (sc_go) begin
      sc_word <= sc_word + 1'b1;
    end
  end

  // Divide reader
  assign dv_start_norm = is_norm && (dv_phase == PH_NORM) && res_valid;
  assign dv_start_codes = (dv_phase == PH_CODES) && (is_norm ? hmax_valid : res_valid);
  assign dv_start = (state == ST_RUN) && !dv_active && ctx_room && den_room &&
      (dv_start_norm || dv_start_codes);

  always_ff @(posedge clk) begin
    if (!rst_n || flush || state == ST_IDLE) begin
      dv_active <= 1'b0;
      dv_index  <= '0;
      dv_phase  <= PH_NORM;
    end else begin
      if (state == ST_RUN && !is_norm) begin
        dv_phase <= PH_CODES;
      end
      if (dv_start) begin
        dv_active <= 1'b1;
        if (dv_start_norm) begin
          dv_phase <= PH_CODES;
        end else begin
          dv_index <= dv_index + 1'b1;
          if (is_norm) begin
            dv_phase <= PH_NORM;
          end
        end
      end else if (dv_go && dv_last) begin
        dv_active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (dv_start) begin
      dv_word <= '0;
      if (dv_start_norm) begin
        dv_region <= VREG_X;
        dv_row <= op_row + POS_W'(dv_index);
        dv_words <= d_words;
        dv_wmode <= 1'b1;
      end else if (is_norm) begin
        dv_region <= VREG_H;
        dv_row <= POS_W'(dv_index[0]);
        dv_words <= d_words;
        dv_wmode <= 1'b0;
      end else begin
        dv_region <= op_src;
        dv_row <= POS_W'(op_slot) + POS_W'(dv_index);
        dv_words <= src_words;
        dv_wmode <= 1'b0;
      end
    end else if (dv_go) begin
      dv_word <= dv_word + 1'b1;
    end
  end

  // Divisor and destination of each vector
  always_comb begin
    ctx_in.to_codes = !dv_start_norm;
    ctx_in.region   = is_norm ? CREG_CODEBUF : op_codes;
    if (dv_start_norm) begin
      den_in = res_value;
      ctx_in.slot = SLOT_W'(dv_index[0]);
      ctx_in.amax = AMAX_W'(res_value);
    end else if (is_norm) begin
      den_in = DIV_DEN_W'(hmax_value);
      ctx_in.slot = op_slot + SLOT_W'(dv_index);
      ctx_in.amax = hmax_value;
    end else begin
      den_in = res_value;
      ctx_in.slot = op_slot + SLOT_W'(dv_index);
      ctx_in.amax = AMAX_W'(res_value);
    end
  end

  // Scan results
  always_ff @(posedge clk) begin
    if (!rst_n || flush || state == ST_IDLE) begin
      res_valid  <= 1'b0;
      hmax_valid <= 1'b0;
    end else begin
      if (root_valid || scan_max_valid) begin
        res_valid <= 1'b1;
      end else if (dv_start && (dv_start_norm || !is_norm)) begin
        res_valid <= 1'b0;
      end
      if (trk_valid) begin
        hmax_valid <= 1'b1;
      end else if (dv_start && is_norm && !dv_start_norm) begin
        hmax_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (root_valid) begin
      res_value <= DIV_DEN_W'(root_value);
    end else if (scan_max_valid) begin
      res_value <= DIV_DEN_W'(scan_max_value);
    end
    if (trk_valid) begin
      hmax_value <= trk_value;
    end
  end

  // Read tags, in request order
  sn_fifo #(
      .WIDTH(TAG_ENTRY_W),
      .DEPTH(TAG_DEPTH)
  ) u_tags (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(tag_push),
      .in_ready(tag_ready),
      .in_data(tag_in),
      .out_valid(tag_valid),
      .out_ready(vec_rd.rsp_valid),
      .out_data(tag_out),
      .count(tag_count)
  );

  // First pass
  logic scan_beat;

  assign scan_beat = vec_rd.rsp_valid && tag_out.scan;

  sn_nrm_sumsq #(
      .SCALE(SCALE)
  ) u_sumsq (
      .clk(clk),
      .rst_n(rst_n),
      .clear(flush),
      .heads(job.job.heads),
      .in_valid(scan_beat && is_norm),
      .in_first(tag_out.first),
      .in_last(tag_out.last),
      .in_data(rd_data),
      .out_valid(sum_valid),
      .out_sum(sum_value)
  );

  sn_nrm_root u_root (
      .clk(clk),
      .rst_n(rst_n),
      .clear(flush),
      .in_valid(sum_valid),
      .in_rad(sum_value),
      .out_valid(root_valid),
      .out_root(root_value)
  );

  sn_nrm_amax u_scan_max (
      .clk(clk),
      .rst_n(rst_n),
      .clear(flush),
      .in_valid(scan_beat && !is_norm),
      .in_first(tag_out.first),
      .in_last(tag_out.last),
      .in_data(rd_data),
      .out_valid(scan_max_valid),
      .out_max(scan_max_value)
  );

  // Divide pass numerators
  logic st1_valid;
  logic st1_first;
  logic st1_last;
  logic st1_wmode;
  logic [VWORD_W-1:0] st1_word;
  logic [LANES-1:0][ACT_W-1:0] st1_x;
  logic st2_valid;
  div_beat_t st2_beat;
  logic wt_valid;
  logic wt_ready;
  logic [WT_BEAT_W-1:0] wt_out;
  logic [LANES-1:0][NORMW_W-1:0] wt_lanes;
  logic [$clog2(DIV_DEPTH+1)-1:0] wt_count;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      wt_read_q <= 1'b0;
      st1_valid <= 1'b0;
      st2_valid <= 1'b0;
    end else begin
      wt_read_q <= wt_read;
      wt_half_q <= dv_word[0];
      st1_valid <= vec_rd.rsp_valid && !tag_out.scan;
      st2_valid <= st1_valid;
    end
  end

  sn_fifo #(
      .WIDTH(WT_BEAT_W),
      .DEPTH(DIV_DEPTH)
  ) u_wt_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(wt_read_q),
      .in_ready(wt_ready),
      .in_data(wt_beat),
      .out_valid(wt_valid),
      .out_ready(st1_valid && st1_wmode),
      .out_data(wt_out),
      .count(wt_count)
  );

  assign wt_lanes = wt_out;

  always_ff @(posedge clk) begin
    st1_first <= tag_out.first;
    st1_last <= tag_out.last;
    st1_wmode <= tag_out.wmode;
    st1_word <= tag_out.word;
    st1_x <= div_data;
  end

  // 4 X w for the norm, 127 X for A8
  function automatic logic [NUM_W-1:0] weighted(input logic signed [ACT_W-1:0] x,
                                                input logic signed [NORMW_W-1:0] w);
    logic signed [ACT_W+NORMW_W-1:0] product;
    product = x * w;
    return NUM_W'(product) << 2;
  endfunction

  function automatic logic [NUM_W-1:0] times127(input logic signed [ACT_W-1:0] x);
    logic signed [NUM_W-1:0] wide;
    wide = NUM_W'(x);
    return (wide <<< 7) - wide;
  endfunction

  always_ff @(posedge clk) begin
    st2_beat.first <= st1_first;
    st2_beat.last  <= st1_last;
    st2_beat.word  <= st1_word;
    for (int lane = 0; lane < LANES; lane++) begin
      if (st1_wmode) begin
        st2_beat.num[lane] <= weighted(st1_x[lane], wt_lanes[lane]);
      end else begin
        st2_beat.num[lane] <= times127(st1_x[lane]);
      end
    end
  end

  // Numerators wait here for the divider
  logic beat_ready;
  logic beat_valid;
  div_beat_t beat_out;
  logic [$clog2(DIV_DEPTH+1)-1:0] beat_count;
  logic req_take;

  sn_fifo #(
      .WIDTH(BEAT_ENTRY_W),
      .DEPTH(DIV_DEPTH)
  ) u_beats (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(st2_valid),
      .in_ready(beat_ready),
      .in_data(st2_beat),
      .out_valid(beat_valid),
      .out_ready(vdiv.req_ready),
      .out_data(beat_out),
      .count(beat_count)
  );

  assign req_take = vdiv.req_valid && vdiv.req_ready;

  // Credits cover every divide read from issue until its beat leaves
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      credits <= '0;
    end else begin
      case ({
        dv_go, req_take
      })
        2'b10:   credits <= credits + 1'b1;
        2'b01:   credits <= credits - 1'b1;
        default: credits <= credits;
      endcase
    end
  end

  sn_fifo #(
      .WIDTH(DIV_DEN_W),
      .DEPTH(CTX_DEPTH)
  ) u_dens (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(dv_start),
      .in_ready(den_room),
      .in_data(den_in),
      .out_valid(den_valid),
      .out_ready(req_take && beat_out.last),
      .out_data(den_out),
      .count(den_count)
  );

  assign vdiv.req_valid = beat_valid;
  assign vdiv.req_den   = den_out;
  assign vdiv.req_first = beat_out.first;
  // Last flags are qualified by valid, so an empty FIFO never shows an X
  assign vdiv.req_last  = beat_valid && beat_out.last;
  assign vdiv.req_tag   = {beat_out.first, (TAG_W - 1 - VWORD_W)'(0), beat_out.word};

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      vdiv.req_num[lane] = {
        {(DIV_NUM_W - NUM_W) {beat_out.num[lane][NUM_W-1]}}, beat_out.num[lane]
      };
      if (lane >= DIVIDE_LANES) begin
        vdiv.req_num[lane] = '0;
      end
    end
  end

  // Divider results
  logic row_done;

  sn_nrm_wb #(
      .CTX_DEPTH(CTX_DEPTH),
      .TAG_W(TAG_W),
      .OUT_DEPTH(OUT_DEPTH)
  ) u_wb (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .ctx_push(dv_start),
      .ctx_to_codes(ctx_in.to_codes),
      .ctx_region(ctx_in.region),
      .ctx_slot(ctx_in.slot),
      .ctx_amax(ctx_in.amax),
      .ctx_room(ctx_room),
      .rsp_valid(vdiv.rsp_valid),
      .rsp_quo(div_quo),
      .rsp_tag(vdiv.rsp_tag),
      .rsp_last(vdiv.rsp_last),
      .rsp_ready(vdiv.rsp_ready),
      .vec_wr(vec_wr),
      .code_wr(code_wr),
      .hmax_valid(trk_valid),
      .hmax(trk_value),
      .row_done(row_done)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || flush || state == ST_IDLE) begin
      rows_done <= '0;
    end else if (row_done) begin
      rows_done <= rows_done + 1'b1;
    end
  end

endmodule
