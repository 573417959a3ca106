#!/usr/bin/env python3
"""Write the testbench of the gate-level check from X for one synthesized unit."""
import argparse
import pathlib
import re

parser = argparse.ArgumentParser()
parser.add_argument("--netlist", type=pathlib.Path, required=True)
parser.add_argument("--top", required=True)
parser.add_argument("--out", type=pathlib.Path, required=True)
parser.add_argument("--reset-cycles", type=int, default=16)
parser.add_argument("--settle-cycles", type=int, default=8)
parser.add_argument("--parameters", default="", help="for an RTL top level, for example LANES=2,SPM_KB=16")
args = parser.parse_args()

# Ports of the top module as Yosys writes them
text = args.netlist.read_text()
match = re.search(rf"^module\s+{re.escape(args.top)}\b.*?^endmodule", text, re.MULTILINE | re.DOTALL)
if not match:
    raise SystemExit(f"gate_x: no module {args.top} in {args.netlist}")
ports = []
for direction, msb, name in re.findall(r"^\s*(input|output)\s+(?:wire\s+)?(?:\[\s*(\d+)\s*:\s*\d+\s*\]\s*)?(\w+)\s*[,;]?\s*$",
                                       match.group(0), re.MULTILINE):
    ports.append((direction, int(msb) if msb else 0, name))
inputs = [p for p in ports if p[0] == "input"]
outputs = [p for p in ports if p[0] == "output"]
names = {p[2] for p in ports}
for needed in ("clk", "rst_n"):
    if needed not in names:
        raise SystemExit(f"gate_x: {args.top} has no {needed}")


# A bus field other than its valid or ready is data, and may stay unknown
# while the bus's own valid is low (the channel's valid on AXI). Every other
# output is control.
def valid_of(name):
    channel = re.match(r"^((?:m_axi|s_axil)_(?:aw|ar|w|r|b))(.+)$", name)
    if channel:
        if channel.group(2) in ("valid", "ready"):
            return None
        valid = f"{channel.group(1)}valid"
        return valid if valid in names else ""
    bus = re.match(r"^(m_[a-z0-9]+)_(.+)$", name)
    if not bus or bus.group(2) in ("valid", "ready"):
        return None
    valid = f"{bus.group(1)}_valid"
    return valid if valid in names else ""


lines = ["`timescale 1ns / 10ps", "module gate_x_tb;", ""]
for direction, msb, name in ports:
    kind = "reg" if direction == "input" else "wire"
    lines.append(f"  {kind} [{msb}:0] {name};")
overrides = ", ".join(f".{name}({value})" for name, value in
                      (item.split("=") for item in args.parameters.split(",") if item))
lines += ["", f"  {args.top} {'#(' + overrides + ') ' if overrides else ''}dut ("]
lines.append(",\n".join(f"      .{name}({name})" for _, _, name in ports))
lines += ["  );", "", "  integer errors;", "  integer unknown_data;", ""]

lines.append("  task check;")
lines.append("    input integer cycle;")
lines.append("    begin")
for _, msb, name in outputs:
    valid = valid_of(name)
    if valid is None:
        lines.append(f"      if (^{name} === 1'bx) begin")
        lines.append(f"        $display(\"cycle %0d: control output {name} is %b\", cycle, {name});")
        lines.append("        errors = errors + 1;")
        lines.append("      end")
    elif valid == "":
        lines.append(f"      if (^{name} === 1'bx) begin")
        lines.append(f"        $display(\"cycle %0d: data output {name} is %b with no valid\", cycle, {name});")
        lines.append("        errors = errors + 1;")
        lines.append("      end")
    else:
        lines.append(f"      if (^{name} === 1'bx) begin")
        lines.append(f"        if ({valid} !== 1'b0) begin")
        lines.append(f"          $display(\"cycle %0d: data output {name} is %b while {valid} is %b\", cycle,")
        lines.append(f"                   {name}, {valid});")
        lines.append("          errors = errors + 1;")
        lines.append("        end else begin")
        lines.append("          unknown_data = unknown_data + 1;")
        lines.append("        end")
        lines.append("      end")
lines += ["    end", "  endtask", ""]

# Every register starts at X. Inputs other than the clock are held at zero
# through reset and after it, so the unit sits idle.
lines += ["  integer cycle;", "  initial begin", "    errors = 0;", "    unknown_data = 0;", "    clk = 1'b0;"]
for _, _, name in inputs:
    if name != "clk":
        lines.append(f"    {name} = 0;")
lines += [
    f"    for (cycle = 0; cycle < {args.reset_cycles}; cycle = cycle + 1) begin",
    "      #1.25 clk = 1'b1;",
    "      #1.25 clk = 1'b0;",
    "    end",
    "    #0.5 rst_n = 1'b1;",
    f"    for (cycle = 0; cycle <= {args.settle_cycles}; cycle = cycle + 1) begin",
    "      #0.5 check(cycle);",
    "      #0.25 clk = 1'b1;",
    "      #1.25 clk = 1'b0;",
    "      #0.5;",
    "    end",
    f"    $display(\"{args.top}: %0d control outputs unknown, %0d checks of idle data buses unknown\",",
    "             errors, unknown_data);",
    "    if (errors == 0) $display(\"gate-x PASS\");",
    "    else $display(\"gate-x FAIL\");",
    "    $finish;",
    "  end",
    "",
    "endmodule",
    "",
]

args.out.mkdir(parents=True, exist_ok=True)
(args.out / "gate_x_tb.v").write_text("\n".join(lines))
print(f"gate_x: {len(inputs)} inputs, {len(outputs)} outputs of {args.top}")
