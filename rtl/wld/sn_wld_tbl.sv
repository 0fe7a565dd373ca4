// Table loader for sn_wld. A job load walks EXP, SIGMOID, cos, sin and alpha
// in tbl_e order, and a norm load reads one norm vector with two int16
// entries per word. Reads go out in chunks of up to 32 words whenever the landing queue
// has room for a whole chunk, and entries leave one per cycle.
module sn_wld_tbl
  import sn_pkg::*;
#(
    // Beats of the landing queue, at least one chunk (8), fewer only in the
    // layout build
    parameter int DEPTH = 16
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic [DIM_W-1:0] job_d,
    input logic [LAYER_W:0] job_layers,
    input logic [COUNT_W-1:0] job_p_rope,
    input logic [ADDR_W-1:0] job_exp_base,
    input logic [ADDR_W-1:0] job_sig_base,
    input logic [ADDR_W-1:0] job_cos_base,
    input logic [ADDR_W-1:0] job_sin_base,
    input logic [ADDR_W-1:0] job_alpha_base,
    input logic [ADDR_W-1:0] job_norm_base,

    // Operation
    input logic start,
    input logic start_norm,
    input logic [NORM_SEL_W-1:0] start_norm_sel,
    input logic start_wsel,
    output logic busy,
    output logic done,

    // Read request and data
    output logic req_valid,
    input logic req_ready,
    output logic [ADDR_W-1:0] req_addr,
    output logic [DMA_WORDS_W-1:0] req_words,
    input logic data_valid,
    input logic [BEAT_W-1:0] data,

    // Table writes
    output logic tbl_valid,
    output tbl_e tbl_id,
    output logic [TBL_INDEX_W-1:0] tbl_index,
    output logic [31:0] tbl_data
);

  localparam int CHUNK_WORDS = 32;
  localparam int CHUNK_BEATS = CHUNK_WORDS / 4;
  localparam int WORDS_W = 13;
  localparam int ROOM_W = $clog2(DEPTH + 1);
  localparam int NORM_PROD_W = DIM_W + NORM_SEL_W;

  typedef enum logic [1:0] {
    S_IDLE,
    S_SETUP,
    S_RUN
  } state_e;

  state_e state;
  logic norm;
  logic wsel;
  logic [NORM_SEL_W-1:0] norm_sel;
  logic [ADDR_W-1:0] norm_addr;
  logic [DIM_W-1:0] d;
  logic [LAYER_W:0] layers;
  logic [COUNT_W-1:0] p_rope;
  logic [ADDR_W-1:0] exp_base;
  logic [ADDR_W-1:0] sig_base;
  logic [ADDR_W-1:0] cos_base;
  logic [ADDR_W-1:0] sin_base;
  logic [ADDR_W-1:0] alpha_base;
  logic [ADDR_W-1:0] norm_base;

  // The job fields are held for the whole job and change only while every
  // unit is idle, so we read them a cycle late. That keeps the address and
  // length arithmetic off the path from the job port to the bus port.
  always_ff @(posedge clk) begin
    d <= job_d;
    layers <= job_layers;
    p_rope <= job_p_rope;
    exp_base <= job_exp_base;
    sig_base <= job_sig_base;
    cos_base <= job_cos_base;
    sin_base <= job_sin_base;
    alpha_base <= job_alpha_base;
    norm_base <= job_norm_base;
  end

  // Table list
  function automatic logic [ADDR_W-1:0] tab_base(input tbl_e tab);
    case (tab)
      TBL_EXP: return exp_base;
      TBL_SIGMOID: return sig_base;
      TBL_COS: return cos_base;
      TBL_SIN: return sin_base;
      TBL_ALPHA: return alpha_base;
      default: return norm_addr;
    endcase
  endfunction

  function automatic logic [WORDS_W-1:0] tab_words(input tbl_e tab);
    case (tab)
      TBL_EXP, TBL_SIGMOID: return WORDS_W'(TABLE_ENTRIES);
      TBL_COS, TBL_SIN: return WORDS_W'(p_rope) << 4;
      TBL_ALPHA: return (WORDS_W'(layers) << 3) - WORDS_W'(layers);
      default: return WORDS_W'(d >> 1);
    endcase
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state <= S_IDLE;
    end else begin
      case (state)
        S_IDLE: begin
          if (start) begin
            state <= S_SETUP;
          end
        end
        S_SETUP: state <= S_RUN;
        S_RUN: begin
          if (done) begin
            state <= S_IDLE;
          end
        end
        default: state <= S_IDLE;
      endcase
    end
  end

  assign busy = (state != S_IDLE);

  always_ff @(posedge clk) begin
    if (state == S_IDLE && start) begin
      norm <= start_norm;
      norm_sel <= start_norm_sel;
      wsel <= start_wsel;
    end
    if (state == S_SETUP) begin
      norm_addr <= norm_base + ADDR_W'((NORM_PROD_W'(d) * NORM_PROD_W'(norm_sel)) << 1);
    end
  end

  // Read requests
  tbl_e req_tab;
  logic [WORDS_W-1:0] req_off;
  logic [WORDS_W-1:0] req_left;
  logic req_all;
  logic [ROOM_W-1:0] room;
  logic [WORDS_W-1:0] chunk;
  logic [ROOM_W-1:0] chunk_beats;
  logic req_fire;
  logic req_settled;
  logic [ADDR_W-1:0] req_addr_q;
  logic [WORDS_W-1:0] req_words_q;
  logic pop;

  assign req_left = tab_words(req_tab) - req_off;
  assign chunk = (req_left > WORDS_W'(CHUNK_WORDS)) ? WORDS_W'(CHUNK_WORDS) : req_left;
  assign chunk_beats = ROOM_W'((chunk + WORDS_W'(3)) >> 2);
  assign req_fire = req_valid && req_ready;

  // The address and length leave from registers a cycle behind the table
  // position, so a request waits out the first cycle of a load and the cycle
  // after each take. sn_dma holds ready low in that cycle anyway.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      req_settled <= 1'b0;
    end else begin
      req_settled <= (state == S_RUN) && !req_fire;
    end
  end

  always_ff @(posedge clk) begin
    req_addr_q  <= tab_base(req_tab) + (ADDR_W'(req_off) << 2);
    req_words_q <= chunk;
  end

  assign req_valid = (state == S_RUN) && req_settled && !req_all && (room >= ROOM_W'(CHUNK_BEATS));
  assign req_addr  = req_addr_q;
  assign req_words = DMA_WORDS_W'(req_words_q);

  always_ff @(posedge clk) begin
    if (state != S_RUN) begin
      req_tab <= norm ? TBL_NORM : TBL_EXP;
      req_off <= '0;
      req_all <= 1'b0;
      room <= ROOM_W'(DEPTH);
    end else begin
      if (req_fire) begin
        if (chunk == req_left) begin
          req_off <= '0;
          if (req_tab == TBL_ALPHA || req_tab == TBL_NORM) begin
            req_all <= 1'b1;
          end else begin
            req_tab <= tbl_e'(req_tab + 1'b1);
          end
        end else begin
          req_off <= req_off + chunk;
        end
      end
      room <= room - (req_fire ? chunk_beats : '0) + ROOM_W'(pop);
    end
  end

  // Landing queue
  logic queue_valid;
  logic [BEAT_W-1:0] queue_data;
  logic queue_in_ready;
  logic [ROOM_W-1:0] queue_count;

  sn_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(DEPTH)
  ) u_land_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush || !busy),
      .in_valid(data_valid && busy),
      .in_ready(queue_in_ready),
      .in_data(data),
      .out_valid(queue_valid),
      .out_ready(pop),
      .out_data(queue_data),
      .count(queue_count)
  );

  // Entry writes
  tbl_e dat_tab;
  logic [WORDS_W-1:0] dat_off;
  logic [WORDS_W-1:0] dat_left;
  logic [2:0] lane;
  logic [2:0] beat_words;
  logic [3:0] beat_entries;
  logic [TBL_INDEX_W-1:0] index;
  logic beat_end;
  logic tab_end;
  logic [31:0] word;
  logic [31:0] entry;

  assign dat_left = tab_words(dat_tab) - dat_off;
  assign beat_words = (dat_left > WORDS_W'(4)) ? 3'd4 : 3'(dat_left);
  assign beat_entries = norm ? {beat_words, 1'b0} : {1'b0, beat_words};
  assign beat_end = ({1'b0, lane} + 1'b1 == beat_entries);
  assign tab_end = beat_end && (dat_left <= WORDS_W'(4));
  assign pop = (state == S_RUN) && queue_valid && beat_end;
  assign word = queue_data[32*(norm?32'(lane[2:1]) : 32'(lane[1:0]))+:32];
  assign entry = norm ? 32'($signed(lane[0] ? word[31:16] : word[15:0])) : word;

  always_ff @(posedge clk) begin
    if (state != S_RUN) begin
      dat_tab <= norm ? TBL_NORM : TBL_EXP;
      dat_off <= '0;
      lane <= '0;
      index <= norm ? (wsel ? TBL_INDEX_W'(D_MAX) : '0) : '0;
    end else if (queue_valid) begin
      index <= index + 1'b1;
      if (beat_end) begin
        lane <= '0;
        if (tab_end) begin
          dat_off <= '0;
          dat_tab <= tbl_e'(dat_tab + 1'b1);
          index   <= '0;
        end else begin
          dat_off <= dat_off + WORDS_W'(4);
        end
      end else begin
        lane <= lane + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      tbl_valid <= 1'b0;
      done <= 1'b0;
    end else begin
      tbl_valid <= (state == S_RUN) && queue_valid;
      done <= (state == S_RUN) && queue_valid && tab_end &&
          (dat_tab == TBL_ALPHA || dat_tab == TBL_NORM);
    end
  end

  always_ff @(posedge clk) begin
    tbl_id <= dat_tab;
    tbl_index <= index;
    tbl_data <= entry;
  end

endmodule
