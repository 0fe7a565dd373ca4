"""Port list of a module in a flat Verilog netlist, as Yosys writes it."""

import re

PORT = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;")


def read_ports(text, top):
    """Ports of module top as (direction, name, msb, lsb), the name without its escape and
    msb and lsb as integers, or None for a single bit. None if there is no such module."""
    found = re.search(rf"^\s*module\s+{re.escape(top)}\s*\(.*?\);(.*?)^\s*endmodule", text, re.M | re.S)
    if not found:
        return None
    ports = []
    for line in found.group(1).splitlines():
        match = PORT.match(line)
        if match:
            direction, msb, lsb, name = match.groups()
            if msb is not None:
                msb, lsb = int(msb), int(lsb)
            ports.append((direction, name.lstrip("\\"), msb, lsb))
    return ports


def pin(name):
    """The name as a port reference, escaped if it is not a plain identifier."""
    return name if re.fullmatch(r"[A-Za-z_]\w*", name) else f"\\{name} "
