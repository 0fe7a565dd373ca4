// Sampled-generation choice for the tied head. Logits of a row stream into a
// top-40 list, then we walk the list once to turn each entry into an EXP
// weight and store the running sums in a small cache. The random word times
// the total gives the target, and a second walk over the cache picks the first
// entry whose running sum is strictly greater than the target. With pair set
// at start, a second row streams beside the first into a list of its own, and
// its walk follows the first row's on the same EXP table and cache.
module sn_head_sample #(
    // Fewer entries of the second row's list, for the layout build only
    parameter int SECOND_ENTRIES = sn_pkg::TOP_K
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    sn_tbl_if.owner tbl,
    input logic start,
    input logic pair,
    input logic logit_valid,
    input logic signed [31:0] logit,
    input logic signed [31:0] logit1,
    input logic [sn_pkg::TOKEN_W-1:0] id,
    input logic row_done,
    input logic [31:0] rand_word,
    input logic [31:0] rand_word1,
    output logic choice_valid,
    output logic [sn_pkg::TOKEN_W-1:0] choice,
    output logic [sn_pkg::TOKEN_W-1:0] choice1
);

  import sn_pkg::*;

  localparam int RANK_W = $clog2(TOP_K);
  localparam int EXP_INDEX_W = $clog2(TABLE_ENTRIES);
  localparam int DIFF_W = LOGIT_W;
  localparam int SCALED_W = DIFF_W + 3;
  localparam int DELTA_W = SCALED_W - 2;
  localparam int STEP_W = DELTA_W - 6;
  localparam int TOTAL_W = SAMPLE_TOTAL_W;
  localparam int LIMB_W = 16;
  localparam int TOTAL_HI_W = TOTAL_W - LIMB_W;
  localparam int MIDDLE_W = 2 * LIMB_W + 1;
  localparam int CARRY_W = MIDDLE_W + 1;
  localparam int PRODUCT_STAGES = 4;
  localparam int PRODUCT_COUNT_W = $clog2(PRODUCT_STAGES);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_COLLECT,
    ST_WEIGH,
    ST_SETTLE,
    ST_PRODUCT,
    ST_SCAN
  } state_e;

  state_e state;
  logic collecting;
  logic busy;
  logic pair_q;
  logic walk_row;
  logic walk_end;
  logic next_walk;

  // Top-40 lists, the first row's and the second's
  logic [TOP_K-1:0] list_valid;
  logic [TOP_K-1:0][LOGIT_W-1:0] list_logit;
  logic [TOP_K-1:0][TOKEN_W-1:0] list_id;
  logic [TOP_K-1:0] second_valid;
  logic [TOP_K-1:0][LOGIT_W-1:0] second_logit;
  logic [TOP_K-1:0][TOKEN_W-1:0] second_id;

  // Weight pipeline
  logic [RANK_W-1:0] weigh_rank;
  logic diff_valid;
  logic [DIFF_W-1:0] diff;
  logic scaled_valid;
  logic [SCALED_W-1:0] scaled;
  logic delta_valid;
  logic [DELTA_W-1:0] delta;
  logic [STEP_W-1:0] step;
  logic round_up;
  logic lookup_valid;
  logic lookup_zero;
  logic [EXP_INDEX_W-1:0] lookup_index;
  logic read_valid;
  logic read_zero;
  logic weight_valid;
  logic [TBL_W-1:0] weight;
  logic pipe_empty;

  // Running sums
  logic [TOTAL_W-1:0] total;
  logic [RANK_W-1:0] cache_rank;
  logic cache_re;
  logic [RANK_W-1:0] cache_raddr;
  logic [TOTAL_W-1:0] cache_rdata;

  // Target product
  logic [31:0] walk_word;
  logic [PRODUCT_COUNT_W-1:0] product_count;
  logic [2*LIMB_W-1:0] part_low;
  logic [LIMB_W+TOTAL_HI_W-1:0] part_cross_low;
  logic [2*LIMB_W-1:0] part_cross_high;
  logic [LIMB_W+TOTAL_HI_W-1:0] part_high;
  logic [MIDDLE_W-1:0] middle;
  logic [LIMB_W-1:0] low_upper;
  logic [LIMB_W+TOTAL_HI_W-1:0] high;
  logic [CARRY_W-1:0] carry_sum;
  logic [LIMB_W+TOTAL_HI_W-1:0] high_hold;
  logic [TOTAL_W-1:0] target;

  // Scan
  logic [RANK_W-1:0] scan_rank;
  logic scan_valid;
  logic [RANK_W-1:0] scan_rank_q;
  logic scan_hit;
  logic scan_miss;

  // EXP table
  logic exp_write;
  logic [TBL_INDEX_W-1:0] exp_write_index;
  logic exp_en;
  logic [EXP_INDEX_W-1:0] exp_addr;
  logic [TBL_W-1:0] exp_rdata;
  logic unused_bits;

  sn_head_topk #(
      .ENTRIES(TOP_K)
  ) u_topk (
      .clk(clk),
      .rst_n(rst_n),
      .clear(start || flush),
      .in_valid(logit_valid),
      .in_logit(logit),
      .in_id(id),
      .list_valid(list_valid),
      .list_logit(list_logit),
      .list_id(list_id)
  );

  sn_head_topk #(
      .ENTRIES(SECOND_ENTRIES)
  ) u_topk_second (
      .clk(clk),
      .rst_n(rst_n),
      .clear(start || flush),
      .in_valid(logit_valid && pair_q),
      .in_logit(logit1),
      .in_id(id),
      .list_valid(second_valid[SECOND_ENTRIES-1:0]),
      .list_logit(second_logit[SECOND_ENTRIES-1:0]),
      .list_id(second_id[SECOND_ENTRIES-1:0])
  );

  // Entries of the second list that are not built stay empty
  if (SECOND_ENTRIES < TOP_K) begin : g_second_unbuilt
    assign second_valid[TOP_K-1:SECOND_ENTRIES] = '0;
    assign second_logit[TOP_K-1:SECOND_ENTRIES] = '0;
    assign second_id[TOP_K-1:SECOND_ENTRIES] = '0;
  end

  // Control
  // A pair walks the first row's list, then the second's, and reports both
  // choices together at the end.
  assign walk_end = (state == ST_SCAN) && (scan_hit || scan_miss);
  assign next_walk = walk_end && pair_q && !walk_row;
  assign collecting = (state == ST_COLLECT);
  assign busy = (state == ST_WEIGH) || (state == ST_SETTLE) || (state == ST_PRODUCT) ||
      (state == ST_SCAN);
  assign pipe_empty = !diff_valid && !scaled_valid && !delta_valid && !lookup_valid &&
      !read_valid && !weight_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state <= ST_IDLE;
    end else begin
      case (state)
        ST_IDLE: begin
          if (start) begin
            state <= ST_COLLECT;
          end
        end
        ST_COLLECT: begin
          if (row_done) begin
            state <= ST_WEIGH;
          end
        end
        ST_WEIGH: begin
          if (weigh_rank == RANK_W'(TOP_K - 1)) begin
            state <= ST_SETTLE;
          end
        end
        ST_SETTLE: begin
          if (pipe_empty) begin
            state <= ST_PRODUCT;
          end
        end
        ST_PRODUCT: begin
          if (product_count == PRODUCT_COUNT_W'(PRODUCT_STAGES - 1)) begin
            state <= ST_SCAN;
          end
        end
        ST_SCAN: begin
          if (next_walk) begin
            state <= ST_WEIGH;
          end else if (walk_end) begin
            state <= ST_IDLE;
          end
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      pair_q   <= 1'b0;
      walk_row <= 1'b0;
    end else if (start) begin
      pair_q   <= pair;
      walk_row <= 1'b0;
    end else if (next_walk) begin
      walk_row <= 1'b1;
    end
  end

  // Weigh walk
  // The list settles one cycle after row_done because sn_head_topk registers
  // its input, and ST_WEIGH starts on that cycle.
  always_ff @(posedge clk) begin
    if (state != ST_WEIGH) begin
      weigh_rank <= '0;
    end else begin
      weigh_rank <= weigh_rank + 1'b1;
    end
  end

  // Logit distance
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      diff_valid <= 1'b0;
    end else begin
      diff_valid <= (state == ST_WEIGH);
    end
  end

  // An empty entry gets the largest distance, which always maps past 1024.
  always_ff @(posedge clk) begin
    if (state == ST_WEIGH) begin
      if (!walk_row && list_valid[weigh_rank]) begin
        diff <= DIFF_W'($signed(list_logit[0]) - $signed(list_logit[weigh_rank]));
      end else if (walk_row && second_valid[weigh_rank]) begin
        diff <= DIFF_W'($signed(second_logit[0]) - $signed(second_logit[weigh_rank]));
      end else begin
        diff <= '1;
      end
    end
  end

  // Temperature scale
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      scaled_valid <= 1'b0;
    end else begin
      scaled_valid <= diff_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (diff_valid) begin
      scaled <= (SCALED_W'(diff) << 2) + SCALED_W'(diff);
    end
  end

  // Delta, rounded quarter
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      delta_valid <= 1'b0;
    end else begin
      delta_valid <= scaled_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (scaled_valid) begin
      delta <= scaled[SCALED_W-1:2] + DELTA_W'(scaled[1] && (scaled[0] || scaled[2]));
    end
  end

  // Table index, rounded 64th
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      lookup_valid <= 1'b0;
    end else begin
      lookup_valid <= delta_valid;
    end
  end

  assign step = delta[DELTA_W-1:6];
  assign round_up = delta[5] && ((delta[4:0] != '0) || delta[6]);

  always_ff @(posedge clk) begin
    if (delta_valid) begin
      lookup_zero  <= (step > STEP_W'(EXP_LIMIT)) || ((step == STEP_W'(EXP_LIMIT)) && round_up);
      lookup_index <= EXP_INDEX_W'(step) + EXP_INDEX_W'(round_up);
    end
  end

  // Table read
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      read_valid   <= 1'b0;
      weight_valid <= 1'b0;
    end else begin
      read_valid   <= lookup_valid;
      weight_valid <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_valid) begin
      read_zero <= lookup_zero;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      weight <= read_zero ? '0 : exp_rdata;
    end
  end

  // Running sum into the cache
  always_ff @(posedge clk) begin
    if (state == ST_COLLECT || next_walk) begin
      total <= '0;
      cache_rank <= '0;
    end else if (weight_valid) begin
      total <= total + TOTAL_W'(weight);
      cache_rank <= cache_rank + 1'b1;
    end
  end

  sn_ram_tp #(
      .WIDTH(TOTAL_W),
      .DEPTH(TOP_K)
  ) u_cache (
      .clk(clk),
      .re(cache_re),
      .raddr(cache_raddr),
      .rdata(cache_rdata),
      .we(weight_valid),
      .waddr(cache_rank),
      .wdata(total + TOTAL_W'(weight))
  );

  // Target product
  // floor(rand_word * total / 2^32) from four limb products. The low 16 bits
  // of the low product never reach the result, so we drop them early.
  assign walk_word = walk_row ? rand_word1 : rand_word;

  always_ff @(posedge clk) begin
    if (state != ST_PRODUCT) begin
      product_count <= '0;
    end else begin
      product_count <= product_count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (state == ST_PRODUCT) begin
      part_low <= walk_word[LIMB_W-1:0] * total[LIMB_W-1:0];
      part_cross_low <= walk_word[LIMB_W-1:0] * total[TOTAL_W-1:LIMB_W];
      part_cross_high <= walk_word[2*LIMB_W-1:LIMB_W] * total[LIMB_W-1:0];
      part_high <= walk_word[2*LIMB_W-1:LIMB_W] * total[TOTAL_W-1:LIMB_W];

      middle <= MIDDLE_W'(part_cross_low) + MIDDLE_W'(part_cross_high);
      low_upper <= LIMB_W'(part_low >> LIMB_W);
      high <= part_high;

      carry_sum <= CARRY_W'(middle) + CARRY_W'(low_upper);
      high_hold <= high;

      target <= TOTAL_W'(high_hold) + TOTAL_W'(carry_sum >> LIMB_W);
    end
  end

  // Scan
  always_ff @(posedge clk) begin
    if (state != ST_SCAN) begin
      scan_rank <= '0;
    end else if (scan_rank != RANK_W'(TOP_K - 1)) begin
      scan_rank <= scan_rank + 1'b1;
    end
  end

  assign cache_re = (state == ST_SCAN);
  assign cache_raddr = scan_rank;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      scan_valid <= 1'b0;
    end else begin
      scan_valid <= (state == ST_SCAN) && !scan_hit && !scan_miss;
    end
  end

  always_ff @(posedge clk) begin
    scan_rank_q <= scan_rank;
  end

  // Only an empty EXP table leaves every running sum at the target, and then
  // we fall back to the top entry.
  assign scan_hit  = scan_valid && (cache_rdata > target);
  assign scan_miss = scan_valid && !scan_hit && (scan_rank_q == RANK_W'(TOP_K - 1));

  // Choice
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      choice_valid <= 1'b0;
    end else begin
      choice_valid <= walk_end && !next_walk;
    end
  end

  always_ff @(posedge clk) begin
    if (scan_hit && !walk_row) begin
      choice <= list_id[scan_rank_q];
    end else if (scan_miss && !walk_row) begin
      choice <= list_id[0];
    end
  end

  always_ff @(posedge clk) begin
    if (scan_hit && walk_row) begin
      choice1 <= second_id[scan_rank_q];
    end else if (scan_miss && walk_row) begin
      choice1 <= second_id[0];
    end
  end

  // EXP table
  // Table loads and walks never overlap, so the write simply takes the port.
  assign exp_write = tbl.valid && (tbl.id == TBL_EXP);
  assign exp_write_index = tbl.index;
  assign exp_en = exp_write || (lookup_valid && !lookup_zero);
  assign exp_addr = exp_write ? EXP_INDEX_W'(exp_write_index) : lookup_index;

  sn_ram_sp #(
      .WIDTH(TBL_W),
      .DEPTH(TABLE_ENTRIES)
  ) u_exp (
      .clk(clk),
      .en(exp_en),
      .we(exp_write),
      .addr(exp_addr),
      .wdata(tbl.data[TBL_W-1:0]),
      .rdata(exp_rdata)
  );

  // Table write bits above the EXP index and entry
  assign unused_bits = ^{exp_write_index[TBL_INDEX_W-1:EXP_INDEX_W], tbl.data[31:TBL_W]};

endmodule
