#!/usr/bin/env python3
"""Check the software register header against the reference model's constants."""
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..")
HEADER = os.path.join(ROOT, "sw", "tmx_regs.h")
MODEL = os.path.join(ROOT, "dv", "model", "tmx_model_pkg.sv")

# header prefix -> model prefix, for the groups both files carry
GROUPS = [
    ("TMX_CTRL_", "CTRL_"),
    ("TMX_STATUS_", "STATUS_"),
    ("TMX_IRQ_", "IRQ_"),
    ("TMX_ERR_", "ERR_"),
    ("TMX_OP_", "OP_"),
    ("TMX_FMT_", "FMT_"),
    ("TMX_OUT_", "OUT_"),
    ("TMX_ACC_", "ACC_"),
    ("TMX_INIT_", "INIT_"),
    ("TMX_ACT_", "ACT_"),
]
SINGLES = {"TMX_ID_VALUE": "ID_VALUE", "TMX_EXT_BYTES": "EXT_BYTES"}
STRUCT_BYTES = {"tmx_desc": 64, "tmx_conv_desc": 64, "tmx_attn_desc": 64, "tmx_ext": 64, "tmx_param": 16}


def header_values(text):
    values = {}
    for name, body in re.findall(r"^#define\s+(TMX_\w+)\s+(.+?)\s*(?:/\*.*)?$", text, re.M):
        if "(" in name or name == "TMX_REGS_H":
            continue
        expr = body.strip()
        shift = re.fullmatch(r"\(\s*(\d+)u\s*<<\s*(\d+)\s*\)", expr)
        plain = re.fullmatch(r"(0x[0-9A-Fa-f]+|\d+)u?", expr)
        if shift:
            values[name] = int(shift.group(1)) << int(shift.group(2))
        elif plain:
            values[name] = int(plain.group(1), 0)
        elif not expr.startswith("(("):
            sys.exit(f"check_regs: cannot parse #define {name} {expr}")
    return values


def model_values(text):
    values = {}
    for name, number in re.findall(r"localparam\s+[\w\s\[\]:-]*?\b(\w+)\s*=\s*([^;]+);", text):
        number = number.strip().replace("_", "")
        based = re.fullmatch(r"(\d+)?'h([0-9A-Fa-f]+)", number)
        if based:
            values[name] = int(based.group(2), 16)
        elif re.fullmatch(r"\d+", number):
            values[name] = int(number)
    return values


def main():
    header = header_values(open(HEADER).read())
    model = model_values(open(MODEL).read())
    errors = []
    checked = 0

    # register offsets: TMX_<NAME> in the header is REG_<NAME> in the model
    model_regs = {name[4:]: value for name, value in model.items() if name.startswith("REG_")}
    for reg, offset in model_regs.items():
        key = "TMX_" + reg
        if key not in header:
            errors.append(f"register {reg} at 0x{offset:03X} is missing from the header")
        elif header[key] != offset:
            errors.append(f"register {reg}: header 0x{header[key]:03X}, model 0x{offset:03X}")
        checked += 1

    for hprefix, mprefix in GROUPS:
        for name, value in header.items():
            if not name.startswith(hprefix) or name[4:] in model_regs:
                continue
            mname = mprefix + name[len(hprefix):]
            if mname in model:
                checked += 1
                if model[mname] != value:
                    errors.append(f"{name}: header {value:#x}, model {mname} {model[mname]:#x}")
            else:
                errors.append(f"{name} has no model constant {mname}")
    for hname, mname in SINGLES.items():
        checked += 1
        if hname not in header or mname not in model:
            errors.append(f"{hname} or {mname} missing")
        elif header[hname] != model[mname]:
            errors.append(f"{hname}: header {header[hname]:#x}, model {model[mname]:#x}")

    # release fields of the ID value, [7:4] major and [3:0] minor
    for hname, shift in (("TMX_VERSION_MAJOR", 4), ("TMX_VERSION_MINOR", 0)):
        checked += 1
        if hname not in header or "ID_VALUE" not in model:
            errors.append(f"{hname} or ID_VALUE missing")
        elif header[hname] != (model["ID_VALUE"] >> shift) & 0xF:
            errors.append(f"{hname}: header {header[hname]}, ID_VALUE gives {(model['ID_VALUE'] >> shift) & 0xF}")

    # descriptor and record sizes, by the C compiler
    source = '#include "tmx_regs.h"\n' + "".join(
        f"_Static_assert(sizeof(struct {name}) == {size}, \"{name} is not {size} bytes\");\n"
        for name, size in STRUCT_BYTES.items()
    )
    with tempfile.TemporaryDirectory() as folder:
        path = os.path.join(folder, "sizes.c")
        with open(path, "w") as handle:
            handle.write(source)
        result = subprocess.run(
            ["cc", "-std=c11", "-Wall", "-Werror", "-fsyntax-only", "-I", os.path.dirname(HEADER), path],
            capture_output=True,
            text=True,
        )
        if result.returncode != 0:
            errors.append("header does not compile with its layout checks:\n" + result.stderr)
    checked += len(STRUCT_BYTES)

    if errors:
        print("\n".join("check_regs: " + line for line in errors))
        return 1
    print(f"check_regs: {checked} header constants and struct sizes match the reference model")
    return 0


if __name__ == "__main__":
    sys.exit(main())
