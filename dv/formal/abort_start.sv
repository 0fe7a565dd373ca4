// Loop abort harness that starts at step START, from the state simulated for the steps before
module abort_start
  import sn_pkg::*;
#(
    parameter int START = 120,
    parameter int READY_WAIT = 0,
    parameter int RESP_WAIT = 0,
    parameter int ABORT_LIMIT = 24,
    parameter int LOOP_PHASE = 4,
    parameter int DONE_WAIT = 4
) (
    input logic clk,
    input logic rst_n,

    input logic ring_enable,
    input logic [ADDR_W-1:6] ring_base,
    input logic [15:0] ring_head,
    input logic [15:0] ring_tail,
    input logic ring_abort,

    input logic ar_ready_choice,
    input logic aw_ready_choice,
    input logic w_ready_choice,
    input logic r_choice,
    input logic b_choice,
    input logic [1:0] r_resp_choice,
    input logic [127:0] r_data_choice,
    input logic [1:0] b_resp_choice,

    input logic [5:0] ready_choice,
    input logic [5:0] done_choice,
    input logic [5:0][31:0] done_data_choice,
    input logic [5:0] fault_choice,
    input logic [5:0][7:0] fault_code_choice,
    input logic [5:0][31:0] fault_data_choice,
    input logic sink_kv_choice,
    input logic sink_ffn_choice,

    input logic [2:0] rd_valid_choice,
    input logic [2:0][ADDR_W-1:0] rd_addr_choice,
    input logic [2:0][DMA_WORDS_W-1:0] rd_words_choice,
    input logic [1:0] wr_valid_choice,
    input logic [1:0][ADDR_W-1:0] wr_addr_choice,
    input logic [1:0][DMA_BEATS_W-1:0] wr_beats_choice,
    input logic [1:0] wr_data_valid_choice
);

  localparam int HEAD = 4;

  logic [7:0] cycle = 8'd0;
  logic prefix;
  logic [5:0][31:0] done_data;

  assign prefix = (cycle < 8'(START));

  always_ff @(posedge clk) begin
    if (prefix) cycle <= cycle + 1'b1;
  end

  // Bit 0 of the head's result is held at 1 in the prefix, so the token of
  // the first step is never EOS and the job state does not turn x. The .sby
  // file frees the registers that hold that token after the simulation.
  always_comb begin
    done_data = done_data_choice;
    if (prefix) done_data[HEAD][0] = 1'b1;
  end

  // Up to START we drive the inputs that the loop assumptions fix. The others
  // stay open, so the simulation carries them as x.
  abort_formal #(
      .READY_WAIT (READY_WAIT),
      .RESP_WAIT  (RESP_WAIT),
      .ABORT_LIMIT(ABORT_LIMIT),
      .LOOP_PHASE (LOOP_PHASE),
      .DONE_WAIT  (DONE_WAIT)
  ) u_h (
      .clk(clk),
      .rst_n(prefix ? (cycle != '0) : rst_n),
      .ring_enable(prefix ? 1'b1 : ring_enable),
      .ring_base(prefix ? '0 : ring_base),
      .ring_head(prefix ? '0 : ring_head),
      .ring_tail(prefix ? 16'd1 : ring_tail),
      .ring_abort(prefix ? 1'b0 : ring_abort),
      .ar_ready_choice(ar_ready_choice),
      .aw_ready_choice(aw_ready_choice),
      .w_ready_choice(w_ready_choice),
      .r_choice(r_choice),
      .b_choice(b_choice),
      .r_resp_choice(prefix ? '0 : r_resp_choice),
      .r_data_choice(r_data_choice),
      .b_resp_choice(prefix ? '0 : b_resp_choice),
      .ready_choice(prefix ? '1 : ready_choice),
      .done_choice(prefix ? '1 : done_choice),
      .done_data_choice(done_data),
      .fault_choice(prefix ? '0 : fault_choice),
      .fault_code_choice(fault_code_choice),
      .fault_data_choice(fault_data_choice),
      .sink_kv_choice(prefix ? 1'b1 : sink_kv_choice),
      .sink_ffn_choice(prefix ? 1'b1 : sink_ffn_choice),
      .rd_valid_choice(prefix ? '0 : rd_valid_choice),
      .rd_addr_choice(rd_addr_choice),
      .rd_words_choice(rd_words_choice),
      .wr_valid_choice(prefix ? '0 : wr_valid_choice),
      .wr_addr_choice(wr_addr_choice),
      .wr_beats_choice(wr_beats_choice),
      .wr_data_valid_choice(wr_data_valid_choice)
  );

endmodule
