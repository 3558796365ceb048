#!/usr/bin/env python3
# ============================================================================
# gl_ports.py : port include for the gate-level reset testbench
# ============================================================================
#
# Usage: dv/gl/gl_ports.py <netlist> <unit> <include file>
# Writes the declarations, the instance of dk_<unit>, the input task and the
# check task that dv/gl/gl_reset_tb.v includes. Every output listed for the
# unit in dv/gl/control.txt must be a port of the netlist.

import re
import sys
from pathlib import Path

PORT = re.compile(r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?(\w+)\s*;")


def ports_of(netlist, module):
    ports = []
    inside = False
    for line in Path(netlist).read_text().splitlines():
        if re.match(rf"^\s*module\s+{module}\s*\(", line):
            inside = True
        elif inside and re.match(r"^\s*endmodule", line):
            break
        elif inside:
            match = PORT.match(line)
            if match:
                direction, msb, lsb, name = match.groups()
                width = abs(int(msb) - int(lsb)) + 1 if msb else 1
                ports.append((direction, width, name))
    if not ports:
        raise SystemExit(f"gl_ports.py: no module {module} in {netlist}")
    return ports


def control_of(unit):
    for line in (Path(__file__).parent / "control.txt").read_text().splitlines():
        fields = line.split()
        if fields and fields[0] == unit:
            return fields[1:]
    raise SystemExit(f"gl_ports.py: no control outputs for {unit} in control.txt")


def main():
    netlist, unit, include = sys.argv[1:4]
    ports = ports_of(netlist, f"dk_{unit}")
    width = {name: w for direction, w, name in ports if direction == "output"}
    text = []

    # declarations and instance
    for direction, w, name in ports:
        kind = "reg " if direction == "input" and name != "run_i" else "wire"
        text.append(f"  {kind} [{w - 1}:0] {name};")
    text.append(f"  dk_{unit} dut (")
    text.append(",\n".join(f"    .{name}({name})" for _, _, name in ports))
    text.append("  );")

    # The run copy of the reset rises at the same edge as the synchronized
    # reset in dk_rst_sync, so it follows the testbench reset and is not random.
    if any(direction == "input" and name == "run_i" for direction, _, name in ports):
        text.append("  assign run_i = rst_ni;")

    # known random inputs, clock and reset left to the testbench
    text.append("  task automatic drive_inputs;")
    text.append("    begin")
    for direction, w, name in ports:
        if direction == "input" and name not in ("clk_i", "rst_ni", "run_i"):
            words = (w + 31) // 32
            text.append(f"      {name} = {{{', '.join(['$urandom'] * words)}}};")
    text.append("    end")
    text.append("  endtask")

    # unknown control bits
    text.append("  task automatic check_outputs(input integer cycle);")
    text.append("    begin")
    for entry in control_of(unit):
        name = entry.removesuffix("[msb]")
        if name not in width:
            raise SystemExit(f"gl_ports.py: dk_{unit} has no output {name}")
        bits = f"{name}[{width[name] - 1}]" if entry.endswith("[msb]") else name
        text.append(f"      if (^{bits} === 1'bx) begin")
        text.append(f"        $display(\"cycle %0d: {bits} = %b\", cycle, {bits});")
        text.append("        errors = errors + 1;")
        text.append("      end")
    text.append("    end")
    text.append("  endtask")

    Path(include).write_text("\n".join(text) + "\n")


if __name__ == "__main__":
    main()
