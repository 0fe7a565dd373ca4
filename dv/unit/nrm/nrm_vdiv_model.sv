// Behavioural vector divider: S(R(num, den)) per lane, in order, random stalls
module nrm_vdiv_model
  import sn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    input int ready_pct,
    sn_vdiv_if.divider vdiv
);

  typedef struct {
    logic [LANES-1:0][ACT_W-1:0] quo;
    logic [15:0] tag;
    logic last;
    longint due;
  } rsp_t;

  rsp_t queue[$];
  longint now;
  longint den;
  logic req_ready_q;
  logic rsp_valid_q;
  rsp_t head;

  function automatic longint round_div(input longint n, input longint d);
    longint mag;
    longint q;
    longint r;
    mag = (n < 0) ? -n : n;
    q   = mag / d;
    r   = mag % d;
    if (2 * r > d || (2 * r == d && q[0])) q = q + 1;
    return (n < 0) ? -q : q;
  endfunction

  function automatic longint clamp20(input longint v);
    if (v > 524287) return 524287;
    if (v < -524288) return -524288;
    return v;
  endfunction

  assign vdiv.req_ready = req_ready_q;
  assign vdiv.rsp_valid = rsp_valid_q;
  assign vdiv.rsp_quo   = head.quo;
  assign vdiv.rsp_tag   = head.tag;
  assign vdiv.rsp_last  = head.last;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      now <= now + 1;
      req_ready_q <= 1'b0;
      rsp_valid_q <= 1'b0;
      queue.delete();
    end else begin
      rsp_t entry;
      now <= now + 1;
      req_ready_q <= ($urandom_range(99) < ready_pct);

      if (vdiv.req_valid && vdiv.req_ready) begin
        longint d;
        d = vdiv.req_first ? longint'(vdiv.req_den) : den;
        if (vdiv.req_first) den <= d;
        if (d <= 0) $fatal(1, "divider: zero divisor");
        for (int lane = 0; lane < LANES; lane++) begin
          longint n;
          n = longint'($signed(vdiv.req_num[lane]));
          entry.quo[lane] = ACT_W'(clamp20(round_div(n, d)));
        end
        entry.tag  = vdiv.req_tag;
        entry.last = vdiv.req_last;
        entry.due  = now + 3 + longint'($urandom_range(5));
        queue.push_back(entry);
      end

      if (!rsp_valid_q || vdiv.rsp_ready) begin
        if (queue.size() != 0 && queue[0].due <= now && $urandom_range(99) < ready_pct) begin
          head <= queue.pop_front();
          rsp_valid_q <= 1'b1;
        end else begin
          rsp_valid_q <= 1'b0;
        end
      end
    end
  end

endmodule
