// Two tracked words through sn_fifo, with the invariants that close induction
module fifo_track #(
    parameter int WIDTH = 3,
    parameter int DEPTH = 4,
    parameter int INDEX_W = 5,
    localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int CW = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic in_valid,
    input logic in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic out_valid,
    input logic out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic [CW-1:0] count,
    input logic [AW-1:0] rd_ptr,
    input logic [AW-1:0] wr_ptr,
    input logic [WIDTH-1:0] mem[DEPTH],
    input logic [INDEX_W-1:0] pick_first,
    input logic [INDEX_W-1:0] pick_second
);

  localparam logic [INDEX_W-1:0] INDEX_MAX = '1;
  localparam logic [CW:0] FULL = (CW + 1)'(DEPTH);

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  logic push;
  logic pop;
  logic clear;

  assign push  = in_valid && in_ready;
  assign pop   = out_valid && out_ready;
  assign clear = !rst_n || flush;

  // Words held, counted from the handshakes alone
  logic [CW:0] held;

  always_ff @(posedge clk) begin
    if (clear) begin
      held <= '0;
    end else begin
      held <= held + (CW + 1)'(push) - (CW + 1)'(pop);
    end
  end

  // Push and pop numbers since the last reset or flush. They stop at
  // INDEX_MAX, and the tracked words lie more than DEPTH below it, so both
  // have left before the push number stops.
  logic [INDEX_W-1:0] push_index;
  logic [INDEX_W-1:0] pop_index;

  always_ff @(posedge clk) begin
    if (clear) begin
      push_index <= '0;
      pop_index  <= '0;
    end else begin
      if (push && push_index != INDEX_MAX) begin
        push_index <= push_index + 1'b1;
      end
      if (pop && pop_index != INDEX_MAX) begin
        pop_index <= pop_index + 1'b1;
      end
    end
  end

  // Two tracked words, pushed i-th and j-th with i < j
  logic [INDEX_W-1:0] first_index;
  logic [INDEX_W-1:0] second_index;

  // The indices come from free inputs of the formal top, held for the whole
  // run, because read_slang drops the anyconst attribute.
  logic [INDEX_W-1:0] first_index_prev;
  logic [INDEX_W-1:0] second_index_prev;

  assign first_index  = pick_first;
  assign second_index = pick_second;

  always_ff @(posedge clk) begin
    first_index_prev  <= first_index;
    second_index_prev <= second_index;
  end

  assume property (@(posedge clk) !started ||
      ((first_index == first_index_prev) && (second_index == second_index_prev)));
  assume property (@(posedge clk) first_index < second_index);
  assume property (@(posedge clk) int'(second_index) < int'(INDEX_MAX) - DEPTH);

  logic first_push;
  logic second_push;
  logic first_pop;
  logic second_pop;
  logic first_in;
  logic first_out;
  logic second_in;
  logic second_out;
  logic [WIDTH-1:0] first_data;
  logic [WIDTH-1:0] second_data;

  assign first_push  = push && (push_index == first_index);
  assign second_push = push && (push_index == second_index);
  assign first_pop   = pop && (pop_index == first_index);
  assign second_pop  = pop && (pop_index == second_index);

  always_ff @(posedge clk) begin
    if (clear) begin
      first_in   <= 1'b0;
      first_out  <= 1'b0;
      second_in  <= 1'b0;
      second_out <= 1'b0;
    end else begin
      if (first_push) begin
        first_in <= 1'b1;
      end
      if (second_push) begin
        second_in <= 1'b1;
      end
      if (first_pop) begin
        first_in  <= 1'b0;
        first_out <= 1'b1;
      end
      if (second_pop) begin
        second_in  <= 1'b0;
        second_out <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (first_push) begin
      first_data <= in_data;
    end
    if (second_push) begin
      second_data <= in_data;
    end
  end

  // No push is taken when full, and a word is offered exactly when one is held
  a_no_push_full :
  assert property (@(posedge clk) !started || !(push && held == FULL));

  a_valid_held :
  assert property (@(posedge clk) !started || (out_valid == (held != '0)));

  // The i-th pop carries the i-th word, and the j-th pop the j-th word after it
  a_first_pop :
  assert property (@(posedge clk) !started || !first_pop || (first_in && out_data == first_data));

  a_second_pop :
  assert property (@(posedge clk) !started || !second_pop ||
      (second_in && first_out && out_data == second_data));

`ifndef NO_INVARIANTS
  // Invariants on the FIFO state. The bounded runs leave them out, so that a
  // fault shows up on the properties above.
  function automatic logic [AW-1:0] slot(input logic [AW-1:0] base, input int ahead);
    return AW'((int'(base) + ahead) % DEPTH);
  endfunction

  logic [WIDTH-1:0] first_stored;
  logic [WIDTH-1:0] second_stored;

  assign first_stored  = mem[slot(rd_ptr, int'(first_index)-int'(pop_index))];
  assign second_stored = mem[slot(rd_ptr, int'(second_index)-int'(pop_index))];

  a_held_bound :
  assert property (@(posedge clk) !started || (held <= FULL));

  a_count :
  assert property (@(posedge clk) !started || ((CW + 1)'(count) == held));

  a_pointers :
  assert property (@(posedge clk) !started || ((int'(rd_ptr) < DEPTH) &&
      (int'(wr_ptr) < DEPTH) && (wr_ptr == slot(
      rd_ptr, int'(count)
  ))));

  a_indices :
  assert property (@(posedge clk) !started || ((pop_index <= push_index) &&
      ((push_index == INDEX_MAX) ? (int'(pop_index) >= int'(INDEX_MAX) - DEPTH) :
                                   (int'(push_index) - int'(pop_index) == int'(held)))));

  a_first_state :
  assert property (@(posedge clk) !started || (!(first_in && first_out) &&
      (first_in == ((first_index < push_index) && (first_index >= pop_index))) &&
      (first_out == (first_index < pop_index))));

  a_second_state :
  assert property (@(posedge clk) !started || (!(second_in && second_out) &&
      (second_in == ((second_index < push_index) && (second_index >= pop_index))) &&
      (second_out == (second_index < pop_index))));

  a_first_stored :
  assert property (@(posedge clk) !started || !first_in || (first_stored == first_data));

  a_second_stored :
  assert property (@(posedge clk) !started || !second_in || (second_stored == second_data));

`endif

  // Wrap-around with both words, and a full FIFO that holds both
  c_wrapped :
  cover property (@(posedge clk) started && second_pop && (int'(first_index) >= DEPTH));

  c_full :
  cover property (@(posedge clk) started && first_in && second_in && (held == FULL));

endmodule
