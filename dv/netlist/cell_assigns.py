#!/usr/bin/env python3
"""Replace the standard cells of a netlist with the logic of their own models."""
import re

GATES = {"and": " & ", "or": " | ", "xor": " ^ ", "nand": " & ", "nor": " | ", "xnor": " ^ "}
INVERTED = ("nand", "nor", "xnor")
MODULE = re.compile(r"^module\s+(\w+)\s*\((.*?)\);(.*?)^endmodule\b", re.MULTILINE | re.DOTALL)
PRIMITIVE = re.compile(r"^\s*(\w+)\s*\(([^()]*)\);", re.MULTILINE)
FLOP = re.compile(r"^module\s+(\w+).*?always\s*@\(posedge\s+(\w+)\)\s*(\w+)\s*<=\s*(\w+);",
                  re.MULTILINE | re.DOTALL)


def combinational_cells(paths):
    """Cells whose function is made of gate primitives only, as one expression per output over
    the input pins, which stand in the expression as {pin}."""
    cells = {}
    for path in paths:
        for name, _, body in MODULE.findall(path.read_text()):
            if "// Function" not in body:
                continue
            function = body.split("// Function", 1)[1].split("// Timing", 1)[0]
            outputs = re.findall(r"^\s*output\s+([\w\s,]+);", body, re.MULTILINE)
            inputs = re.findall(r"^\s*input\s+([\w\s,]+);", body, re.MULTILINE)
            outputs = [p.strip() for group in outputs for p in group.split(",")]
            inputs = [p.strip() for group in inputs for p in group.split(",")]
            driven = {}
            ok = True
            for gate, terminals in PRIMITIVE.findall(function):
                terminals = [t.strip() for t in terminals.split(",")]
                if gate in ("not", "buf"):
                    source = terminals[-1]
                    for out in terminals[:-1]:
                        driven[out] = f"~{source}" if gate == "not" else source
                elif gate in GATES:
                    expression = GATES[gate].join(terminals[1:])
                    driven[terminals[0]] = f"~({expression})" if gate in INVERTED else f"({expression})"
                else:
                    ok = False
            if not ok or not outputs or any(out not in driven for out in outputs):
                continue

            def expand(expression, depth=0):
                if depth > 64:
                    raise ValueError(f"cell_assigns: loop in the model of {name}")

                def one(match):
                    word = match.group(0)
                    if word in inputs:
                        return "{" + word + "}"
                    if word in driven:
                        return "(" + expand(driven[word], depth + 1) + ")"
                    return word
                return re.sub(r"(?<!')\b[A-Za-z_]\w*\b", one, expression)

            cells[name] = {"inputs": inputs, "outputs": outputs,
                           "functions": {out: expand(driven[out]) for out in outputs}}
    return cells


def flop_cells(path):
    """Flip-flop models of the form always @(posedge CLK) Q <= D: cell, clock, output and data pins."""
    return {name: (clock, q, d) for name, clock, q, d in FLOP.findall(path.read_text())}


INSTANCE = re.compile(r"^\s*(\w+_ASAP7_75t_R)\s+(\S+)\s*\(\s*$")
PIN = re.compile(r"^\s*\.(\w+)\((.*)\),?\s*$")


def rewrite(text, cells, flops):
    """One module's text with its combinational cells as assigns and its flip-flops as one
    register vector per clock. Returns the text and the count of each cell replaced."""
    lines = text.split("\n")
    out = []
    registers = {}
    replaced = {}
    i = 0
    while i < len(lines):
        match = INSTANCE.match(lines[i])
        if not match or (match.group(1) not in cells and match.group(1) not in flops):
            out.append(lines[i])
            i += 1
            continue
        cell = match.group(1)
        pins = {}
        i += 1
        while not lines[i].strip().startswith(");"):
            pin = PIN.match(lines[i])
            if not pin:
                raise ValueError(f"cell_assigns: cannot read pin line {lines[i]!r}")
            pins[pin.group(1)] = pin.group(2)
            i += 1
        i += 1
        while out and out[-1].strip().startswith("(*"):
            out.pop()
        replaced[cell] = replaced.get(cell, 0) + 1
        if cell in flops:
            clock, q, d = flops[cell]
            if pins.get(q, "").strip():
                registers.setdefault(pins[clock], []).append((pins[q], pins[d]))
            continue
        info = cells[cell]
        for output in info["outputs"]:
            target = pins.get(output, "").strip()
            if not target:
                continue
            if any(not pins.get(p, "").strip() for p in info["inputs"]):
                raise ValueError(f"cell_assigns: {cell} {match.group(2)} has an open input")
            values = {p: "(" + pins[p] + " )" if pins[p].lstrip().startswith("\\") else "(" + pins[p] + ")"
                      for p in info["inputs"]}
            out.append(f"  assign {pins[output]} = " + info["functions"][output].format(**values) + ";")
    body = []
    for index, (clock, bits) in enumerate(registers.items()):
        name = f"netlist_flop_q_{index}"
        body.append(f"  reg [{len(bits) - 1}:0] {name};")
        body.append(f"  always @(posedge {clock}) begin")
        body += [f"    {name}[{k}] <= {d};" for k, (_, d) in enumerate(bits)]
        body.append("  end")
        body += [f"  assign {q} = {name}[{k}];" for k, (q, _) in enumerate(bits)]
    end = max(k for k, line in enumerate(out) if line.startswith("endmodule"))
    out[end:end] = body
    return "\n".join(out), replaced


def check_bench(used, cells, flops):
    """A testbench for Icarus that drives every input pattern into each replaced combinational cell,
    stock model beside its expression, and a random bit stream into each replaced flip-flop beside
    a register, and prints cell-check PASS or the first differences."""
    combinational = sorted(c for c in used if c in cells)
    width = max([len(cells[c]["inputs"]) for c in combinational] + [1])
    lines = ["// Generated by dv/netlist/netlist_top.py", "`timescale 1ns/1ps", "module cell_check;",
             f"  reg [{width - 1}:0] stimulus;", "  reg clock;", "  reg data;", "  integer errors;",
             "  integer vector;", ""]
    compare = []
    for index, cell in enumerate(combinational):
        info = cells[cell]
        inputs = {p: f"stimulus[{k}]" for k, p in enumerate(info["inputs"])}
        for output in info["outputs"]:
            lines.append(f"  wire model_{index}_{output};")
            lines.append(f"  wire assign_{index}_{output} = " + info["functions"][output].format(**inputs) + ";")
            compare.append((cell, output, f"model_{index}_{output}", f"assign_{index}_{output}",
                            len(info["inputs"])))
        pins = [f".{p}({net})" for p, net in inputs.items()]
        pins += [f".{output}(model_{index}_{output})" for output in info["outputs"]]
        lines.append(f"  {cell} cell_{index} ({', '.join(pins)});")
    for index, cell in enumerate(sorted(c for c in used if c in flops)):
        clock, q, d = flops[cell]
        lines.append(f"  wire flop_model_{index};")
        lines.append(f"  reg flop_register_{index};")
        lines.append(f"  always @(posedge clock) flop_register_{index} <= data;")
        lines.append(f"  {cell} flop_{index} (.{clock}(clock), .{d}(data), .{q}(flop_model_{index}));")
        compare.append((cell, q, f"flop_model_{index}", f"flop_register_{index}", 0))
    lines += ["", "  initial begin", "    errors = 0;", "    clock = 0;", "    data = 0;",
              f"    for (vector = 0; vector < {2 ** width}; vector = vector + 1) begin",
              "      stimulus = vector;", "      #1;"]
    for cell, output, model, expression, inputs in compare:
        if inputs:
            lines += [f"      if (vector < {2 ** inputs} && {model} !== {expression}) begin",
                      "        errors = errors + 1;",
                      f"        if (errors <= 10) $display(\"{cell} {output}: inputs %b, model %b, assign %b\", "
                      f"stimulus[{inputs - 1}:0], {model}, {expression});",
                      "      end"]
    lines += ["    end", "    for (vector = 0; vector < 64; vector = vector + 1) begin",
              "      data = $random;", "      #1 clock = 1;", "      #1 clock = 0;"]
    for cell, output, model, expression, inputs in compare:
        if not inputs:
            lines += [f"      if (vector > 0 && {model} !== {expression}) begin", "        errors = errors + 1;",
                      f"        if (errors <= 10) $display(\"{cell} {output}: model %b, register %b\", "
                      f"{model}, {expression});", "      end"]
    lines += ["    end",
              f"    if (errors == 0) $display(\"cell-check PASS, {len(compare)} outputs of {len(used)} cell kinds\");",
              "    else $display(\"cell-check FAIL, %0d differences\", errors);", "    $finish;", "  end", "",
              "endmodule", ""]
    return "\n".join(lines)
