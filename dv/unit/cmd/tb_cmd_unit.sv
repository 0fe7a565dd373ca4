// Behavioural unit for the sequencer testbench: takes operations after random
// delays, completes them in order, and faults on a chosen operation. An
// OP_HEAD returns the head_token of the cycle it was taken.
module tb_cmd_unit
  import sn_pkg::*;
#(
    parameter int DEPTH = 1,
    parameter int MAX_DELAY = 12
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    sn_op_if.unit port,
    input logic [31:0] head_token,
    input int fault_at,
    input code_e fault_code,
    input logic [31:0] fault_data,
    output op_t done_op,
    output int accepted,
    output int pending
);

  op_t queue[$];
  logic [31:0] result[$];
  int index[$];
  longint due[$];
  longint cycle;
  longint last_due;
  logic ready_q;
  int size_next;

  assign port.ready = ready_q;

  always_ff @(posedge clk) begin
    port.done <= 1'b0;
    port.fault <= 1'b0;
    port.done_data <= '0;
    port.fault_code <= CODE_NONE;
    port.fault_data <= '0;
    if (!rst_n) begin
      queue.delete();
      result.delete();
      index.delete();
      due.delete();
      cycle <= 0;
      last_due <= 0;
      accepted <= 0;
      ready_q <= 1'b0;
      pending <= 0;
      done_op <= '0;
    end else begin
      cycle <= cycle + 1;
      size_next = queue.size();
      if (flush) begin
        queue.delete();
        result.delete();
        index.delete();
        due.delete();
        size_next = 0;
      end else begin
        // Take
        if (port.valid && port.ready) begin
          longint when;
          when = cycle + longint'($urandom_range(MAX_DELAY, 1));
          if (when <= last_due) when = last_due + 1;
          last_due <= when;
          queue.push_back(port.op);
          result.push_back((port.op.kind == OP_HEAD) ? head_token : 32'h0);
          index.push_back(accepted);
          due.push_back(when);
          accepted <= accepted + 1;
        end

        // Complete in order
        if (queue.size() != 0 && cycle >= due[0]) begin
          if (index[0] == fault_at) begin
            port.fault <= 1'b1;
            port.fault_code <= fault_code;
            port.fault_data <= fault_data;
          end else begin
            port.done <= 1'b1;
            port.done_data <= result[0];
          end
          done_op <= queue[0];
          void'(queue.pop_front());
          void'(result.pop_front());
          void'(index.pop_front());
          void'(due.pop_front());
        end
        size_next = queue.size();
      end
      ready_q <= (size_next < DEPTH) && ($urandom_range(3, 0) != 0);
      pending <= size_next;
    end
  end

endmodule
