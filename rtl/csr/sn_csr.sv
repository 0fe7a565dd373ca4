// APB4 register block. Every access completes in its first access cycle, so
// read data and PSLVERR are decoded from the address in that cycle and writes
// take effect at its end. The block owns the ring head, which a completion
// from sn_cmd advances, and latches the interrupt status, the first error and
// the performance counters.
module sn_csr
  import sn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    output logic [31:0] prdata,
    output logic pready,
    output logic pslverr,

    output logic irq,

    sn_ring_if.csr ring,
    sn_perf_if.csr perf
);

  // Register offsets
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_VERSION = 12'h004;
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_STATUS = 12'h00c;
  localparam logic [11:0] REG_RING_BASE = 12'h010;
  localparam logic [11:0] REG_RING_SIZE = 12'h014;
  localparam logic [11:0] REG_RING_TAIL = 12'h018;
  localparam logic [11:0] REG_RING_HEAD = 12'h01c;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h020;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h024;
  localparam logic [11:0] REG_ERR_CODE = 12'h028;
  localparam logic [11:0] REG_ERR_DETAIL = 12'h02c;
  localparam logic [11:0] REG_ERR_SLOT = 12'h030;
  localparam logic [11:0] REG_CNT_FIRST = 12'h040;
  localparam logic [11:0] REG_CNT_LAST = 12'h064;

  localparam logic [31:0] ID_VALUE = 32'h534e_5055;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  // Field positions
  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_ABORT = 1;
  localparam int CTRL_CNT_CLEAR = 2;
  localparam int IRQ_DONE = 0;
  localparam int IRQ_ERROR = 1;
  localparam int ERR_VALID = 31;

  localparam int COUNTERS = 5;
  localparam int COUNTER_W = 48;
  localparam int RING_W = 16;

  logic [11:0] offset;
  logic access;
  logic write_access;
  logic read_access;
  logic full_write;
  logic ring_config_open;
  logic tail_in_range;
  logic mapped;
  logic write_error;

  logic ctrl_write;
  logic base_write;
  logic size_write;
  logic tail_write;
  logic irq_status_write;
  logic irq_enable_write;
  logic err_code_write;
  logic ring_reset;

  // Registers
  logic enable_q;
  logic abort_q;
  logic [31:6] base_q;
  logic [RING_W-1:0] size_q;
  logic [RING_W-1:0] head_q;
  logic [RING_W-1:0] tail_q;
  logic [RING_W-1:0] head_next;
  logic [1:0] irq_status_q;
  logic [1:0] irq_enable_q;
  logic err_valid_q;
  logic err_ring_q;
  code_e err_code_q;
  logic [31:0] err_detail_q;
  logic [RING_W-1:0] err_slot_q;
  logic [COUNTERS-1:0][COUNTER_W-1:0] counter_q;

  // Events from the sequencer
  logic done_event;
  logic error_event;
  logic log_clear;
  logic counter_clear;
  logic [COUNTERS-1:0] counter_event;
  logic [COUNTERS-1:0][COUNTER_W-1:0] counter_step;

  logic [2:0] counter_index;
  logic counter_high;
  logic [31:0] counter_word;
  logic [31:0] read_data;
  logic unused_bits;

  // Access decode
  assign offset = {paddr[11:2], 2'b00};
  assign access = psel && penable && rst_n;
  assign write_access = access && pwrite;
  assign read_access = access && !pwrite;
  assign full_write = (pstrb == 4'hf);
  assign ring_config_open = !enable_q && !ring.busy;
  assign tail_in_range = (pwdata[RING_W-1:0] < size_q);

  assign ctrl_write = write_access && full_write && (offset == REG_CTRL);
  assign base_write = write_access && full_write && (offset == REG_RING_BASE) && ring_config_open;
  assign size_write = write_access && full_write && (offset == REG_RING_SIZE) && ring_config_open;
  assign tail_write = write_access && full_write && (offset == REG_RING_TAIL) && tail_in_range;
  assign irq_status_write = write_access && full_write && (offset == REG_IRQ_STATUS);
  assign irq_enable_write = write_access && full_write && (offset == REG_IRQ_ENABLE);
  assign err_code_write = write_access && full_write && (offset == REG_ERR_CODE);
  assign ring_reset = base_write || size_write;

  always_comb begin
    write_error = !full_write;
    if ((offset == REG_RING_BASE) || (offset == REG_RING_SIZE)) begin
      write_error = write_error || !ring_config_open;
    end
    if (offset == REG_RING_TAIL) begin
      write_error = write_error || !tail_in_range;
    end
  end

  // Control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      abort_q  <= 1'b0;
    end else begin
      abort_q <= ctrl_write && pwdata[CTRL_ABORT];
      if (ctrl_write) begin
        enable_q <= pwdata[CTRL_ENABLE] && !pwdata[CTRL_ABORT];
      end
    end
  end

  // Ring registers
  assign head_next = (head_q + RING_W'(1) == size_q) ? '0 : head_q + RING_W'(1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base_q <= '0;
      size_q <= '0;
      head_q <= '0;
      tail_q <= '0;
    end else begin
      if (base_write) begin
        base_q <= pwdata[31:6];
      end
      if (size_write) begin
        size_q <= pwdata[RING_W-1:0];
      end
      if (ring_reset) begin
        head_q <= '0;
        tail_q <= '0;
      end else begin
        if (ring.complete) begin
          head_q <= head_next;
        end
        if (tail_write) begin
          tail_q <= pwdata[RING_W-1:0];
        end
      end
    end
  end

  // Interrupt status, set wins over a same-cycle clear
  assign done_event = ring.complete && (ring.complete_code == CODE_OK);
  assign error_event = ring.complete && ((ring.complete_code != CODE_OK) || ring.complete_ring_err);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
    end else begin
      irq_status_q[IRQ_DONE] <= done_event ||
          (irq_status_q[IRQ_DONE] && !(irq_status_write && pwdata[IRQ_DONE]));
      irq_status_q[IRQ_ERROR] <= error_event ||
          (irq_status_q[IRQ_ERROR] && !(irq_status_write && pwdata[IRQ_ERROR]));
      if (irq_enable_write) begin
        irq_enable_q <= pwdata[1:0];
      end
    end
  end

  assign irq = (irq_status_q & irq_enable_q) != '0;

  // Error log. A clear in the cycle of a new error records the new one.
  assign log_clear = err_code_write && pwdata[ERR_VALID];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_valid_q  <= 1'b0;
      err_ring_q   <= 1'b0;
      err_code_q   <= CODE_NONE;
      err_detail_q <= '0;
      err_slot_q   <= '0;
    end else if (error_event && (!err_valid_q || log_clear)) begin
      err_valid_q  <= 1'b1;
      err_ring_q   <= ring.complete_ring_err;
      err_code_q   <= ring.complete_code;
      err_detail_q <= ring.complete_detail;
      err_slot_q   <= head_q;
    end else if (log_clear) begin
      err_valid_q  <= 1'b0;
      err_ring_q   <= 1'b0;
      err_code_q   <= CODE_NONE;
      err_detail_q <= '0;
      err_slot_q   <= '0;
    end
  end

  // Performance counters
  assign counter_clear = ctrl_write && pwdata[CTRL_CNT_CLEAR];
  assign counter_event = {
    perf.wr_beat, perf.rd_beat, perf.array_busy, perf.bitlinear, perf.job_active
  };
  assign counter_step = {
    COUNTER_W'(BEAT_BYTES), COUNTER_W'(BEAT_BYTES), COUNTER_W'(1), COUNTER_W'(1), COUNTER_W'(1)
  };

  for (genvar i = 0; i < COUNTERS; i++) begin : g_counter
    always_ff @(posedge clk) begin
      if (!rst_n || counter_clear) begin
        counter_q[i] <= '0;
      end else if (counter_event[i]) begin
        counter_q[i] <= counter_q[i] + counter_step[i];
      end
    end
  end

  // Read mux
  assign counter_index = 3'((offset - REG_CNT_FIRST) >> 3);
  assign counter_high = offset[2];
  assign counter_word = counter_high ? {16'h0, counter_q[counter_index][COUNTER_W-1:32]}
                                     : counter_q[counter_index][31:0];

  always_comb begin
    mapped = 1'b1;
    read_data = '0;
    case (offset)
      REG_ID: read_data = ID_VALUE;
      REG_VERSION: read_data = VERSION_VALUE;
      REG_CTRL: read_data = {31'h0, enable_q};
      REG_STATUS: read_data = {30'h0, head_q != tail_q, ring.busy};
      REG_RING_BASE: read_data = {base_q, 6'h0};
      REG_RING_SIZE: read_data = {16'h0, size_q};
      REG_RING_TAIL: read_data = {16'h0, tail_q};
      REG_RING_HEAD: read_data = {16'h0, head_q};
      REG_IRQ_STATUS: read_data = {30'h0, irq_status_q};
      REG_IRQ_ENABLE: read_data = {30'h0, irq_enable_q};
      REG_ERR_CODE: read_data = {err_valid_q, 22'h0, err_ring_q, err_code_q};
      REG_ERR_DETAIL: read_data = err_detail_q;
      REG_ERR_SLOT: read_data = {16'h0, err_slot_q};
      default: begin
        if ((offset >= REG_CNT_FIRST) && (offset <= REG_CNT_LAST)) begin
          read_data = counter_word;
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  assign pready = rst_n;
  assign prdata = read_access ? read_data : '0;
  assign pslverr = read_access ? !mapped : (write_access && write_error);

  // Ring interface
  assign ring.enable = enable_q;
  assign ring.base = base_q;
  assign ring.size = size_q;
  assign ring.head = head_q;
  assign ring.tail = tail_q;
  assign ring.abort = abort_q;

  // Protection bits and the byte lane of the address are ignored
  assign unused_bits = ^{pprot, paddr[1:0]};

endmodule
