// Panel fetch for sn_wld. We work out where a matrix lives once per matmul,
// then walk its panels: each panel waits for a free panel buffer, claims it
// and asks sn_dma for the panel's bytes (two ranges for the gate and up pair).
// Every range also goes on a segment queue that tells the unpacker where its
// words land.
module sn_wld_fetch
  import sn_pkg::*;
#(
    localparam int SEG_WORDS_W = 13,
    localparam int ROW_WORDS_W = 7
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic [DIM_W-1:0] job_d,
    input logic [FDIM_W-1:0] job_f,
    input logic [ADDR_W-1:0] job_trit_base,
    input logic [ADDR_W-1:0] job_layer_bytes,

    // Matmul operation
    input logic start,
    input logic [LAYER_W-1:0] start_layer,
    input matrix_e start_matrix,
    output logic idle,

    // Read request
    output logic req_valid,
    input logic req_ready,
    output logic [ADDR_W-1:0] req_addr,
    output logic [DMA_WORDS_W-1:0] req_words,

    // Panel buffer claim
    input logic [1:0] buf_busy,
    output logic claim_valid,
    output logic claim_buf,
    output matrix_e claim_matrix,
    output logic claim_pair,
    output logic [FDIM_W-1:0] claim_out_base,
    output logic [BCOUNT_W-1:0] claim_out_rows,
    output logic [SLICE_W-1:0] claim_slices,
    output logic claim_half,
    output logic claim_last,

    // Segment queue head, one entry per read request
    output logic seg_valid,
    input logic seg_pop,
    output logic seg_buf,
    output logic seg_upper,
    output logic [SEG_WORDS_W-1:0] seg_words,
    output logic [ROW_WORDS_W-1:0] seg_row_words,
    output logic seg_last,
    output matrix_e seg_matrix,
    output logic [FDIM_W-1:0] seg_row_base,
    output logic [LAYER_W-1:0] seg_layer
);

  localparam int STEP_W = 16;
  localparam int PROD_W = DIM_W + FDIM_W;
  localparam int SEG_W = 1 + 1 + SEG_WORDS_W + ROW_WORDS_W + 1 + 3 + FDIM_W + LAYER_W;

  typedef enum logic [2:0] {
    S_IDLE,
    S_PRODUCT,
    S_OFFSET,
    S_BASE,
    S_PANEL,
    S_CLAIM,
    S_REQ_MAIN,
    S_REQ_UP
  } state_e;

  state_e state;

  // Matrix geometry
  logic [LAYER_W-1:0] layer;
  matrix_e matrix;
  logic pair;
  logic [FDIM_W-1:0] out_dim;
  logic [FDIM_W-1:0] in_dim;
  logic [ADDR_W-1:0] square_bytes;
  logic [ADDR_W-1:0] ffn_bytes;
  logic [ADDR_W-1:0] layer_off;
  logic [ADDR_W-1:0] matrix_off;
  logic [STEP_W-1:0] step_bytes;

  // Panel walk
  logic [ADDR_W-1:0] main_addr;
  logic [ADDR_W-1:0] up_addr;
  logic [FDIM_W-1:0] first_row;
  logic [BCOUNT_W-1:0] rows;
  logic [SEG_WORDS_W-1:0] words;
  logic last_panel;
  logic fill_buf;

  logic [FDIM_W-1:0] remaining;
  logic [BCOUNT_W-1:0] step_rows;
  logic [BCOUNT_W-1:0] next_rows;
  logic [2:0] quarters;
  logic [SEG_WORDS_W-1:0] next_words;

  logic seg_push;
  logic seg_in_ready;
  logic [SEG_W-1:0] seg_in;
  logic [SEG_W-1:0] seg_out;
  logic [$clog2(5)-1:0] seg_count;

  // Job copies
  // The job fields only change while every unit is idle, and an operation is
  // taken at the earliest a cycle after it is offered, so copies taken a cycle
  // late are current at the take. They keep the multiplies and the base
  // additions off the job port.
  logic [DIM_W-1:0] d;
  logic [FDIM_W-1:0] f;
  logic [ADDR_W-1:0] trit_base;
  logic [ADDR_W-1:0] layer_bytes;

  always_ff @(posedge clk) begin
    d <= job_d;
    f <= job_f;
    trit_base <= job_trit_base;
    layer_bytes <= job_layer_bytes;
  end

  assign idle = (state == S_IDLE);

  // Rows in the next panel, clipped to the matrix
  assign step_rows = pair ? BCOUNT_W'(TILE_ROWS / 2) : BCOUNT_W'(TILE_ROWS);
  assign remaining = out_dim - first_row;
  assign next_rows = (remaining > FDIM_W'(step_rows)) ? step_rows : BCOUNT_W'(remaining);

  // Panel words are rows * K / 16, and rows is a multiple of 16
  assign quarters = next_rows[6:4];
  always_comb begin
    next_words = '0;
    if (quarters[0]) begin
      next_words = next_words + SEG_WORDS_W'(in_dim);
    end
    if (quarters[1]) begin
      next_words = next_words + (SEG_WORDS_W'(in_dim) << 1);
    end
    if (quarters[2]) begin
      next_words = next_words + (SEG_WORDS_W'(in_dim) << 2);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state <= S_IDLE;
      fill_buf <= 1'b0;
    end else begin
      case (state)
        S_IDLE: begin
          if (start) begin
            state <= S_PRODUCT;
          end
        end
        S_PRODUCT: state <= S_OFFSET;
        S_OFFSET: state <= S_BASE;
        S_BASE: state <= S_PANEL;
        S_PANEL: state <= S_CLAIM;
        S_CLAIM: begin
          if (!buf_busy[fill_buf]) begin
            state <= S_REQ_MAIN;
          end
        end
        S_REQ_MAIN: begin
          if (req_ready) begin
            if (pair) begin
              state <= S_REQ_UP;
            end else begin
              state <= last_panel ? S_IDLE : S_PANEL;
              fill_buf <= !fill_buf;
            end
          end
        end
        S_REQ_UP: begin
          if (req_ready) begin
            state <= last_panel ? S_IDLE : S_PANEL;
            fill_buf <= !fill_buf;
          end
        end
        default: state <= S_IDLE;
      endcase
    end
  end

  // Operation fields and matrix shape
  always_ff @(posedge clk) begin
    if (state == S_IDLE && start) begin
      layer <= start_layer;
      matrix <= start_matrix;
      pair <= (start_matrix == MAT_GATE);
      out_dim <= (start_matrix == MAT_GATE) ? f : FDIM_W'(d);
      in_dim <= (start_matrix == MAT_DOWN) ? f : FDIM_W'(d);
    end
  end

  // Matrix base address over three cycles
  always_ff @(posedge clk) begin
    case (state)
      S_PRODUCT: begin
        square_bytes <= ADDR_W'((PROD_W'(d) * PROD_W'(d)) >> 2);
        ffn_bytes <= ADDR_W'((PROD_W'(f) * PROD_W'(d)) >> 2);
        layer_off <= (layer[0] ? layer_bytes : '0) + (layer[1] ? layer_bytes << 1 : '0);
        step_bytes <= pair ? (STEP_W'(in_dim) << 3) : (STEP_W'(in_dim) << 4);
        first_row <= '0;
      end
      S_OFFSET: begin
        layer_off <= layer_off + (layer[2] ? layer_bytes << 2 : '0) +
            (layer[3] ? layer_bytes << 3 : '0);
        case (matrix)
          MAT_Q: matrix_off <= '0;
          MAT_K: matrix_off <= square_bytes;
          MAT_V: matrix_off <= square_bytes << 1;
          MAT_O: matrix_off <= square_bytes + (square_bytes << 1);
          MAT_GATE: matrix_off <= square_bytes << 2;
          MAT_UP: matrix_off <= (square_bytes << 2) + ffn_bytes;
          default: matrix_off <= (square_bytes << 2) + (ffn_bytes << 1);
        endcase
      end
      S_BASE: begin
        main_addr <= trit_base + layer_off + matrix_off;
        up_addr   <= trit_base + layer_off + matrix_off + ffn_bytes;
      end
      S_PANEL: begin
        rows <= next_rows;
        words <= next_words;
        last_panel <= (remaining <= FDIM_W'(step_rows));
      end
      S_REQ_MAIN: begin
        if (req_ready) begin
          main_addr <= main_addr + ADDR_W'(step_bytes);
          if (!pair) begin
            first_row <= first_row + FDIM_W'(step_rows);
          end
        end
      end
      S_REQ_UP: begin
        if (req_ready) begin
          up_addr   <= up_addr + ADDR_W'(step_bytes);
          first_row <= first_row + FDIM_W'(step_rows);
        end
      end
      default: ;
    endcase
  end

  // Read requests
  assign req_valid = (state == S_REQ_MAIN) || (state == S_REQ_UP);
  assign req_addr = (state == S_REQ_UP) ? up_addr : main_addr;
  assign req_words = DMA_WORDS_W'(words);

  // Panel buffer claim
  assign claim_valid = (state == S_CLAIM) && !buf_busy[fill_buf];
  assign claim_buf = fill_buf;
  assign claim_matrix = matrix;
  assign claim_pair = pair;
  assign claim_out_base = first_row;
  assign claim_out_rows = rows;
  assign claim_slices = SLICE_W'((in_dim + FDIM_W'(TILE_COLS - 1)) >> 5);
  assign claim_half = in_dim[4];
  assign claim_last = last_panel;

  // Segment queue. Two buffers with at most two ranges each bound it to four.
  assign seg_push = req_valid && req_ready;
  assign seg_in = {
    fill_buf,
    (state == S_REQ_UP),
    words,
    ROW_WORDS_W'(in_dim >> 4),
    !pair || (state == S_REQ_UP),
    (state == S_REQ_UP) ? MAT_UP : matrix,
    first_row,
    layer
  };

  sn_fifo #(
      .WIDTH(SEG_W),
      .DEPTH(4)
  ) u_seg_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(seg_push),
      .in_ready(seg_in_ready),
      .in_data(seg_in),
      .out_valid(seg_valid),
      .out_ready(seg_pop),
      .out_data(seg_out),
      .count(seg_count)
  );

  assign {seg_buf, seg_upper, seg_words, seg_row_words, seg_last, seg_matrix, seg_row_base, seg_layer} =
      seg_out;

endmodule
