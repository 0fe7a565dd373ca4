// One sn_spm build with random clients and a model of every region
module spm_env #(
    parameter int C_CAP = 32,
    parameter int H_CAP = 4,
    parameter int F_CAP = 336,
    parameter int RANDOM_CYCLES = 20000,
    parameter int SPILL_HEADS_A = H_CAP,
    parameter int SPILL_HEADS_B = H_CAP,
    parameter int SPILL_RECORDS = 5,
    parameter int SAVE_HEADS_A = H_CAP,
    parameter int SAVE_HEADS_B = H_CAP,
    parameter int SAVE_ROWS = 8,
    parameter string NAME = "cut"
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   checks
);
  import sn_pkg::*;

  localparam int D_CAP = HEAD_DIM * H_CAP;
  localparam int D_WORDS = D_CAP / LANES;
  localparam int F_ROWS = ffn_block_rows(C_CAP, D_CAP, F_CAP);
  localparam int F_WORDS = F_CAP / LANES;
  localparam int F_SLICES = (F_CAP + TILE_COLS - 1) / TILE_COLS;
  localparam int F_CODE_WORDS = F_SLICES * 4;
  localparam int GROUPS = H_CAP / ATT_HEADS;
  localparam int SLOTS = BLOCK_MAX;

  // Interfaces and DUT
  sn_job_if job ();
  sn_op_if op ();
  sn_vec_rd_if vec_rd_nrm ();
  sn_vec_rd_if vec_rd_att ();
  sn_vec_rd_if vec_rd_ffn ();
  sn_vec_wr_if vec_wr_nrm ();
  sn_vec_wr_if vec_wr_att ();
  sn_vec_wr_if vec_wr_ffn ();
  sn_vec_wr_if vec_wr_head ();
  sn_code_rd_if code_rd_tmx ();
  sn_code_rd_if code_rd_head ();
  sn_code_wr_if code_wr_nrm ();
  sn_kv_wr_if kv_wr ();
  sn_kv_rd_if kv_rd ();
  sn_dma_rd_if dma_rd ();
  sn_dma_wr_if dma_wr ();
  sn_sink_if sink ();

  sn_spm #(
      .C_CAP(C_CAP),
      .H_CAP(H_CAP),
      .F_CAP(F_CAP)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .job(job.unit),
      .op(op.unit),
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
      .dma_rd(dma_rd.client),
      .dma_wr(dma_wr.client),
      .sink(sink.sink)
  );

  // Model
  logic [159:0] x_mem[C_CAP][D_WORDS];
  bit x_known[C_CAP][D_WORDS];
  logic [159:0] h_mem[2][D_WORDS];
  bit h_known[2][D_WORDS];
  logic [159:0] a_mem[ATT_BLOCK_MAX][D_WORDS];
  bit a_known[ATT_BLOCK_MAX][D_WORDS];
  logic [159:0] fv_mem[F_ROWS][F_WORDS];
  bit fv_known[F_ROWS][F_WORDS];
  logic [63:0] fc_mem[F_ROWS][F_CODE_WORDS];
  bit fc_known[F_ROWS][F_CODE_WORDS];
  logic [19:0] fc_max[F_ROWS];
  bit fc_max_known[F_ROWS];
  logic [63:0] cb_mem[SLOTS][D_WORDS];
  bit cb_known[SLOTS][D_WORDS];
  logic [19:0] cb_max[SLOTS];
  bit cb_max_known[SLOTS];
  logic [63:0] kv_mem[2][C_CAP][D_WORDS];
  bit kv_known[2][C_CAP][D_WORDS];
  logic [19:0] kv_max[2][C_CAP][H_CAP];
  bit kv_max_known[2][C_CAP][H_CAP];

  typedef struct {
    logic [1023:0] data;
    logic [1023:0] mask;
    logic [79:0]   amax;
    logic [79:0]   amax_mask;
  } expect_t;

  expect_t rd_queue[6][$];

  function automatic logic [159:0] rand160();
    return {$urandom, $urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic logic [63:0] rand64();
    return {$urandom, $urandom};
  endfunction

  // Write into the model. With known clear the target only becomes unknown,
  // which is how writes taken in the same cycle as a read are treated.
  task automatic vec_write(input vreg_e region, input int row, input int word,
                           input logic [159:0] data, input bit known);
    case (region)
      VREG_X: begin
        x_mem[row][word]   = data;
        x_known[row][word] = known;
      end
      VREG_H: begin
        h_mem[row][word]   = data;
        h_known[row][word] = known;
      end
      VREG_A: begin
        a_mem[row][word]   = data;
        a_known[row][word] = known;
      end
      default: begin
        fv_mem[row][word]   = data;
        fv_known[row][word] = known;
        // Values may land over any code of the slot and over the K/V codes
        for (int i = 0; i < F_CODE_WORDS; i++) fc_known[row][i] = 0;
        forget_kv();
      end
    endcase
  endtask

  task automatic forget_kv();
    for (int v = 0; v < 2; v++)
      for (int p = 0; p < C_CAP; p++) for (int w = 0; w < D_WORDS; w++) kv_known[v][p][w] = 0;
  endtask

  task automatic forget_f();
    for (int s = 0; s < F_ROWS; s++) begin
      for (int w = 0; w < F_WORDS; w++) fv_known[s][w] = 0;
      for (int w = 0; w < F_CODE_WORDS; w++) fc_known[s][w] = 0;
    end
  endtask

  task automatic code_write(input creg_e region, input int slot, input int word,
                            input logic [63:0] code, input bit amax_valid, input logic [19:0] amax,
                            input bit known);
    if (region == CREG_CODEBUF) begin
      cb_mem[slot][word]   = code;
      cb_known[slot][word] = known;
      if (amax_valid) begin
        cb_max[slot] = amax;
        cb_max_known[slot] = known;
      end
    end else begin
      fc_mem[slot][word]   = code;
      fc_known[slot][word] = known;
      if (amax_valid) begin
        fc_max[slot] = amax;
        fc_max_known[slot] = known;
      end
      // Code word w may cover values up to index 8w+7 of its own slot
      for (int i = 0; i <= word; i++) fv_known[slot][i] = 0;
      forget_kv();
    end
  endtask

  task automatic kv_write(input bit is_v, input int pos, input int head, input int word,
                          input logic [63:0] code, input logic [19:0] amax, input bit known);
    kv_mem[is_v][pos][4*head+word]   = code;
    kv_known[is_v][pos][4*head+word] = known;
    if (word == 0) begin
      kv_max[is_v][pos][head] = amax;
      kv_max_known[is_v][pos][head] = known;
    end
    forget_f();
  endtask

  function automatic expect_t vec_expect(input vreg_e region, input int row, input int word);
    expect_t e;
    bit k;
    e.data = '0;
    e.mask = '0;
    e.amax = '0;
    e.amax_mask = '0;
    case (region)
      VREG_X: begin
        e.data[159:0] = x_mem[row][word];
        k = x_known[row][word];
      end
      VREG_H: begin
        e.data[159:0] = h_mem[row][word];
        k = h_known[row][word];
      end
      VREG_A: begin
        e.data[159:0] = a_mem[row][word];
        k = a_known[row][word];
      end
      default: begin
        e.data[159:0] = fv_mem[row][word];
        k = fv_known[row][word];
      end
    endcase
    if (k) e.mask[159:0] = '1;
    return e;
  endfunction

  function automatic expect_t code_expect(input creg_e region, input int slot, input int slice);
    expect_t e;
    e.data = '0;
    e.mask = '0;
    e.amax = '0;
    e.amax_mask = '0;
    for (int i = 0; i < 4; i++) begin
      if (region == CREG_CODEBUF) begin
        e.data[64*i+:64] = cb_mem[slot][4*slice+i];
        if (cb_known[slot][4*slice+i]) e.mask[64*i+:64] = '1;
      end else begin
        e.data[64*i+:64] = fc_mem[slot][4*slice+i];
        if (fc_known[slot][4*slice+i]) e.mask[64*i+:64] = '1;
      end
    end
    if (region == CREG_CODEBUF) begin
      e.amax[19:0] = cb_max[slot];
      if (cb_max_known[slot]) e.amax_mask[19:0] = '1;
    end else begin
      e.amax[19:0] = fc_max[slot];
      if (fc_max_known[slot]) e.amax_mask[19:0] = '1;
    end
    return e;
  endfunction

  function automatic expect_t kv_expect(input bit is_v, input int pos, input int group);
    expect_t e;
    e.data = '0;
    e.mask = '0;
    e.amax = '0;
    e.amax_mask = '0;
    for (int i = 0; i < 16; i++) begin
      e.data[64*i+:64] = kv_mem[is_v][pos][16*group+i];
      if (kv_known[is_v][pos][16*group+i]) e.mask[64*i+:64] = '1;
    end
    for (int h = 0; h < 4; h++) begin
      e.amax[20*h+:20] = kv_max[is_v][pos][4*group+h];
      if (kv_max_known[is_v][pos][4*group+h]) e.amax_mask[20*h+:20] = '1;
    end
    return e;
  endfunction

  // Phases
  typedef enum int {
    PH_RESET,
    PH_RANDOM,
    PH_F_RANDOM,
    PH_FILL,
    PH_IN_PLACE,
    PH_CODES,
    PH_DRAIN,
    PH_DONE
  } phase_e;

  phase_e phase;
  int cycle;
  int slot_under_test;
  int fill_count;
  int read_count;
  int code_count;
  int slice_count;
  int lag;
  int pass;

  // Address pools keep collisions frequent
  function automatic int pick(input int limit);
    int r;
    r = $urandom_range(0, 9);
    if (r < 6) return $urandom_range(0, (limit < 4 ? limit : 4) - 1);
    if (r < 8) return limit - 1;
    return $urandom_range(0, limit - 1);
  endfunction

  function automatic vreg_e pick_vreg(input bit with_f);
    int r;
    r = $urandom_range(0, with_f ? 3 : 2);
    return vreg_e'(r);
  endfunction

  function automatic int vreg_rows(input vreg_e region);
    case (region)
      VREG_X:  return C_CAP;
      VREG_H:  return 2;
      VREG_A:  return ATT_BLOCK_MAX;
      default: return F_ROWS;
    endcase
  endfunction

  function automatic int vreg_words(input vreg_e region);
    return (region == VREG_F) ? F_WORDS : D_WORDS;
  endfunction

  // Request drivers, one per port
  typedef struct packed {
    logic valid;
    vreg_e region;
    logic [POS_W-1:0] row;
    logic [VWORD_W-1:0] word;
    logic [159:0] data;
  } vec_req_t;

  typedef struct packed {
    logic valid;
    creg_e region;
    logic [SLOT_W-1:0] slot;
    logic [SLICE_W-1:0] slice;
  } code_req_t;

  function automatic vec_req_t new_vec(input bit enable, input bit with_f);
    vec_req_t req;
    req.valid = enable && ($urandom_range(0, 3) != 0);
    req.region = pick_vreg(with_f);
    req.row = POS_W'(pick(vreg_rows(req.region)));
    req.word = VWORD_W'(pick(vreg_words(req.region)));
    req.data = rand160();
    return req;
  endfunction

  function automatic code_req_t new_code(input bit enable, input bit f_codes);
    code_req_t req;
    req.valid  = enable && ($urandom_range(0, 3) != 0);
    req.region = f_codes ? CREG_FCODES : CREG_CODEBUF;
    req.slot   = SLOT_W'(pick(f_codes ? F_ROWS : SLOTS));
    req.slice  = SLICE_W'(pick(f_codes ? F_SLICES : H_CAP));
    return req;
  endfunction

  `define SPM_VEC_RD(port, enable, with_f) \
  begin \
    vec_req_t req; \
    req = new_vec(enable, with_f); \
    port.req_valid <= req.valid; \
    port.req_region <= req.region; \
    port.req_row <= req.row; \
    port.req_word <= req.word; \
  end

  `define SPM_VEC_WR(port, enable, with_f) \
  begin \
    vec_req_t req; \
    req = new_vec(enable, with_f); \
    port.valid <= req.valid; \
    port.region <= req.region; \
    port.row <= req.row; \
    port.word <= req.word; \
    port.data <= req.data; \
  end

  `define SPM_CODE_RD(port, enable, f_codes) \
  begin \
    code_req_t req; \
    req = new_code(enable, f_codes); \
    port.req_valid <= req.valid; \
    port.req_region <= req.region; \
    port.req_slot <= req.slot; \
    port.req_slice <= req.slice; \
  end

  // Response checks
  task automatic check_rsp(input int port, input logic [1023:0] data, input logic [79:0] amax);
    expect_t e;
    if (rd_queue[port].size() == 0) begin
      $fatal(1, "%s: response on port %0d without a request", NAME, port);
    end
    e = rd_queue[port].pop_front();
    if (((data ^ e.data) & e.mask) != '0 || ((amax ^ e.amax) & e.amax_mask) != '0) begin
      $display("%s: port %0d got  %h", NAME, port, data & e.mask);
      $display("%s: port %0d want %h", NAME, port, e.data & e.mask);
      $display("%s: port %0d amax %h want %h mask %h", NAME, port, amax, e.amax, e.amax_mask);
      $fatal(1, "%s: read data mismatch on port %0d at cycle %0d", NAME, port, cycle);
    end
    if (e.mask != '0 || e.amax_mask != '0) checks++;
  endtask

  logic [1:0] last_pending;

  always @(posedge clk) begin
    if (!rst_n) begin
      // nothing to check in reset
    end else begin
      if (vec_rd_nrm.rsp_valid) check_rsp(0, 1024'(vec_rd_nrm.rsp_data), '0);
      if (vec_rd_att.rsp_valid) check_rsp(1, 1024'(vec_rd_att.rsp_data), '0);
      if (vec_rd_ffn.rsp_valid) check_rsp(2, 1024'(vec_rd_ffn.rsp_data), '0);
      if (code_rd_tmx.rsp_valid)
        check_rsp(3, 1024'(code_rd_tmx.rsp_code), 80'(code_rd_tmx.rsp_amax));
      if (code_rd_head.rsp_valid) begin
        check_rsp(4, 1024'(code_rd_head.rsp_code), 80'(code_rd_head.rsp_amax));
      end
      if (kv_rd.rsp_valid) check_rsp(5, 1024'(kv_rd.rsp_code), 80'(kv_rd.rsp_amax));

      // Spill and fill stay idle until their own phase
      if (!spill_phase && (op.done || op.fault || dma_rd.req_valid || dma_wr.req_valid ||
                           dma_wr.data_valid)) begin
        $fatal(1, "%s: spill and fill ports are active", NAME);
      end

      // last_done two cycles after the last K/V beat
      if (sink.last_done !== last_pending[1]) begin
        $fatal(1, "%s: last_done %0b, expected %0b", NAME, sink.last_done, last_pending[1]);
      end
    end
  end

  // Handshakes, model updates and new requests
  always @(posedge clk) begin
    logic fire_rd[6];
    logic fire_wr[6];
    bit   enable;

    fire_rd[0] = vec_rd_nrm.req_valid && vec_rd_nrm.req_ready;
    fire_rd[1] = vec_rd_att.req_valid && vec_rd_att.req_ready;
    fire_rd[2] = vec_rd_ffn.req_valid && vec_rd_ffn.req_ready;
    fire_rd[3] = code_rd_tmx.req_valid && code_rd_tmx.req_ready;
    fire_rd[4] = code_rd_head.req_valid && code_rd_head.req_ready;
    fire_rd[5] = kv_rd.req_valid && kv_rd.req_ready;
    fire_wr[0] = vec_wr_nrm.valid && vec_wr_nrm.ready;
    fire_wr[1] = vec_wr_att.valid && vec_wr_att.ready;
    fire_wr[2] = vec_wr_ffn.valid && vec_wr_ffn.ready;
    fire_wr[3] = vec_wr_head.valid && vec_wr_head.ready;
    fire_wr[4] = code_wr_nrm.valid && code_wr_nrm.ready;
    fire_wr[5] = kv_wr.valid && kv_wr.ready;

    if (!rst_n) begin
      last_pending <= '0;
    end else begin
      last_pending <= {last_pending[0], fire_wr[5] && kv_wr.last};
    end

    // Same-cycle writes make their targets unknown to same-cycle reads
    for (int pass_index = 0; pass_index < 2; pass_index++) begin
      bit known;
      known = (pass_index == 1);
      if (pass_index == 1) begin
        if (fire_rd[0]) begin
          rd_queue[0].push_back(
              vec_expect(vec_rd_nrm.req_region, int'(vec_rd_nrm.req_row), int'(vec_rd_nrm.req_word)
              ));
        end
        if (fire_rd[1]) begin
          rd_queue[1].push_back(
              vec_expect(vec_rd_att.req_region, int'(vec_rd_att.req_row), int'(vec_rd_att.req_word)
              ));
        end
        if (fire_rd[2]) begin
          rd_queue[2].push_back(
              vec_expect(vec_rd_ffn.req_region, int'(vec_rd_ffn.req_row), int'(vec_rd_ffn.req_word)
              ));
        end
        if (fire_rd[3]) begin
          rd_queue[3].push_back(
              code_expect(
              code_rd_tmx.req_region, int'(code_rd_tmx.req_slot), int'(code_rd_tmx.req_slice)));
        end
        if (fire_rd[4]) begin
          rd_queue[4].push_back(
              code_expect(
              code_rd_head.req_region, int'(code_rd_head.req_slot), int'(code_rd_head.req_slice)));
        end
        if (fire_rd[5]) begin
          rd_queue[5].push_back(kv_expect(kv_rd.req_is_v, int'(kv_rd.req_pos), int'(kv_rd.req_group)
                                ));
        end
      end
      if (fire_wr[0]) begin
        vec_write(vec_wr_nrm.region, int'(vec_wr_nrm.row), int'(vec_wr_nrm.word), vec_wr_nrm.data,
                  known);
      end
      if (fire_wr[1]) begin
        vec_write(vec_wr_att.region, int'(vec_wr_att.row), int'(vec_wr_att.word), vec_wr_att.data,
                  known);
      end
      if (fire_wr[2]) begin
        vec_write(vec_wr_ffn.region, int'(vec_wr_ffn.row), int'(vec_wr_ffn.word), vec_wr_ffn.data,
                  known);
      end
      if (fire_wr[3]) begin
        vec_write(vec_wr_head.region, int'(vec_wr_head.row), int'(vec_wr_head.word),
                  vec_wr_head.data, known);
      end
      if (fire_wr[4]) begin
        code_write(code_wr_nrm.region, int'(code_wr_nrm.slot), int'(code_wr_nrm.word),
                   code_wr_nrm.code, code_wr_nrm.amax_valid, code_wr_nrm.amax, known);
      end
      if (fire_wr[5]) begin
        kv_write(kv_wr.is_v, int'(kv_wr.pos), int'(kv_wr.head), int'(kv_wr.word), kv_wr.code,
                 kv_wr.amax, known);
      end
    end

    cycle <= cycle + 1;

    // Phase sequencing and new requests
    case (phase)
      PH_RESET: begin
        if (rst_n) begin
          phase <= PH_RANDOM;
          cycle <= 0;
        end
      end

      PH_RANDOM, PH_F_RANDOM: begin
        enable = (cycle < RANDOM_CYCLES);
        if (phase == PH_RANDOM) begin
          if (!vec_rd_nrm.req_valid || fire_rd[0]) begin
            `SPM_VEC_RD(vec_rd_nrm, enable, 0)
          end
          if (!vec_rd_att.req_valid || fire_rd[1]) begin
            `SPM_VEC_RD(vec_rd_att, enable, 0)
          end
          if (!vec_rd_ffn.req_valid || fire_rd[2]) begin
            `SPM_VEC_RD(vec_rd_ffn, enable, 0)
          end
          if (!vec_wr_nrm.valid || fire_wr[0]) begin
            `SPM_VEC_WR(vec_wr_nrm, enable, 0)
          end
          if (!vec_wr_att.valid || fire_wr[1]) begin
            `SPM_VEC_WR(vec_wr_att, enable, 0)
          end
          if (!vec_wr_head.valid || fire_wr[3]) begin
            `SPM_VEC_WR(vec_wr_head, enable, 0)
          end
          if (!code_rd_head.req_valid || fire_rd[4]) begin
            `SPM_CODE_RD(code_rd_head, enable, 0)
          end
          if (!kv_rd.req_valid || fire_rd[5]) begin
            kv_rd.req_valid <= enable && ($urandom_range(0, 3) != 0);
            kv_rd.req_is_v  <= 1'($urandom);
            kv_rd.req_pos   <= POS_W'(pick(C_CAP));
            kv_rd.req_group <= 2'(pick(GROUPS));
          end
          if (!kv_wr.valid || fire_wr[5]) begin
            kv_wr.valid <= enable && ($urandom_range(0, 3) != 0);
            kv_wr.is_v  <= 1'($urandom);
            kv_wr.pos   <= POS_W'(pick(C_CAP));
            kv_wr.head  <= HEAD_W'(pick(H_CAP));
            kv_wr.word  <= 2'($urandom);
            kv_wr.code  <= rand64();
            kv_wr.amax  <= 20'($urandom);
            kv_wr.last  <= ($urandom_range(0, 15) == 0);
          end
        end else begin
          // F traffic: values from ffn, value reads and code writes from nrm
          if (!vec_rd_nrm.req_valid || fire_rd[0]) begin
            vec_rd_nrm.req_valid <= enable && ($urandom_range(0, 3) != 0);
            vec_rd_nrm.req_region <= VREG_F;
            vec_rd_nrm.req_row <= POS_W'(pick(F_ROWS));
            vec_rd_nrm.req_word <= VWORD_W'(pick(F_WORDS));
          end
          if (!vec_wr_ffn.valid || fire_wr[2]) begin
            vec_wr_ffn.valid <= enable && ($urandom_range(0, 3) != 0);
            vec_wr_ffn.region <= VREG_F;
            vec_wr_ffn.row <= POS_W'(pick(F_ROWS));
            vec_wr_ffn.word <= VWORD_W'(pick(F_WORDS));
            vec_wr_ffn.data <= rand160();
          end
          if (!vec_rd_ffn.req_valid || fire_rd[2]) begin
            vec_rd_ffn.req_valid <= enable && ($urandom_range(0, 3) != 0);
            vec_rd_ffn.req_region <= VREG_X;
            vec_rd_ffn.req_row <= POS_W'(pick(C_CAP));
            vec_rd_ffn.req_word <= VWORD_W'(pick(D_WORDS));
          end
          if (!vec_wr_head.valid || fire_wr[3]) begin
            `SPM_VEC_WR(vec_wr_head, enable, 0)
          end
          if (!code_rd_head.req_valid || fire_rd[4]) begin
            `SPM_CODE_RD(code_rd_head, enable, 0)
          end
        end

        // Both phases: code writes and tmx slice reads
        if (!code_wr_nrm.valid || fire_wr[4]) begin
          bit f_codes;
          f_codes = (phase == PH_F_RANDOM) && ($urandom_range(0, 3) != 0);
          code_wr_nrm.valid <= enable && ($urandom_range(0, 3) != 0);
          code_wr_nrm.region <= f_codes ? CREG_FCODES : CREG_CODEBUF;
          code_wr_nrm.slot <= SLOT_W'(pick(f_codes ? F_ROWS : SLOTS));
          code_wr_nrm.word <= VWORD_W'(pick(f_codes ? F_WORDS : D_WORDS));
          code_wr_nrm.code <= rand64();
          code_wr_nrm.amax_valid <= 1'($urandom);
          code_wr_nrm.amax <= 20'($urandom);
        end
        if (!code_rd_tmx.req_valid || fire_rd[3]) begin
          `SPM_CODE_RD(code_rd_tmx, enable, (phase == PH_F_RANDOM) && ($urandom_range(0, 1) != 0))
        end
        if (phase == PH_RANDOM && (!vec_wr_ffn.valid || fire_wr[2])) begin
          `SPM_VEC_WR(vec_wr_ffn, enable, 0)
        end

        if (!enable && all_idle() && queues_empty()) begin
          cycle <= 0;
          if (phase == PH_RANDOM) begin
            phase <= PH_F_RANDOM;
          end else begin
            phase <= PH_FILL;
            slot_under_test <= 0;
            fill_count <= 0;
          end
        end
      end

      // In-place F codes: fill a slot, then read word w before writing code word w
      PH_FILL: begin
        if (fire_wr[2]) fill_count <= fill_count + 1;
        if (!vec_wr_ffn.valid || fire_wr[2]) begin
          int next;
          next = fill_count + (fire_wr[2] ? 1 : 0);
          vec_wr_ffn.valid <= (next < F_WORDS);
          vec_wr_ffn.region <= VREG_F;
          vec_wr_ffn.row <= POS_W'(slot_under_test);
          vec_wr_ffn.word <= VWORD_W'(next);
          vec_wr_ffn.data <= rand160();
        end
        if (fill_count == F_WORDS && !vec_wr_ffn.valid) begin
          phase <= PH_IN_PLACE;
          read_count <= 0;
          code_count <= 0;
          lag <= $urandom_range(1, 8);
        end
      end

      PH_IN_PLACE: begin
        int reads;
        int codes;
        reads = read_count + (fire_rd[0] ? 1 : 0);
        codes = code_count + (fire_wr[4] ? 1 : 0);
        read_count <= reads;
        code_count <= codes;
        if (!vec_rd_nrm.req_valid || fire_rd[0]) begin
          vec_rd_nrm.req_valid <= (reads < F_WORDS) && ($urandom_range(0, 4) != 0);
          vec_rd_nrm.req_region <= VREG_F;
          vec_rd_nrm.req_row <= POS_W'(slot_under_test);
          vec_rd_nrm.req_word <= VWORD_W'(reads);
        end
        // A code word goes out only after its value word was taken
        if (!code_wr_nrm.valid || fire_wr[4]) begin
          code_wr_nrm.valid <= (codes < F_WORDS) && (codes + lag <= reads || reads == F_WORDS) &&
              (codes < reads) && ($urandom_range(
              0, 4
          ) != 0);
          code_wr_nrm.region <= CREG_FCODES;
          code_wr_nrm.slot <= SLOT_W'(slot_under_test);
          code_wr_nrm.word <= VWORD_W'(codes);
          code_wr_nrm.code <= rand64();
          code_wr_nrm.amax_valid <= (codes == F_WORDS - 1);
          code_wr_nrm.amax <= 20'($urandom);
        end
        if (codes == F_WORDS && !code_wr_nrm.valid) begin
          phase <= PH_CODES;
          slice_count <= 0;
        end
      end

      PH_CODES: begin
        int slices;
        slices = slice_count + (fire_rd[3] ? 1 : 0);
        slice_count <= slices;
        if (!code_rd_tmx.req_valid || fire_rd[3]) begin
          code_rd_tmx.req_valid  <= (slices < F_SLICES);
          code_rd_tmx.req_region <= CREG_FCODES;
          code_rd_tmx.req_slot   <= SLOT_W'(slot_under_test);
          code_rd_tmx.req_slice  <= SLICE_W'(slices);
        end
        if (slices == F_SLICES && !code_rd_tmx.req_valid && queues_empty()) begin
          if (slot_under_test == 0 && F_ROWS > 1) begin
            slot_under_test <= F_ROWS - 1;
            fill_count <= 0;
            phase <= PH_FILL;
          end else begin
            phase <= PH_DRAIN;
          end
        end
      end

      PH_DRAIN: begin
        if (queues_empty()) phase <= PH_DONE;
      end

      default: begin
      end
    endcase
  end

  function automatic bit queues_empty();
    for (int i = 0; i < 6; i++) if (rd_queue[i].size() != 0) return 0;
    return 1;
  endfunction

  function automatic bit all_idle();
    return !(vec_rd_nrm.req_valid || vec_rd_att.req_valid || vec_rd_ffn.req_valid ||
             code_rd_tmx.req_valid || code_rd_head.req_valid || kv_rd.req_valid ||
             vec_wr_nrm.valid || vec_wr_att.valid || vec_wr_ffn.valid || vec_wr_head.valid ||
             code_wr_nrm.valid || kv_wr.valid);
  endfunction

  initial begin
    phase  = PH_RESET;
    cycle  = 0;
    checks = 0;
    pass   = 0;
    for (int r = 0; r < C_CAP; r++) for (int w = 0; w < D_WORDS; w++) x_known[r][w] = 0;
    for (int r = 0; r < 2; r++) for (int w = 0; w < D_WORDS; w++) h_known[r][w] = 0;
    for (int r = 0; r < ATT_BLOCK_MAX; r++) for (int w = 0; w < D_WORDS; w++) a_known[r][w] = 0;
    for (int r = 0; r < SLOTS; r++) begin
      for (int w = 0; w < D_WORDS; w++) cb_known[r][w] = 0;
      cb_max_known[r] = 0;
    end
    for (int r = 0; r < F_ROWS; r++) fc_max_known[r] = 0;
    forget_f();
    forget_kv();
    for (int v = 0; v < 2; v++)
    for (int p = 0; p < C_CAP; p++) for (int h = 0; h < H_CAP; h++) kv_max_known[v][p][h] = 0;
    {vec_rd_nrm.req_valid, vec_rd_att.req_valid, vec_rd_ffn.req_valid} = '0;
    {code_rd_tmx.req_valid, code_rd_head.req_valid, kv_rd.req_valid} = '0;
    {vec_wr_nrm.valid, vec_wr_att.valid, vec_wr_ffn.valid, vec_wr_head.valid} = '0;
    {code_wr_nrm.valid, kv_wr.valid} = '0;
  end

  // Spill and fill against a memory model, after the random phases. A
  // batched job keeps the records of sequence 1 at KV_BASE1.
  localparam logic [31:0] KV_BASE = 32'h0010_0040;
  localparam logic [31:0] KV_BASE1 = 32'h0020_0a00;

  logic spill_phase;
  logic spill_done;
  logic [7:0] cache[int unsigned];
  bit written[int unsigned];
  int wr_ready_pct;
  int wr_request_pct;
  int rd_gap_pct;
  int rd_beats_sent;
  int rd_err_beat;
  src_e want_src;

  assign done = spill_done;

  function automatic bit chance(input int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic int record_bytes(input int heads);
    return ((72 * heads + 15) / 16) * 16;
  endfunction

  function automatic logic [31:0] cache_word(input int unsigned addr);
    logic [31:0] word;
    for (int i = 0; i < 4; i++) word[8*i+:8] = cache.exists(addr + i) ? cache[addr+i] : 8'h00;
    return word;
  endfunction

  // Write client model: one request at a time, beats only behind it
  logic wr_open;
  int unsigned wr_addr;
  int wr_beats;
  int wr_taken;
  int wr_requests;

  always @(posedge clk) begin
    bit open;
    if (!rst_n || job.flush) begin
      wr_open <= 1'b0;
      dma_wr.req_ready <= 1'b0;
      dma_wr.data_ready <= 1'b0;
    end else begin
      open = wr_open;
      if (dma_wr.data_valid && !wr_open) $fatal(1, "%s: spill data before its request", NAME);
      if (dma_wr.req_valid && dma_wr.req_ready) begin
        if (dma_wr.req_addr[3:0] != 0) $fatal(1, "%s: spill address %h", NAME, dma_wr.req_addr);
        if (dma_wr.req_src != want_src)
          $fatal(1, "%s: write source %s, want %s", NAME, dma_wr.req_src.name(), want_src.name());
        wr_addr <= dma_wr.req_addr;
        wr_beats <= int'(dma_wr.req_beats);
        wr_taken <= 0;
        wr_requests <= wr_requests + 1;
        open = 1'b1;
      end
      if (dma_wr.data_valid && dma_wr.data_ready) begin
        if (dma_wr.strb != '1) $fatal(1, "%s: spill strobes %h", NAME, dma_wr.strb);
        if (dma_wr.data_last != (wr_taken + 1 == wr_beats))
          $fatal(1, "%s: spill last flag on beat %0d of %0d", NAME, wr_taken, wr_beats);
        for (int b = 0; b < 16; b++) begin
          cache[wr_addr+16*wr_taken+b]   = dma_wr.data[8*b+:8];
          written[wr_addr+16*wr_taken+b] = 1'b1;
        end
        wr_taken <= wr_taken + 1;
        if (dma_wr.data_last) open = 1'b0;
      end
      wr_open <= open;
      dma_wr.req_ready <= !open && chance(wr_request_pct);
      dma_wr.data_ready <= open && chance(wr_ready_pct);
    end
  end

  // Read client model: realigned data after a latency, no ready
  typedef struct {
    int unsigned addr;
    int words;
    int beat;
    longint due;
  } read_t;

  read_t  reads [$];
  longint clock;

  always @(posedge clk) begin
    clock <= clock + 1;
    dma_rd.data_valid <= 1'b0;
    dma_rd.data_last <= 1'b0;
    dma_rd.data_err <= 1'b0;
    if (!rst_n || job.flush) begin
      reads.delete();
      dma_rd.req_ready <= 1'b0;
    end else begin
      if (dma_rd.req_valid && dma_rd.req_ready) begin
        read_t entry;
        if (dma_rd.req_addr[1:0] != 0 || dma_rd.req_words == 0)
          $fatal(1, "%s: fill request %h %0d", NAME, dma_rd.req_addr, dma_rd.req_words);
        if (dma_rd.req_src != want_src)
          $fatal(1, "%s: read source %s, want %s", NAME, dma_rd.req_src.name(), want_src.name());
        entry.addr  = dma_rd.req_addr;
        entry.words = int'(dma_rd.req_words);
        entry.beat  = 0;
        entry.due   = clock + longint'($urandom_range(30, 3));
        reads.push_back(entry);
      end
      if (reads.size() != 0 && clock >= reads[0].due && !chance(rd_gap_pct)) begin
        logic [127:0] beat;
        beat = '0;
        for (int j = 0; j < 4; j++) begin
          if (4 * reads[0].beat + j < reads[0].words)
            beat[32*j+:32] = cache_word(reads[0].addr + 4 * (4 * reads[0].beat + j));
        end
        dma_rd.data_valid <= 1'b1;
        dma_rd.data <= beat;
        dma_rd.data_err <= (rd_beats_sent == rd_err_beat);
        rd_beats_sent <= rd_beats_sent + 1;
        dma_rd.data_last <= (4 * (reads[0].beat + 1) >= reads[0].words);
        if (4 * (reads[0].beat + 1) >= reads[0].words) void'(reads.pop_front());
        else reads[0].beat++;
      end
      dma_rd.req_ready <= chance(50);
    end
  end

  // Bank contents the test expects, per position, K then V
  logic [ 7:0] want_code[2][C_CAP][D_CAP];
  logic [19:0] want_max [2][C_CAP][H_CAP];

  // A batched job has C = C_CAP / 2, so sequence 1 starts at bank slot C
  task automatic set_job(input int heads, input bit batched = 1'b0);
    job.job = '0;
    job.job.kv_base = KV_BASE;
    job.job.c = COUNT_W'(batched ? C_CAP / 2 : C_CAP);
    job.job.heads = 5'(heads);
    job.job.d = DIM_W'(HEAD_DIM * heads);
    if (batched) begin
      job.job.mode = MODE_BATCH_GREEDY;
      job.job.batched = 1'b1;
      job.job.kv_base1 = KV_BASE1;
    end
  endtask

  task automatic forget_cache();
    forget_kv();
    forget_f();
    for (int v = 0; v < 2; v++)
      for (int p = 0; p < C_CAP; p++) for (int h = 0; h < H_CAP; h++) kv_max_known[v][p][h] = 0;
  endtask

  // Random K and V codes and maxima for positions through the epilogue port.
  // Valid stays up between beats, because Verilator may not order two
  // nonblocking writes of one variable from a suspended task.
  task automatic load_bank(input int heads, input int first, input int count);
    for (int p = first; p < first + count; p++) begin
      for (int v = 0; v < 2; v++) begin
        for (int h = 0; h < heads; h++) begin
          logic [19:0] amax;
          amax = 20'($urandom);
          want_max[v][p][h] = amax;
          for (int w = 0; w < 4; w++) begin
            logic [63:0] code;
            code = rand64();
            for (int i = 0; i < 8; i++) want_code[v][p][32*h+8*w+i] = code[8*i+:8];
            kv_wr.valid <= 1'b1;
            kv_wr.is_v  <= 1'(v);
            kv_wr.pos   <= POS_W'(p);
            kv_wr.head  <= HEAD_W'(h);
            kv_wr.word  <= 2'(w);
            kv_wr.code  <= code;
            kv_wr.amax  <= amax;
            kv_wr.last  <= 1'b0;
            do @(posedge clk); while (!kv_wr.ready);
          end
        end
      end
    end
    kv_wr.valid <= 1'b0;
  endtask

  task automatic issue(input op_kind_e kind, input int layer, input int row, input int count,
                       input logic [31:0] addr = '0, input bit seq = 1'b0);
    if (kind == OP_SAVE || kind == OP_RESTORE) want_src = SRC_SHARED;
    else want_src = seq ? SRC_SEQ1 : SRC_SEQ0;
    op.op <= '0;
    op.op.kind <= kind;
    op.op.layer <= LAYER_W'(layer);
    op.op.row <= POS_W'(row);
    op.op.count <= BCOUNT_W'(count);
    op.op.addr <= addr;
    op.op.seq <= seq;
    op.valid <= 1'b1;
    do @(posedge clk); while (!op.ready);
    op.valid <= 1'b0;
    if (kind == OP_FILL) forget_cache();
  endtask

  task automatic wait_op(input int limit);
    int waited;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > limit) $fatal(1, "%s: operation not done after %0d cycles", NAME, limit);
    end while (!op.done);
  endtask

  // Record of a window position in the cache of its sequence
  function automatic int unsigned record_addr(input int heads, input int layer, input int pos,
                                              input bit seq = 1'b0);
    return (seq ? KV_BASE1 : KV_BASE) + 32'((layer * int'(job.job.c) + pos) * record_bytes(heads));
  endfunction

  // Every byte of the records spilled from bank slots first onward, and
  // nothing else written. Sequence 1 has position p in slot C + p.
  task automatic check_records(input int heads, input int layer, input int first, input int count,
                               input bit seq = 1'b0);
    int d;
    int bytes;
    int seen;
    d = HEAD_DIM * heads;
    bytes = record_bytes(heads);
    seen = 0;
    for (int p = first; p < first + count; p++) begin
      int unsigned base;
      base = record_addr(heads, layer, p - (seq ? int'(job.job.c) : 0), seq);
      for (int b = 0; b < bytes; b++) begin
        logic [7:0] want;
        if (b < 2 * d) begin
          want = want_code[b/d][p][b%d];
        end else if (b < 2 * d + 8 * heads) begin
          int word;
          logic [31:0] value;
          word  = (b - 2 * d) / 4;
          value = 32'(want_max[word/heads][p][word%heads]);
          want  = value[8*((b-2*d)%4)+:8];
        end else begin
          want = 8'h00;
        end
        if (!written[base+b] || cache[base+b] !== want)
          $fatal(
              1,
              "%s: H %0d record %0d byte %0d is %h, want %h",
              NAME,
              heads,
              p,
              b,
              cache[base+b],
              want
          );
        seen++;
      end
    end
    if (written.size() != seen)
      $fatal(1, "%s: %0d bytes written, %0d expected", NAME, written.size(), seen);
    checks++;
  endtask

  // Records in memory for a fill of bank slots first onward, with junk
  // above each 20-bit maximum
  task automatic put_records(input int heads, input int layer, input int first, input int count,
                             input bit seq = 1'b0);
    int d;
    d = HEAD_DIM * heads;
    for (int p = first; p < first + count; p++) begin
      int unsigned base;
      base = record_addr(heads, layer, p - (seq ? int'(job.job.c) : 0), seq);
      for (int v = 0; v < 2; v++) begin
        for (int i = 0; i < d; i++) begin
          want_code[v][p][i] = 8'($urandom);
          cache[base+v*d+i]  = want_code[v][p][i];
        end
        for (int h = 0; h < heads; h++) begin
          logic [31:0] value;
          value = $urandom;
          want_max[v][p][h] = value[19:0];
          for (int i = 0; i < 4; i++) cache[base+2*d+4*(v*heads+h)+i] = value[8*i+:8];
        end
      end
    end
  endtask

  // Read back through the attention port
  task automatic check_bank(input int heads, input int first, input int count);
    for (int p = first; p < first + count; p++) begin
      for (int v = 0; v < 2; v++) begin
        for (int g = 0; g < (heads + 3) / 4; g++) begin
          kv_rd.req_valid <= 1'b1;
          kv_rd.req_is_v  <= 1'(v);
          kv_rd.req_pos   <= POS_W'(p);
          kv_rd.req_group <= 2'(g);
          do @(posedge clk); while (!kv_rd.req_ready);
          kv_rd.req_valid <= 1'b0;
          do @(posedge clk); while (!kv_rd.rsp_valid);
          for (int h = 4 * g; h < heads && h < 4 * g + 4; h++) begin
            for (int i = 0; i < HEAD_DIM; i++) begin
              if (kv_rd.rsp_code[32*(h-4*g)+i] !== want_code[v][p][32*h+i])
                $fatal(
                    1,
                    "%s: filled code %0d of head %0d at %0d/%0d is %h, want %h",
                    NAME,
                    i,
                    h,
                    p,
                    v,
                    kv_rd.rsp_code[32*(h-4*g)+i],
                    want_code[v][p][32*h+i]
                );
            end
            if (kv_rd.rsp_amax[h-4*g] !== want_max[v][p][h])
              $fatal(
                  1,
                  "%s: filled maximum of head %0d at %0d/%0d is %h, want %h",
                  NAME,
                  h,
                  p,
                  v,
                  kv_rd.rsp_amax[h-4*g],
                  want_max[v][p][h]
              );
          end
        end
      end
    end
    checks++;
  endtask

  task automatic pulse_flush();
    job.flush <= 1'b1;
    @(posedge clk);
    job.flush <= 1'b0;
    repeat (2) @(posedge clk);
    if (!op.ready) $fatal(1, "%s: not idle after a flush", NAME);
    repeat (60) begin
      @(posedge clk);
      if (op.done || dma_wr.req_valid || dma_wr.data_valid || dma_rd.req_valid)
        $fatal(1, "%s: spill or fill traffic after a flush", NAME);
    end
  endtask

  task automatic spill_and_fill(input int heads, input int count);
    int first;
    int requested;
    set_job(heads);
    first = C_CAP - count;

    // Spill with a slow write channel, checked against the record layout
    written.delete();
    cache.delete();
    wr_ready_pct = 30;
    load_bank(heads, first, count);
    check_bank(heads, first, count);
    requested = wr_requests;
    issue(OP_SPILL, 2, first, count);
    wait_op(100000);
    if (wr_open || wr_requests - requested != count)
      $fatal(
          1,
          "%s: spill done with %0d of %0d records requested",
          NAME,
          wr_requests - requested,
          count
      );
    check_records(heads, 2, first, count);

    // Flush in the middle of a spill, then the whole spill again
    written.delete();
    wr_ready_pct = 5;
    issue(OP_SPILL, 1, first, count);
    repeat (40) @(posedge clk);
    pulse_flush();
    written.delete();
    wr_ready_pct = 100;
    issue(OP_SPILL, 1, first, count);
    wait_op(100000);
    check_records(heads, 1, first, count);

    // Fill of other positions with gaps in the read data
    put_records(heads, 3, 1, count);
    rd_gap_pct = 30;
    issue(OP_FILL, 3, 1, count);
    wait_op(100000);
    check_bank(heads, 1, count);

    // Flush in the middle of a fill, then the whole fill again
    put_records(heads, 0, 0, count);
    issue(OP_FILL, 0, 0, count);
    repeat (12) @(posedge clk);
    pulse_flush();
    rd_gap_pct = 0;
    issue(OP_FILL, 0, 0, count);
    wait_op(100000);
    check_bank(heads, 0, count);
    $display("%s: spill and fill at H %0d, %0d records", NAME, heads, count);
  endtask

  // Both sequences of a batched job. Each spill writes only the records of
  // its own sequence, and each fill leaves the other sequence's slots alone.
  task automatic batched_spill_and_fill(input int heads, input int count);
    int context_rows;
    int first;
    int requested;
    set_job(heads, 1'b1);
    context_rows = C_CAP / 2;
    first = context_rows - count;
    written.delete();
    cache.delete();
    wr_ready_pct = 40;
    load_bank(heads, first, count);
    load_bank(heads, context_rows + first, count);
    check_bank(heads, first, count);
    check_bank(heads, context_rows + first, count);

    // Spill of sequence 1, then of sequence 0 at another layer
    requested = wr_requests;
    issue(OP_SPILL, 2, context_rows + first, count, '0, 1'b1);
    wait_op(100000);
    if (wr_open || wr_requests - requested != count)
      $fatal(
          1,
          "%s: sequence 1 spill done with %0d of %0d records requested",
          NAME,
          wr_requests - requested,
          count
      );
    check_records(heads, 2, context_rows + first, count, 1'b1);

    written.delete();
    issue(OP_SPILL, 5, first, count, '0, 1'b0);
    wait_op(100000);
    check_records(heads, 5, first, count, 1'b0);

    // Fill of sequence 1 from other positions, then of sequence 0
    put_records(heads, 3, context_rows + 1, count, 1'b1);
    rd_gap_pct = 30;
    issue(OP_FILL, 3, context_rows + 1, count, '0, 1'b1);
    wait_op(100000);
    check_bank(heads, context_rows + 1, count);
    check_bank(heads, first, count);

    put_records(heads, 4, 0, count, 1'b0);
    issue(OP_FILL, 4, 0, count, '0, 1'b0);
    wait_op(100000);
    rd_gap_pct = 0;
    check_bank(heads, 0, count);
    check_bank(heads, context_rows + 1, count);
    $display("%s: batched spill and fill at H %0d, %0d records", NAME, heads, count);
  endtask

  // Save and restore of X rows against the memory model. The save area
  // image is packed here bit by bit, independently of the design's packer.
  localparam logic [31:0] SAVE_BASE = 32'h0040_0000;

  logic [159:0] x_image[C_CAP][D_WORDS];
  logic [159:0] saved_x[C_CAP][D_WORDS];

  function automatic int unsigned save_row_addr(input int heads, input int row);
    return SAVE_BASE + 32'(row * 80 * heads);
  endfunction

  // Value i of a row holds bits 20 i to 20 i + 19 of the row's stream
  function automatic logic [7:0] saved_byte(input int row, input int k);
    logic [7:0] result;
    for (int b = 0; b < 8; b++) begin
      int stream_bit;
      int index;
      logic [159:0] word;
      stream_bit = 8 * k + b;
      index = stream_bit / 20;
      word = saved_x[row][index/8];
      result[b] = word[20*(index%8)+stream_bit%20];
    end
    return result;
  endfunction

  // Random words into every word of the rows, through the head's port
  task automatic load_x(input int first, input int last);
    for (int r = first; r <= last; r++) begin
      for (int w = 0; w < D_WORDS; w++) begin
        logic [159:0] data;
        data = rand160();
        x_image[r][w] = data;
        vec_wr_head.valid  <= 1'b1;
        vec_wr_head.region <= VREG_X;
        vec_wr_head.row    <= POS_W'(r);
        vec_wr_head.word   <= VWORD_W'(w);
        vec_wr_head.data   <= data;
        do @(posedge clk); while (!vec_wr_head.ready);
      end
    end
    vec_wr_head.valid <= 1'b0;
    @(posedge clk);
  endtask

  task automatic keep_saved(input int first, input int last);
    for (int r = first; r <= last; r++) begin
      for (int w = 0; w < D_WORDS; w++) saved_x[r][w] = x_image[r][w];
    end
  endtask

  // The words a restore brought back, for the image and the model
  task automatic take_restored(input int first, input int row_words, input int words);
    for (int g = 0; g < words; g++) begin
      int r;
      int w;
      r = first + g / row_words;
      w = g % row_words;
      x_image[r][w] = saved_x[r][w];
      x_mem[r][w] = saved_x[r][w];
      x_known[r][w] = 1;
    end
  endtask

  // Every byte of the saved rows, and nothing else written
  task automatic check_save_area(input int heads, input int first, input int count);
    for (int r = first; r < first + count; r++) begin
      int unsigned base;
      base = save_row_addr(heads, r);
      for (int k = 0; k < 80 * heads; k++) begin
        logic [7:0] want;
        want = saved_byte(r, k);
        if (!written[base+k] || cache[base+k] !== want)
          $fatal(
              1,
              "%s: H %0d saved row %0d byte %0d is %h, want %h",
              NAME,
              heads,
              r,
              k,
              cache[base+k],
              want
          );
      end
    end
    if (written.size() != count * 80 * heads)
      $fatal(1, "%s: %0d bytes saved, %0d expected", NAME, written.size(), count * 80 * heads);
    checks++;
  endtask

  // Every word of the rows through the norm's read port
  task automatic check_x(input int first, input int last);
    for (int r = first; r <= last; r++) begin
      for (int w = 0; w < D_WORDS; w++) begin
        vec_rd_nrm.req_valid  <= 1'b1;
        vec_rd_nrm.req_region <= VREG_X;
        vec_rd_nrm.req_row    <= POS_W'(r);
        vec_rd_nrm.req_word   <= VWORD_W'(w);
        do @(posedge clk); while (!vec_rd_nrm.req_ready);
        vec_rd_nrm.req_valid <= 1'b0;
        do @(posedge clk); while (!vec_rd_nrm.rsp_valid);
        if (160'(vec_rd_nrm.rsp_data) !== x_image[r][w])
          $fatal(
              1,
              "%s: X row %0d word %0d is %h, want %h",
              NAME,
              r,
              w,
              vec_rd_nrm.rsp_data,
              x_image[r][w]
          );
      end
    end
    checks++;
  endtask

  task automatic save_rows(input int heads, input int first, input int count);
    int requested;
    written.delete();
    cache.delete();
    requested = wr_requests;
    issue(OP_SAVE, 0, first, count, SAVE_BASE);
    wait_op(200000);
    if (wr_open || wr_requests - requested != count)
      $fatal(
          1, "%s: save done with %0d of %0d rows requested", NAME, wr_requests - requested, count
      );
    check_save_area(heads, first, count);
  endtask

  // Save with backpressure, overwrite X, restore with gaps in the read data.
  // The rows around the operation and the words past 4 H must not change.
  task automatic save_and_restore(input int heads, input int first, input int count);
    int low;
    int high;
    set_job(heads);
    low  = (first > 0) ? first - 1 : first;
    high = (first + count < C_CAP) ? first + count : first + count - 1;

    load_x(low, high);
    keep_saved(low, high);
    wr_ready_pct = 40;
    save_rows(heads, first, count);

    load_x(low, high);
    rd_gap_pct = 30;
    issue(OP_RESTORE, 0, first, count, SAVE_BASE);
    wait_op(200000);
    rd_gap_pct = 0;
    take_restored(first, 4 * heads, 4 * heads * count);
    check_x(low, high);
    $display("%s: save and restore at H %0d, rows %0d to %0d", NAME, heads, first,
             first + count - 1);
  endtask

  task automatic time_op(input int limit, output int waited);
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > limit) $fatal(1, "%s: operation not done after %0d cycles", NAME, limit);
    end while (!op.done);
  endtask

  // With no backpressure a row takes 5 H cycles on the bus. A save may lose
  // one more cycle between rows, while sn_dma takes the next request.
  task automatic save_rate(input int heads, input int count);
    int cycles;
    int limit;
    set_job(heads);
    load_x(0, count - 1);
    keep_saved(0, count - 1);
    written.delete();
    cache.delete();
    wr_ready_pct   = 100;
    wr_request_pct = 100;
    issue(OP_SAVE, 0, 0, count, SAVE_BASE);
    time_op(200000, cycles);
    limit = count * (5 * heads + 2) + 40;
    if (cycles > limit)
      $fatal(
          1,
          "%s: save of %0d rows at H %0d took %0d cycles, limit %0d",
          NAME,
          count,
          heads,
          cycles,
          limit
      );
    check_save_area(heads, 0, count);
    $display("%s: save of %0d rows at H %0d in %0d cycles", NAME, count, heads, cycles);

    load_x(0, count - 1);
    rd_gap_pct = 0;
    issue(OP_RESTORE, 0, 0, count, SAVE_BASE);
    time_op(200000, cycles);
    limit = count * 5 * heads + 60;
    if (cycles > limit)
      $fatal(
          1,
          "%s: restore of %0d rows at H %0d took %0d cycles, limit %0d",
          NAME,
          count,
          heads,
          cycles,
          limit
      );
    take_restored(0, 4 * heads, 4 * heads * count);
    check_x(0, count - 1);
    $display("%s: restore of %0d rows at H %0d in %0d cycles", NAME, count, heads, cycles);
    wr_request_pct = 50;
  endtask

  // Flush in the middle of a save and of a restore, then each one whole
  task automatic save_flush(input int heads, input int count);
    set_job(heads);
    load_x(0, count - 1);
    keep_saved(0, count - 1);
    wr_ready_pct = 20;
    issue(OP_SAVE, 0, 0, count, SAVE_BASE);
    repeat (30) @(posedge clk);
    pulse_flush();
    wr_ready_pct = 60;
    save_rows(heads, 0, count);

    load_x(0, count - 1);
    rd_gap_pct = 10;
    issue(OP_RESTORE, 0, 0, count, SAVE_BASE);
    repeat (25) @(posedge clk);
    pulse_flush();
    issue(OP_RESTORE, 0, 0, count, SAVE_BASE);
    wait_op(200000);
    rd_gap_pct = 0;
    take_restored(0, 4 * heads, 4 * heads * count);
    check_x(0, count - 1);
    $display("%s: save and restore flushed at H %0d", NAME, heads);
  endtask

  // A bus error on one beat of a restore. The unit raises no fault, the
  // words completed before the bad beat are restored and no later word is
  // written, and done still comes.
  task automatic restore_error(input int heads, input int count);
    int bad_beat;
    int good_words;
    int waited;
    set_job(heads);
    load_x(0, count - 1);
    keep_saved(0, count - 1);
    wr_ready_pct = 100;
    save_rows(heads, 0, count);

    load_x(0, count - 1);
    bad_beat = 5 * heads + 2;
    rd_err_beat = rd_beats_sent + bad_beat;
    issue(OP_RESTORE, 0, 0, count, SAVE_BASE);
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (op.fault) $fatal(1, "%s: restore raised a fault", NAME);
      if (waited > 200000) $fatal(1, "%s: restore with a bus error not done", NAME);
    end while (!op.done);
    rd_err_beat = -1;

    // Word g ends in beat (5 g + 4) / 4 of the stream
    good_words  = 0;
    for (int g = 0; g < 4 * heads * count; g++) begin
      if ((5 * g + 4) / 4 < bad_beat) good_words = g + 1;
    end
    take_restored(0, 4 * heads, good_words);
    check_x(0, count - 1);
    pulse_flush();
    $display("%s: restore with a bus error at H %0d", NAME, heads);
  endtask

  initial begin
    spill_phase = 1'b0;
    spill_done = 1'b0;
    job.flush = 1'b0;
    job.job = '0;
    op.valid = 1'b0;
    op.op = '0;
    wr_requests = 0;
    wr_ready_pct = 50;
    wr_request_pct = 50;
    rd_gap_pct = 0;
    rd_beats_sent = 0;
    rd_err_beat = -1;
    want_src = SRC_SHARED;
    clock = 0;
    wait (phase == PH_DONE);
    @(posedge clk);
    spill_phase = 1'b1;
    spill_and_fill(SPILL_HEADS_A, SPILL_RECORDS);
    spill_and_fill(SPILL_HEADS_B, SPILL_RECORDS);
    batched_spill_and_fill(SPILL_HEADS_A, SPILL_RECORDS);
    batched_spill_and_fill(SPILL_HEADS_B, SPILL_RECORDS);
    save_and_restore(SAVE_HEADS_A, C_CAP - 1, 1);
    save_and_restore(SAVE_HEADS_A, C_CAP - SAVE_ROWS - 2, SAVE_ROWS);
    save_and_restore(SAVE_HEADS_B, 0, 1);
    save_and_restore(SAVE_HEADS_B, 1, SAVE_ROWS);
    save_rate(SAVE_HEADS_A, 4);
    save_rate(SAVE_HEADS_B, 4);
    save_flush(SAVE_HEADS_A, SAVE_ROWS);
    restore_error(SAVE_HEADS_B, 3);
    spill_done = 1'b1;
  end


endmodule
