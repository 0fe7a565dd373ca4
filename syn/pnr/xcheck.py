#!/usr/bin/env python3
"""Write a testbench that resets a unit netlist from X and checks its control outputs."""

import argparse
import re
import sys

from netlist_ports import pin, read_ports

CONTROL_ENDINGS = (
    "valid", "ready", "req", "request", "done", "irq", "busy", "ack", "start", "complete",
    "abort", "enable", "err", "error", "last", "stall", "grant", "flush", "clear", "active",
    "idle", "room",
)
RESET_CYCLES = 8
CHECK_CYCLES = 32


def is_control(name):
    last = re.split(r"[._]", name)[-1].lower()
    return last.endswith(CONTROL_ENDINGS)


def signal(name):
    return "p_" + re.sub(r"\W", "_", name)


def write_bench(ports, top, path, half_period):
    outputs = [name for direction, name, _ in ports if direction == "output"]
    controls = [name for name in outputs if is_control(name)]
    lines = ["`timescale 1ns/10ps", "module tb_xcheck;"]
    lines += ["  reg clk = 1'b0;", "  reg rst_n = 1'b0;"]
    for direction, name, width in ports:
        if name in ("clk", "rst_n"):
            continue
        kind = "reg" if direction == "input" else "wire"
        init = f" = {width}'d0" if direction == "input" else ""
        lines.append(f"  {kind} [{width - 1}:0] {signal(name)}{init};")
    lines.append("  integer unknown = 0;")
    lines.append("  integer unknown_at_start = 0;")
    lines.append("")
    connections = []
    for _, name, _ in ports:
        target = name if name in ("clk", "rst_n") else signal(name)
        connections.append(f"      .{pin(name)}({target})")
    lines.append(f"  {top} dut (")
    lines.append(",\n".join(connections))
    lines.append("  );")
    lines.append("")
    lines.append(f"  always #{half_period} clk = ~clk;")
    lines.append("")
    lines.append("  task automatic check_outputs;")
    for name in controls:
        lines.append(f"    if (^{signal(name)} === 1'bx) begin")
        lines.append(f'      $display("X on {name} at %0t: %b", $time, {signal(name)});')
        lines.append("      unknown += 1;")
        lines.append("    end")
    lines.append("  endtask")
    lines.append("")
    lines.append("  initial begin")
    lines.append("    #0.5;")
    for name in outputs:
        lines.append(f"    if (^{signal(name)} === 1'bx) unknown_at_start += 1;")
    lines.append(f"    repeat ({RESET_CYCLES}) @(posedge clk);")
    lines.append("    @(negedge clk) rst_n = 1'b1;")
    lines.append(f"    repeat ({CHECK_CYCLES}) begin")
    lines.append("      @(negedge clk) check_outputs();")
    lines.append("    end")
    lines.append(f'    $display("{len(controls)} control outputs checked for {CHECK_CYCLES} cycles");')
    lines.append('    $display("%0d outputs unknown before the first edge", unknown_at_start);')
    lines.append("    if (unknown_at_start == 0)")
    lines.append('      $display("XCHECK FAILED, the netlist did not start from X");')
    lines.append('    else if (unknown == 0) $display("XCHECK PASSED");')
    lines.append('    else $display("XCHECK FAILED with %0d unknown samples", unknown);')
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("endmodule")
    with open(path, "w") as bench:
        bench.write("\n".join(lines) + "\n")
    return controls


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("top")
    parser.add_argument("bench")
    parser.add_argument("--half-period", default="1.11")
    args = parser.parse_args()

    ports = read_ports(open(args.netlist).read(), args.top) or []
    ports = [(direction, name, 1 if msb is None else abs(msb - lsb) + 1) for direction, name, msb, lsb in ports]
    names = [name for _, name, _ in ports]
    if "clk" not in names or "rst_n" not in names:
        print(f"xcheck: {args.top} in {args.netlist} has no clk and rst_n ports")
        return 1
    controls = write_bench(ports, args.top, args.bench, args.half_period)
    if not controls:
        print(f"xcheck: no control outputs found on {args.top}")
        return 1
    print(f"xcheck: {len(ports)} ports, control outputs: {' '.join(controls)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
