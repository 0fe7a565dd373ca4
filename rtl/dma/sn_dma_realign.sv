// We shift each read stream so word 0 of its request lands in bits 31:0. For a
// request starting at word offset o, client beat k takes words o..3 of bus beat
// k and words 0..o-1 of bus beat k+1, so each client keeps its previous bus
// beat. When the last words of a request all sit in its last bus beat, that
// beat yields two client beats and the second waits a cycle in a per-client
// spill register, which is free again because the request's first beat yielded
// nothing.
module sn_dma_realign
  import sn_pkg::*;
#(
    parameter int CLIENTS = 4,
    parameter int BUILT_WORDS = BEAT_W / 32,
    localparam int CLIENT_W = $clog2(CLIENTS)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic beat_valid,
    input logic [CLIENT_W-1:0] beat_client,
    input logic beat_first,
    input logic beat_last,
    input logic [1:0] beat_offset,
    input logic beat_extra,
    input logic [1:0] beat_tail,
    input logic [BEAT_W-1:0] beat_data,
    input logic beat_err,

    output logic [CLIENTS-1:0] data_valid,
    output logic [CLIENTS-1:0][BEAT_W-1:0] data,
    output logic [CLIENTS-1:0] data_last,
    output logic [CLIENTS-1:0] data_err,

    output logic idle
);

  localparam int WORDS = BEAT_W / 32;
  localparam logic [BEAT_W-1:0] BUILT_BITS = BEAT_W'({(32 * BUILT_WORDS) {1'b1}});

  typedef logic [WORDS-1:0][31:0] beat_t;

  typedef struct packed {
    beat_t data;
    logic  last;
    logic  err;
  } out_t;

  beat_t in_words;
  beat_t held_words;
  logic held_err;
  beat_t joined;
  beat_t shifted;

  logic first_present;
  logic second_present;
  out_t first_beat;
  out_t second_beat;

  beat_t [CLIENTS-1:0] hold_data;
  logic [CLIENTS-1:0] hold_err;

  logic [CLIENTS-1:0] out_valid;
  out_t [CLIENTS-1:0] out_beat;
  logic [CLIENTS-1:0] spill_valid;
  out_t [CLIENTS-1:0] spill_beat;
  logic [CLIENTS-1:0] take_first;
  logic [CLIENTS-1:0] take_second;

  function automatic beat_t keep_words(input beat_t value, input logic [1:0] tail);
    beat_t result;
    for (int w = 0; w < WORDS; w++) begin
      result[w] = (w <= int'(tail)) ? value[w] : 32'h0;
    end
    return result;
  endfunction

  assign in_words   = beat_data;
  assign held_words = hold_data[beat_client];
  assign held_err   = hold_err[beat_client];

  // Word shift by the request offset
  always_comb begin
    for (int w = 0; w < WORDS; w++) begin
      logic [2:0] source;
      source = 3'(beat_offset) + 3'(w);
      if (source < 3'(WORDS)) begin
        joined[w]  = held_words[source[1:0]];
        shifted[w] = in_words[source[1:0]];
      end else begin
        joined[w]  = in_words[source[1:0]];
        shifted[w] = 32'h0;
      end
    end
  end

  // Candidate client beats
  assign first_present  = beat_valid && ((beat_offset == 2'd0) || !beat_first);
  assign second_present = beat_valid && beat_last && beat_extra;

  always_comb begin
    first_beat.last = beat_last && !beat_extra;
    if (beat_offset == 2'd0) begin
      first_beat.data = in_words;
      first_beat.err  = beat_err;
    end else begin
      first_beat.data = joined;
      first_beat.err  = beat_err || held_err;
    end
    if (first_beat.last) begin
      first_beat.data = keep_words(first_beat.data, beat_tail);
    end

    second_beat.data = keep_words(shifted, beat_tail);
    second_beat.last = 1'b1;
    second_beat.err  = beat_err;

    // Words past BUILT_WORDS stay zero
    first_beat.data  = first_beat.data & BUILT_BITS;
    second_beat.data = second_beat.data & BUILT_BITS;
  end

  // Per-client output and spill
  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    assign take_first[c]  = first_present && (beat_client == CLIENT_W'(c));
    assign take_second[c] = second_present && (beat_client == CLIENT_W'(c));

    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        out_valid[c]   <= 1'b0;
        spill_valid[c] <= 1'b0;
      end else if (spill_valid[c]) begin
        out_valid[c]   <= 1'b1;
        spill_valid[c] <= take_first[c] || take_second[c];
      end else begin
        out_valid[c]   <= take_first[c] || take_second[c];
        spill_valid[c] <= take_first[c] && take_second[c];
      end
    end

    always_ff @(posedge clk) begin
      if (spill_valid[c]) begin
        out_beat[c] <= spill_beat[c];
        if (take_first[c]) begin
          spill_beat[c] <= first_beat;
        end else if (take_second[c]) begin
          spill_beat[c] <= second_beat;
        end
      end else begin
        if (take_first[c]) begin
          out_beat[c] <= first_beat;
        end else if (take_second[c]) begin
          out_beat[c] <= second_beat;
        end
        if (take_first[c] && take_second[c]) begin
          spill_beat[c] <= second_beat;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (beat_valid && (beat_client == CLIENT_W'(c))) begin
        hold_data[c] <= in_words;
        hold_err[c]  <= beat_err;
      end
    end

    assign data_valid[c] = out_valid[c];
    assign data[c] = out_beat[c].data;
    assign data_last[c] = out_valid[c] && out_beat[c].last;
    assign data_err[c] = out_valid[c] && out_beat[c].err;
  end

  assign idle = (out_valid == '0) && (spill_valid == '0);

endmodule
