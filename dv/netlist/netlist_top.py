#!/usr/bin/env python3
"""Stitch block netlists of make synth into one netlist for the testbench or the check from X."""
import argparse
import pathlib
import re
import sys

import cell_assigns

parser = argparse.ArgumentParser()
parser.add_argument("--netlists", type=pathlib.Path, nargs="+", required=True)
parser.add_argument("--top", default="tmx_top")
parser.add_argument("--shell", action="store_true", help="wrap the netlist's tmx_top for the testbench")
parser.add_argument("--rtl", type=pathlib.Path, nargs="*", default=[],
                    help="RTL sources of the units that stay RTL, with the netlists' own RTL left out")
parser.add_argument("--lanes", type=int)
parser.add_argument("--spm-kb", type=int)
parser.add_argument("--monitor", type=pathlib.Path, help="dv/tb/tmx_energy_mon.sv")
parser.add_argument("--flops", type=pathlib.Path, help="flip-flop models that replace the stock UDP cells")
parser.add_argument("--cells", type=pathlib.Path, nargs="*", default=[],
                    help="stock cell models, whose logic replaces the cell instances (needs --flops)")
parser.add_argument("--out", type=pathlib.Path, required=True)
args = parser.parse_args()


def write(path, text):
    """Leave an unchanged file alone, so the simulator is not built again."""
    if not path.exists() or path.read_text() != text:
        path.write_text(text)


MODULE = re.compile(r"^module\s+(\S+?)\s*\(.*?^endmodule\b", re.MULTILINE | re.DOTALL)

# Every module once. A block netlist repeats the modules it shares with
# another block, and those copies must be the same text, or one block would
# simulate the other's logic.
modules = {}
origin = {}
for path in args.netlists:
    if not path.exists():
        sys.exit(f"netlist_top: missing {path}, run make synth first")
    found = 0
    for match in MODULE.finditer(path.read_text()):
        name, text = match.group(1), match.group(0)
        found += 1
        if name in modules:
            if modules[name] != text:
                sys.exit(f"netlist_top: module {name} differs between {origin[name]} and {path}")
            continue
        modules[name] = text
        origin[name] = path
    if found == 0:
        sys.exit(f"netlist_top: no module in {path}")

# Every flip-flop or latch cell of the netlists needs its own model, because
# the stock one is a UDP (see dv/netlist/asap7_flops.v)
if args.flops:
    modelled = set(re.findall(r"^module\s+(\w+)", args.flops.read_text(), re.MULTILINE))
    used = set()
    for text in modules.values():
        used.update(re.findall(r"^\s*((?:DFF|SDF|DHL|DLL)\w*_ASAP7_75t_R)\s", text, re.MULTILINE))
    if used - modelled:
        sys.exit(f"netlist_top: no model in {args.flops} of {' '.join(sorted(used - modelled))}")

# Verilator takes about an hour to inline half a million cell instances, so
# with --cells every combinational cell becomes an assign of its stock model's
# gates and every flip-flop a bit of one register per clock. cell_check.v
# compares each replaced cell with its stock model in Icarus.
if args.cells:
    if not args.flops:
        sys.exit("netlist_top: --cells needs --flops")
    library = cell_assigns.combinational_cells(args.cells)
    flops = cell_assigns.flop_cells(args.flops)
    used = {}
    for name in modules:
        modules[name], counts = cell_assigns.rewrite(modules[name], library, flops)
        for cell, count in counts.items():
            used[cell] = used.get(cell, 0) + count
    args.out.mkdir(parents=True, exist_ok=True)
    write(args.out / "cell_check.v", cell_assigns.check_bench(used, library, flops))
    kept = set()
    for text in modules.values():
        kept.update(re.findall(r"^\s*(\w+_ASAP7_75t_R)\s", text, re.MULTILINE))
    print(f"netlist_top: {sum(used.values())} cells of {len(used)} kinds replaced, "
          f"kept as cells: {' '.join(sorted(kept)) or 'none'}")

# RTL units that stay RTL. The house rule of one module per file names each
# file's module, so the RTL of a unit that comes as a netlist is left out.
rtl = [path for path in args.rtl if path.stem not in modules and not (args.shell and path.stem == "tmx_top")]
rtl_modules = {path.stem for path in rtl}

# A unit instantiated but defined nowhere would drop out of the test
missing = set()
for text in modules.values():
    for cell in re.findall(r"^\s*(tmx_\w+)\s+(?:#\(.*?\)\s*)?\S+\s*\(", text, re.MULTILINE | re.DOTALL):
        if cell not in modules and cell not in rtl_modules:
            missing.add(cell)
if missing:
    sys.exit(f"netlist_top: instantiated but not defined: {' '.join(sorted(missing))}")


def rtl_parameters(name):
    """The parameters that a unit's RTL declares, at the build's sizes or else the RTL's defaults,
    which make synth also used."""
    for path in args.rtl:
        if path.stem == name:
            found = re.findall(r"parameter\s+integer\s+(\w+)\s*=\s*(\d+)", path.read_text())
            sizes = {"LANES": args.lanes, "SPM_KB": args.spm_kb}
            return {p: sizes.get(p, int(default)) for p, default in found}
    return {}


def with_parameters(name, text):
    """Give a netlist unit under an RTL parent the parameters it was synthesized with."""
    values = rtl_parameters(name)
    if not values:
        return text
    header = re.match(r"^module\s+\S+?\s*\(.*?\);\n", text, re.DOTALL)
    lines = [f"  parameter integer {p} = {v};" for p, v in values.items()]
    check = " || ".join(f"{p} != {v}" for p, v in values.items())
    lines += [f"  if ({check}) begin : g_size",
              f"    $error(\"{name} was synthesized with {', '.join(f'{p} {v}' for p, v in values.items())}\");",
              "  end"]
    return text[:header.end()] + "\n".join(lines) + "\n" + text[header.end():]


def parameters_on_instances(text):
    """Pass the build's sizes to RTL units that a netlist instantiates without them."""
    for name in rtl_modules:
        values = [f".{p}({v})" for p, v in rtl_parameters(name).items() if p in ("LANES", "SPM_KB")]
        if values:
            text = re.sub(rf"^(\s*){name}(\s+\S+\s*\()", rf"\g<1>{name} #({', '.join(values)})\g<2>", text,
                          flags=re.MULTILINE)
    return text


if rtl and (args.lanes is None or args.spm_kb is None):
    sys.exit("netlist_top: --rtl needs --lanes and --spm-kb")

args.out.mkdir(parents=True, exist_ok=True)
write(args.out / "rtl.f", "".join(f"{path}\n" for path in rtl))

# The monitors bind to RTL modules and signals that a netlist no longer has
if args.monitor:
    monitor = re.sub(r"^bind\s.*?\);\s*$", "", args.monitor.read_text(), flags=re.MULTILINE | re.DOTALL)
    if re.search(r"^bind\s", monitor, re.MULTILINE):
        sys.exit(f"netlist_top: a bind statement of {args.monitor} was not removed")
    write(args.out / args.monitor.name, monitor)

if not args.shell:
    if args.top not in modules and args.top not in rtl_modules:
        sys.exit(f"netlist_top: no {args.top} among the netlists and the RTL")
    stitched = [parameters_on_instances(with_parameters(name, text) if rtl else text)
                for name, text in modules.items()]
    write(args.out / "netlist.v", "\n\n".join(stitched) + "\n")
    print(f"netlist_top: {len(modules)} netlist modules from {len(args.netlists)} netlists, "
          f"{len(rtl)} RTL files")
    sys.exit(0)

if "tmx_top" not in modules or args.lanes is None or args.spm_kb is None:
    sys.exit("netlist_top: --shell needs the netlist of tmx_top, --lanes and --spm-kb")

# The netlist's top keeps its ports under another name, and a shell with the
# RTL's name and parameters wraps it, because the testbench sets LANES and
# SPM_KB on tmx_top and a netlist has no parameters.
top = modules.pop("tmx_top")
modules["tmx_top_gates"] = re.sub(r"^module\s+tmx_top\s*\(", "module tmx_top_gates(", top, count=1)
ports = []
for direction, width, name in re.findall(r"^\s*(input|output)\s+(\[\d+:\d+\]\s+)?(\S+);", top, re.MULTILINE):
    ports.append((direction, width.strip(), name))
if not ports:
    sys.exit("netlist_top: no ports on tmx_top")

stitched = [parameters_on_instances(with_parameters(name, text) if rtl else text)
            for name, text in modules.items()]
write(args.out / "netlist.v", "\n\n".join(stitched) + "\n")

shell = [
    "// Generated by dv/netlist/netlist_top.py: the synthesized tmx_top under the RTL's name",
    "module tmx_top #(",
    "    parameter integer LANES  = 8,",
    "    parameter integer SPM_KB = 128",
    ") (",
    ",\n".join(f"    {direction} wire {width + ' ' if width else ''}{name}" for direction, width, name in ports),
    ");",
    "",
    f"  if (LANES != {args.lanes} || SPM_KB != {args.spm_kb}) begin : g_size",
    f"    $error(\"the netlist was synthesized with LANES {args.lanes}, SPM_KB {args.spm_kb}\");",
    "  end",
    "",
    "  tmx_top_gates u_gates (",
    ",\n".join(f"      .{name}({name})" for _, _, name in ports),
    "  );",
    "",
    "endmodule",
    "",
]
write(args.out / "tmx_top.sv", "\n".join(shell))

print(f"netlist_top: {len(modules)} netlist modules from {len(args.netlists)} netlists, {len(rtl)} RTL files, "
      f"{len(ports)} ports on tmx_top")
