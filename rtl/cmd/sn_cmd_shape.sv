// Job shape and model image section addresses.
// We walk the sections in image order with one 32-bit add per cycle. The
// three products each have a small factor (H or L), so a shift-add multiplier
// that retires one factor bit per cycle finishes them in a few cycles.
module sn_cmd_shape
  import sn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic halt,

    input logic start,
    input mode_e mode,
    input logic kv_en,
    input logic [LAYER_W:0] layers,
    input logic [HEAD_W:0] heads,
    input logic [FDIM_W-1:0] ffn,
    input logic [VOCAB_W-1:0] vocab,
    input logic [COUNT_W-1:0] window_cap,
    input logic [COUNT_W-1:0] p_rope,
    input logic [ADDR_W-1:0] image,
    input logic [ADDR_W-1:0] tokens,
    input logic [ADDR_W-1:0] logits,
    input logic [ADDR_W-1:0] kv,
    input logic [ADDR_W-1:0] random,
    input logic [ADDR_W-1:0] kv1,

    output job_t job,
    output logic done
);

  localparam int MUL_B_W = 6;
  localparam int MAGIC_BYTES = 8;
  localparam int TABLE_BYTES = 4 * TABLE_ENTRIES;

  typedef enum logic [4:0] {
    S_IDLE,
    S_TRIPLE,
    S_WIDTH,
    S_LAYER_MUL,
    S_TRITS_MUL,
    S_TRIT_BASE,
    S_ALPHA,
    S_EMBED,
    S_SCALE,
    S_NORM,
    S_COS,
    S_SIN,
    S_EXP,
    S_SIGMOID,
    S_MUL,
    S_DONE
  } state_e;

  state_e state;
  state_e mul_return;
  logic [ADDR_W-1:0] image_q;
  logic [ADDR_W-1:0] width;
  logic [ADDR_W-1:0] alpha_bytes;
  logic [ADDR_W-1:0] mul_a;
  logic [MUL_B_W-1:0] mul_b;
  logic [ADDR_W-1:0] product;

  assign done = (state == S_DONE);

  always_ff @(posedge clk) begin
    if (!rst_n || halt) begin
      state <= S_IDLE;
      mul_return <= S_IDLE;
    end else begin
      case (state)
        S_IDLE: if (start) state <= S_TRIPLE;
        S_TRIPLE: state <= S_WIDTH;
        S_WIDTH: state <= S_LAYER_MUL;
        S_LAYER_MUL: begin
          mul_return <= S_TRITS_MUL;
          state <= S_MUL;
        end
        S_TRITS_MUL: begin
          mul_return <= S_TRIT_BASE;
          state <= S_MUL;
        end
        S_TRIT_BASE: state <= S_ALPHA;
        S_ALPHA: begin
          mul_return <= S_EMBED;
          state <= S_MUL;
        end
        S_EMBED: state <= S_SCALE;
        S_SCALE: state <= S_NORM;
        S_NORM: begin
          mul_return <= S_COS;
          state <= S_MUL;
        end
        S_COS: state <= S_SIN;
        S_SIN: state <= S_EXP;
        S_EXP: state <= S_SIGMOID;
        S_SIGMOID: state <= S_DONE;
        S_MUL: if (mul_b == '0) state <= mul_return;
        default: state <= S_IDLE;
      endcase
    end
  end

  // Shift-add multiplier
  always_ff @(posedge clk) begin
    case (state)
      S_LAYER_MUL: begin
        mul_a   <= width;
        mul_b   <= MUL_B_W'(heads);
        product <= '0;
      end
      S_TRITS_MUL: begin
        mul_a   <= product << 3;
        mul_b   <= MUL_B_W'(layers);
        product <= '0;
      end
      S_ALPHA: begin
        mul_a   <= ADDR_W'(vocab);
        mul_b   <= MUL_B_W'(heads);
        product <= '0;
      end
      S_NORM: begin
        mul_a   <= ADDR_W'(heads);
        mul_b   <= {layers, 1'b1};
        product <= '0;
      end
      S_MUL: begin
        if (mul_b[0]) product <= product + mul_a;
        mul_a <= mul_a << 1;
        mul_b <= mul_b >> 1;
      end
      default: ;
    endcase
  end

  // Sections in image order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job <= '0;
    end else begin
      case (state)
        S_IDLE:
        if (start) begin
          job.mode <= mode;
          job.kv_en <= kv_en;
          job.layers <= layers;
          job.heads <= heads;
          job.d <= DIM_W'({heads, 5'b0});
          job.f <= ffn;
          job.v <= vocab;
          job.c <= window_cap;
          job.p_rope <= p_rope;
          job.tokens_base <= tokens;
          job.logits_base <= logits;
          job.kv_base <= kv;
          job.rand_base <= random;
          job.batched <= (mode == MODE_BATCH_GREEDY) || (mode == MODE_BATCH_SAMPLED);
          job.kv_base1 <= kv1;
          image_q <= image;
        end
        S_TRIPLE: width <= ADDR_W'(job.f) + ADDR_W'({job.f, 1'b0});
        S_WIDTH: width <= width + ADDR_W'({job.heads, 7'b0});
        S_TRITS_MUL: job.layer_bytes <= product << 3;
        S_TRIT_BASE: begin
          job.trit_base <= image_q + ADDR_W'(MAGIC_BYTES);
          alpha_bytes   <= ADDR_W'({job.layers, 5'b0}) - ADDR_W'({job.layers, 2'b0});
        end
        S_ALPHA: job.alpha_base <= job.trit_base + product;
        S_EMBED: job.emb_base <= job.alpha_base + alpha_bytes;
        S_SCALE: job.scale_base <= job.emb_base + (product << 5);
        S_NORM: job.norm_base <= job.scale_base + ADDR_W'({job.v, 2'b0});
        S_COS: job.cos_base <= job.norm_base + (product << 6);
        S_SIN: job.sin_base <= job.cos_base + ADDR_W'({job.p_rope, 6'b0});
        S_EXP: job.exp_base <= job.sin_base + ADDR_W'({job.p_rope, 6'b0});
        S_SIGMOID: job.sig_base <= job.exp_base + ADDR_W'(TABLE_BYTES);
        default: ;
      endcase
    end
  end

endmodule
