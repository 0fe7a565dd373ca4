// Sarria-NPU shared constants, types and derived bounds
package sn_pkg;

  // Shape limits
  localparam int L_MAX = 12;
  localparam int H_MAX = 16;
  localparam int HEAD_DIM = 32;
  localparam int D_MAX = H_MAX * HEAD_DIM;
  localparam int F_MAX = 1376;
  localparam int V_MAX = 8192;
  localparam int C_MAX = 256;
  localparam int P_ROPE_MAX = 256;
  localparam int ROPE_PAIRS = HEAD_DIM / 2;
  localparam int TABLE_ENTRIES = 1025;
  localparam int EXP_LIMIT = 1024;
  localparam int TOP_K = 40;
  localparam int EOS_TOKEN = 2;

  // Sessions, one per ring
  localparam int RINGS = 2;

  // Sequences of a batched job
  localparam int SEQS = 2;
  localparam int SEQ_BLOCK_BYTES = 32;

  // Array and lane geometry
  localparam int TILE_ROWS = 64;
  localparam int TILE_COLS = 32;
  localparam int LANES = 8;
  localparam int ATT_LANES = 128;
  localparam int ATT_HEADS = ATT_LANES / HEAD_DIM;
  localparam int BLOCK_MAX = 64;
  localparam int ATT_BLOCK_MAX = 32;
  localparam int HEAD_MACS = 16;
  localparam int BEAT_BYTES = 16;
  localparam int BEAT_W = 128;
  localparam int TRITS_PER_BEAT = 64;

  // Field widths
  localparam int ACT_W = 20;  // persistent activations, signed Q12
  localparam int ACT_MAX = 524287;
  localparam int ACT_MIN = -524288;
  localparam int CODE_W = 8;  // A8 codes in [-127, 127]
  localparam int AMAX_W = 20;  // A8 maximum m, 1..2^19
  localparam int ALPHA_W = 18;  // unsigned Q18
  localparam int GSCALE_W = 18;  // unsigned Q24
  localparam int NORMW_W = 16;  // signed Q14
  localparam int ROPE_W = 17;  // signed Q15
  localparam int TBL_W = 17;  // EXP and SIGMOID entries

  // Operator bounds at the maximum shape
  localparam int DOT_W = 19;  // BitLinear dot, |a| <= 1376*127 = 174752
  localparam int SCALE_PROD_W = 56;  // a*m*alpha < 2^54.4
  localparam int SUMSQ_W = 48;  // sum of squares <= 512*2^38 = 2^47
  localparam int RMS_SUM_W = 47;  // u = R(8*sum, H) + 4295 <= 2^46 + 4295
  localparam int ROOT_W = 24;  // r <= 2^23
  localparam int NORM_NUM_W = 38;  // |4*X*w| <= 2^36
  localparam int SCORE_ACC_W = 45;  // |t| <= 32*2^19*2^19 = 2^43
  localparam int SCORE_W = 32;  // score, signed Q12
  localparam int SMAX_NUM_W = 44;  // |a| <= 256*65536*2^19 = 2^43
  localparam int SMAX_DEN_W = 25;  // b <= 256*65536 = 2^24
  localparam int HEAD_DOT_W = 24;  // |a| <= 512*127^2 = 8258048
  localparam int LOGIT_W = 32;  // |logit| < 2^30
  localparam int TOKEN_W = 13;  // token ID <= 8191
  localparam int TOPK_ENTRY_W = LOGIT_W + TOKEN_W;
  localparam int SAMPLE_TOTAL_W = 23;  // 40*65536 < 2^22, one bit spare
  localparam int DIV_NUM_W = 44;  // vector divider numerator, covers norm, A8 and softmax
  localparam int DIV_DEN_W = 25;  // vector divider divisor

  // Index widths
  localparam int POS_W = 8;  // window position 0..255
  localparam int COUNT_W = 9;  // row counts 0..256
  localparam int SLOT_W = 6;  // block slot 0..63
  localparam int BCOUNT_W = 7;  // block row count 1..64
  localparam int LAYER_W = 4;
  localparam int HEAD_W = 4;
  localparam int DIM_W = 10;  // 0..512
  localparam int FDIM_W = 11;  // 0..1376
  localparam int VOCAB_W = 14;  // 0..8192
  localparam int VWORD_W = 8;  // 8-value word within a row, 0..171
  localparam int SLICE_W = 6;  // 32-code slice within a row, 0..42
  localparam int NORM_SEL_W = 5;  // norm index 0..24
  localparam int SEQ_W = 16;  // token index in the sequence
  localparam int ADDR_W = 32;
  localparam int DMA_WORDS_W = 18;  // read request length in 4-byte words
  localparam int DMA_BEATS_W = 16;  // write request length in beats

  // Register stages of sn_rnd_div127 between num and quo
  localparam int DIV127_LATENCY = 3;

  // Completion codes
  typedef enum logic [7:0] {
    CODE_NONE = 8'd0,
    CODE_OK = 8'd1,
    CODE_BAD_DESCRIPTOR = 8'd2,
    CODE_BAD_TOKEN = 8'd3,
    CODE_BAD_TRIT = 8'd4,
    CODE_AXI_SLVERR = 8'd5,
    CODE_AXI_DECERR = 8'd6,
    CODE_ABORTED = 8'd7
  } code_e;

  typedef enum logic [2:0] {
    MODE_GREEDY        = 3'd0,
    MODE_SAMPLED       = 3'd1,
    MODE_SCORING       = 3'd2,
    MODE_BATCH_GREEDY  = 3'd3,
    MODE_BATCH_SAMPLED = 3'd4
  } mode_e;

  // Traffic source of a bus request, reported with its errors and responses
  // and in the status of a batched job
  typedef enum logic [1:0] {
    SRC_SHARED = 2'd0,
    SRC_SEQ0   = 2'd1,
    SRC_SEQ1   = 2'd2
  } src_e;

  // Matrices in image order
  typedef enum logic [2:0] {
    MAT_Q = 3'd0,
    MAT_K = 3'd1,
    MAT_V = 3'd2,
    MAT_O = 3'd3,
    MAT_GATE = 3'd4,
    MAT_UP = 3'd5,
    MAT_DOWN = 3'd6
  } matrix_e;

  // Operations issued by sn_cmd
  typedef enum logic [3:0] {
    OP_NONE = 4'd0,
    OP_TBL_JOB = 4'd1,
    OP_TBL_NORM = 4'd2,
    OP_EMBED = 4'd3,
    OP_NORM = 4'd4,
    OP_A8 = 4'd5,
    OP_MATMUL = 4'd6,
    OP_ATTEND = 4'd7,
    OP_HEAD = 4'd8,
    OP_SPILL = 4'd9,
    OP_FILL = 4'd10,
    OP_SAVE = 4'd11,
    OP_RESTORE = 4'd12
  } op_kind_e;

  // 20-bit vector regions of the scratchpad
  typedef enum logic [1:0] {
    VREG_X = 2'd0,
    VREG_H = 2'd1,
    VREG_A = 2'd2,
    VREG_F = 2'd3
  } vreg_e;

  // Code regions of the scratchpad
  typedef enum logic {
    CREG_CODEBUF = 1'b0,
    CREG_FCODES  = 1'b1
  } creg_e;

  // Arrays inside the scratchpad, each with one read and one write per cycle
  typedef enum logic [2:0] {
    ARRAY_X = 3'd0,
    ARRAY_H = 3'd1,
    ARRAY_A = 3'd2,
    ARRAY_CODE = 3'd3,
    ARRAY_KV = 3'd4
  } spm_array_e;

  localparam int SPM_ARRAYS = 5;

  // Tables written by the table loader
  typedef enum logic [2:0] {
    TBL_EXP = 3'd0,
    TBL_SIGMOID = 3'd1,
    TBL_COS = 3'd2,
    TBL_SIN = 3'd3,
    TBL_ALPHA = 3'd4,
    TBL_NORM = 3'd5
  } tbl_e;

  localparam int TBL_INDEX_W = 13;

  typedef struct packed {
    op_kind_e kind;
    logic [LAYER_W-1:0] layer;
    matrix_e matrix;
    logic [POS_W-1:0] row;
    logic [BCOUNT_W-1:0] count;
    logic [SLOT_W-1:0] slot;
    logic [NORM_SEL_W-1:0] norm_sel;
    logic wsel;
    vreg_e src;
    creg_e codes;
    logic [TOKEN_W-1:0] token;
    logic [ADDR_W-1:0] addr;
    logic [31:0] rand_word;
    logic seq;
    logic [BCOUNT_W-1:0] split;
    logic [POS_W-1:0] row1;
    logic [ADDR_W-1:0] addr1;
    logic [31:0] rand_word1;
  } op_t;

  // Job shape and section addresses, static while a job runs
  typedef struct packed {
    mode_e mode;
    logic kv_en;
    logic [LAYER_W:0] layers;
    logic [HEAD_W:0] heads;
    logic [DIM_W-1:0] d;
    logic [FDIM_W-1:0] f;
    logic [VOCAB_W-1:0] v;
    logic [COUNT_W-1:0] c;
    logic [COUNT_W-1:0] p_rope;
    logic [ADDR_W-1:0] trit_base;
    logic [ADDR_W-1:0] layer_bytes;
    logic [ADDR_W-1:0] alpha_base;
    logic [ADDR_W-1:0] emb_base;
    logic [ADDR_W-1:0] scale_base;
    logic [ADDR_W-1:0] norm_base;
    logic [ADDR_W-1:0] cos_base;
    logic [ADDR_W-1:0] sin_base;
    logic [ADDR_W-1:0] exp_base;
    logic [ADDR_W-1:0] sig_base;
    logic [ADDR_W-1:0] tokens_base;
    logic [ADDR_W-1:0] logits_base;
    logic [ADDR_W-1:0] kv_base;
    logic [ADDR_W-1:0] rand_base;
    logic batched;
    logic [ADDR_W-1:0] kv_base1;
  } job_t;

  // Save area of a session: C rows of D 20-bit values, packed without gaps,
  // so one row takes 80 H bytes (5 H beats)
  localparam int SAVE_ROW_BYTES_PER_HEAD = HEAD_DIM * ACT_W / 8;
  localparam int SAVE_ROW_BEATS_PER_HEAD = SAVE_ROW_BYTES_PER_HEAD / BEAT_BYTES;

  // Epilogue beat, eight values of one row and the tags that travel with them
  typedef struct packed {
    logic seq;
    logic [POS_W-1:0] row;
    logic [SLOT_W-1:0] slot;
    logic [FDIM_W-1:0] col;
    matrix_e matrix;
    logic [LAYER_W-1:0] layer;
    logic [AMAX_W-1:0] amax;
    logic last;
  } epi_tags_t;

  typedef struct packed {
    logic [LANES-1:0][ACT_W-1:0] value;
    epi_tags_t tags;
  } epi_beat_t;

  // Rows of the FFN block that fit in the K and V code arrays as built.
  // The F store keeps six 20-bit values in each 128-bit word of those arrays.
  function automatic int ffn_block_rows(input int c_cap, input int d_cap, input int f_cap);
    int words;
    int row_words;
    int rows;
    words = 2 * c_cap * d_cap / 16;
    row_words = (f_cap + 5) / 6;
    rows = words / row_words;
    return (rows > BLOCK_MAX) ? BLOCK_MAX : rows;
  endfunction

endpackage
