// APB4 register block for the two job rings. Every access completes in its
// first access cycle, so read data and PSLVERR are decoded from the address in
// that cycle and writes take effect at its end. Each ring keeps its own
// control, configuration and head, which a completion of that ring advances.
// The interrupt status, the error log and the counters are shared.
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

    sn_ring_if.csr ring0,
    sn_ring_if.csr ring1,
    sn_perf_if.csr perf
);

  // Register offsets, ring registers of ring 0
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
  localparam logic [11:0] RING_STRIDE = 12'h080;

  localparam logic [31:0] ID_VALUE = 32'h534e_5055;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0002;

  // Field positions
  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_ABORT = 1;
  localparam int CTRL_CNT_CLEAR = 2;
  localparam int CTRL_LAYER_SWITCH = 3;
  localparam int IRQ_DONE = 0;
  localparam int IRQ_ERROR = 1;
  localparam int IRQ_PER_RING = 2;
  localparam int IRQ_BITS = IRQ_PER_RING * RINGS;
  localparam int ERR_VALID = 31;

  localparam int COUNTERS = 5;
  localparam int COUNTER_W = 48;
  localparam int RING_W = 16;

  logic [11:0] offset;
  logic access;
  logic write_access;
  logic read_access;
  logic full_write;
  logic mapped;
  logic write_error;

  logic irq_status_write;
  logic irq_enable_write;
  logic err_code_write;

  // Per-ring decode
  logic [RINGS-1:0] ctrl_select;
  logic [RINGS-1:0] status_select;
  logic [RINGS-1:0] base_select;
  logic [RINGS-1:0] size_select;
  logic [RINGS-1:0] tail_select;
  logic [RINGS-1:0] head_select;
  logic [RINGS-1:0] ring_config_open;
  logic [RINGS-1:0] tail_in_range;
  logic [RINGS-1:0] ctrl_write;
  logic [RINGS-1:0] base_write;
  logic [RINGS-1:0] size_write;
  logic [RINGS-1:0] tail_write;
  logic [RINGS-1:0] ring_reset;

  // Ring registers
  logic [RINGS-1:0] enable_q;
  logic [RINGS-1:0] abort_q;
  logic [RINGS-1:0] layer_switch_q;
  logic [RINGS-1:0][31:6] base_q;
  logic [RINGS-1:0][RING_W-1:0] size_q;
  logic [RINGS-1:0][RING_W-1:0] head_q;
  logic [RINGS-1:0][RING_W-1:0] tail_q;
  logic [RINGS-1:0][RING_W-1:0] head_next;

  // Shared registers
  logic [IRQ_BITS-1:0] irq_status_q;
  logic [IRQ_BITS-1:0] irq_enable_q;
  logic err_valid_q;
  logic err_ring_err_q;
  logic err_ring_q;
  code_e err_code_q;
  logic [31:0] err_detail_q;
  logic [RING_W-1:0] err_slot_q;
  logic [COUNTERS-1:0][COUNTER_W-1:0] counter_q;

  // Ring state from the sequencer
  logic [RINGS-1:0] ring_busy;
  logic [RINGS-1:0] ring_complete;
  logic [RINGS-1:0] ring_complete_ring_err;
  code_e ring_complete_code[RINGS];
  logic [31:0] ring_complete_detail[RINGS];

  // Events
  logic [RINGS-1:0] done_event;
  logic [RINGS-1:0] error_event;
  logic log_record;
  logic log_ring;
  logic log_clear;
  logic counter_clear;
  logic [COUNTERS-1:0] counter_event;
  logic [COUNTERS-1:0][COUNTER_W-1:0] counter_step;

  // Read path
  logic [RINGS-1:0] ring_mapped;
  logic [31:0] ring_read_data[RINGS];
  logic [2:0] counter_index;
  logic counter_high;
  logic [31:0] counter_word;
  logic [31:0] read_data;
  logic unused_bits;

  // Ring interfaces
  assign ring_busy = {ring1.busy, ring0.busy};
  assign ring_complete = {ring1.complete, ring0.complete};
  assign ring_complete_ring_err = {ring1.complete_ring_err, ring0.complete_ring_err};
  assign ring_complete_code[0] = ring0.complete_code;
  assign ring_complete_code[1] = ring1.complete_code;
  assign ring_complete_detail[0] = ring0.complete_detail;
  assign ring_complete_detail[1] = ring1.complete_detail;

  assign ring0.enable = enable_q[0];
  assign ring0.layer_switch = layer_switch_q[0];
  assign ring0.base = base_q[0];
  assign ring0.size = size_q[0];
  assign ring0.head = head_q[0];
  assign ring0.tail = tail_q[0];
  assign ring0.abort = abort_q[0];

  assign ring1.enable = enable_q[1];
  assign ring1.layer_switch = layer_switch_q[1];
  assign ring1.base = base_q[1];
  assign ring1.size = size_q[1];
  assign ring1.head = head_q[1];
  assign ring1.tail = tail_q[1];
  assign ring1.abort = abort_q[1];

  // Access decode
  assign offset = {paddr[11:2], 2'b00};
  assign access = psel && penable && rst_n;
  assign write_access = access && pwrite;
  assign read_access = access && !pwrite;
  assign full_write = (pstrb == 4'hf);

  assign irq_status_write = write_access && full_write && (offset == REG_IRQ_STATUS);
  assign irq_enable_write = write_access && full_write && (offset == REG_IRQ_ENABLE);
  assign err_code_write = write_access && full_write && (offset == REG_ERR_CODE);

  for (genvar r = 0; r < RINGS; r++) begin : g_ring
    localparam logic [11:0] RING_OFFSET = 12'(r) * RING_STRIDE;

    // Decode
    assign ctrl_select[r] = (offset == REG_CTRL + RING_OFFSET);
    assign status_select[r] = (offset == REG_STATUS + RING_OFFSET);
    assign base_select[r] = (offset == REG_RING_BASE + RING_OFFSET);
    assign size_select[r] = (offset == REG_RING_SIZE + RING_OFFSET);
    assign tail_select[r] = (offset == REG_RING_TAIL + RING_OFFSET);
    assign head_select[r] = (offset == REG_RING_HEAD + RING_OFFSET);

    assign ring_config_open[r] = !enable_q[r] && !ring_busy[r];
    assign tail_in_range[r] = (pwdata[RING_W-1:0] < size_q[r]);

    assign ctrl_write[r] = write_access && full_write && ctrl_select[r];
    assign base_write[r] = write_access && full_write && base_select[r] && ring_config_open[r];
    assign size_write[r] = write_access && full_write && size_select[r] && ring_config_open[r];
    assign tail_write[r] = write_access && full_write && tail_select[r] && tail_in_range[r];
    assign ring_reset[r] = base_write[r] || size_write[r];

    // Control
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        enable_q[r] <= 1'b0;
        abort_q[r] <= 1'b0;
        layer_switch_q[r] <= 1'b0;
      end else begin
        abort_q[r] <= ctrl_write[r] && pwdata[CTRL_ABORT];
        if (ctrl_write[r]) begin
          enable_q[r] <= pwdata[CTRL_ENABLE] && !pwdata[CTRL_ABORT];
          layer_switch_q[r] <= pwdata[CTRL_LAYER_SWITCH];
        end
      end
    end

    // Configuration, tail and head
    assign head_next[r] = (head_q[r] + RING_W'(1) == size_q[r]) ? '0 : head_q[r] + RING_W'(1);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        base_q[r] <= '0;
        size_q[r] <= '0;
        head_q[r] <= '0;
        tail_q[r] <= '0;
      end else begin
        if (base_write[r]) begin
          base_q[r] <= pwdata[31:6];
        end
        if (size_write[r]) begin
          size_q[r] <= pwdata[RING_W-1:0];
        end
        if (ring_reset[r]) begin
          head_q[r] <= '0;
          tail_q[r] <= '0;
        end else begin
          if (ring_complete[r]) begin
            head_q[r] <= head_next[r];
          end
          if (tail_write[r]) begin
            tail_q[r] <= pwdata[RING_W-1:0];
          end
        end
      end
    end

    // Completion events
    assign done_event[r] = ring_complete[r] && (ring_complete_code[r] == CODE_OK);
    assign error_event[r] = ring_complete[r] &&
        ((ring_complete_code[r] != CODE_OK) || ring_complete_ring_err[r]);

    // Read data
    always_comb begin
      ring_mapped[r] = 1'b1;
      ring_read_data[r] = '0;
      if (ctrl_select[r]) begin
        ring_read_data[r][CTRL_ENABLE] = enable_q[r];
        ring_read_data[r][CTRL_LAYER_SWITCH] = layer_switch_q[r];
      end else if (status_select[r]) begin
        ring_read_data[r] = {30'h0, head_q[r] != tail_q[r], ring_busy[r]};
      end else if (base_select[r]) begin
        ring_read_data[r] = {base_q[r], 6'h0};
      end else if (size_select[r]) begin
        ring_read_data[r] = {16'h0, size_q[r]};
      end else if (tail_select[r]) begin
        ring_read_data[r] = {16'h0, tail_q[r]};
      end else if (head_select[r]) begin
        ring_read_data[r] = {16'h0, head_q[r]};
      end else begin
        ring_mapped[r] = 1'b0;
      end
    end
  end

  // Write errors
  always_comb begin
    write_error = !full_write;
    for (int r = 0; r < RINGS; r++) begin
      if ((base_select[r] || size_select[r]) && !ring_config_open[r]) begin
        write_error = 1'b1;
      end
      if (tail_select[r] && !tail_in_range[r]) begin
        write_error = 1'b1;
      end
    end
  end

  // Interrupt status, set wins over a same-cycle clear
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
    end else begin
      for (int r = 0; r < RINGS; r++) begin
        irq_status_q[IRQ_PER_RING*r+IRQ_DONE] <= done_event[r] ||
            (irq_status_q[IRQ_PER_RING*r+IRQ_DONE] &&
             !(irq_status_write && pwdata[IRQ_PER_RING*r+IRQ_DONE]));
        irq_status_q[IRQ_PER_RING*r+IRQ_ERROR] <= error_event[r] ||
            (irq_status_q[IRQ_PER_RING*r+IRQ_ERROR] &&
             !(irq_status_write && pwdata[IRQ_PER_RING*r+IRQ_ERROR]));
      end
      if (irq_enable_write) begin
        irq_enable_q <= pwdata[IRQ_BITS-1:0];
      end
    end
  end

  assign irq = (irq_status_q & irq_enable_q) != '0;

  // Error log. A clear in the cycle of a new error records the new one, and
  // ring 0 is recorded when both rings fail in the same cycle.
  assign log_clear = err_code_write && pwdata[ERR_VALID];
  assign log_record = (error_event != '0) && (!err_valid_q || log_clear);
  assign log_ring = !error_event[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
      err_ring_err_q <= 1'b0;
      err_ring_q <= 1'b0;
      err_code_q <= CODE_NONE;
      err_detail_q <= '0;
      err_slot_q <= '0;
    end else if (log_record) begin
      err_valid_q <= 1'b1;
      err_ring_err_q <= ring_complete_ring_err[log_ring];
      err_ring_q <= log_ring;
      err_code_q <= ring_complete_code[log_ring];
      err_detail_q <= ring_complete_detail[log_ring];
      err_slot_q <= head_q[log_ring];
    end else if (log_clear) begin
      err_valid_q <= 1'b0;
      err_ring_err_q <= 1'b0;
      err_ring_q <= 1'b0;
      err_code_q <= CODE_NONE;
      err_detail_q <= '0;
      err_slot_q <= '0;
    end
  end

  // Performance counters, cleared from CTRL of ring 0 only
  assign counter_clear = ctrl_write[0] && pwdata[CTRL_CNT_CLEAR];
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
      REG_IRQ_STATUS: read_data = 32'(irq_status_q);
      REG_IRQ_ENABLE: read_data = 32'(irq_enable_q);
      REG_ERR_CODE: read_data = {err_valid_q, 21'h0, err_ring_q, err_ring_err_q, err_code_q};
      REG_ERR_DETAIL: read_data = err_detail_q;
      REG_ERR_SLOT: read_data = {16'h0, err_slot_q};
      default: begin
        if ((offset >= REG_CNT_FIRST) && (offset <= REG_CNT_LAST)) begin
          read_data = counter_word;
        end else begin
          mapped = ring_mapped != '0;
          for (int r = 0; r < RINGS; r++) begin
            read_data = read_data | ring_read_data[r];
          end
        end
      end
    endcase
  end

  assign pready = rst_n;
  assign prdata = read_access ? read_data : '0;
  assign pslverr = read_access ? !mapped : (write_access && write_error);

  // Protection bits and the byte lane of the address are ignored
  assign unused_bits = ^{pprot, paddr[1:0]};

endmodule
