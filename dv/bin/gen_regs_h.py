#!/usr/bin/env python3
"""Write include/gnl_regs.h from the localparams of rtl/pkg/gnl_reg_pkg.sv."""

import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))
import gnl_regs  # noqa: E402

PARAM = re.compile(r"^\s*localparam\s+(?:int unsigned|logic\s*\[[^\]]+\])\s+(\w+)\s*=\s*([^;]+);")
COMMENT = re.compile(r"^\s*//\s*(.+)$")


def value(text):
    text = text.strip().replace("_", "")
    match = re.fullmatch(r"(\d+)'([hd])([0-9A-Fa-f]+)", text)
    if match:
        base = 16 if match.group(2) == "h" else 10
        return int(match.group(3), base), match.group(2) == "h"
    return int(text), False


def render(source):
    out = [
        "/* Generated from rtl/pkg/gnl_reg_pkg.sv by dv/bin/gen_regs_h.py. Do not edit. */",
        "#ifndef GNL_REGS_H",
        "#define GNL_REGS_H",
        "",
    ]
    for line in source.splitlines()[2:]:
        param = PARAM.match(line)
        comment = COMMENT.match(line)
        if param:
            number, is_hex = value(param.group(2))
            text = f"0x{number:04X}u" if is_hex else f"{number}u"
            out.append(f"#define GNL_{param.group(1)} {text}")
        elif comment:
            out.append(f"/* {comment.group(1)} */")
        elif not line.strip() and out[-1] != "":
            out.append("")
    out += [
        "",
        "#define GNL_FE_REG(band, reg) (GNL_REG_FE_BASE + (band) * GNL_REG_FE_STRIDE + (reg))",
        "#define GNL_IMIT_REG(band, reg) (GNL_REG_IMIT_BASE + (band) * GNL_REG_IMIT_STRIDE + (reg))",
        "#define GNL_RING_REG(ring, reg) (GNL_REG_RING_BASE + (ring) * GNL_REG_RING_STRIDE + (reg))",
        "#define GNL_CH_REG(ch, reg) (GNL_REG_CH_BASE + (ch) * GNL_REG_CH_STRIDE + (reg))",
        "",
        "#endif",
        "",
    ]
    return "\n".join(out)


def spec_mismatches(header):
    """E1 fields whose header value differs from doc/interface.rst."""
    defines = dict(re.findall(r"^#define GNL_(\w+) (0x[0-9A-F]+|\d+)u$", header, re.MULTILINE))
    wrong = []
    for name, want in gnl_regs.e1_layout().items():
        have = defines.get(name)
        if have is None or int(have, 0) != want:
            wrong.append(f"GNL_{name} is {have or 'missing'}, doc/interface.rst gives {want}")
    return wrong


def main():
    text = render((ROOT / "rtl/pkg/gnl_reg_pkg.sv").read_text())
    target = ROOT / "include/gnl_regs.h"
    if len(sys.argv) > 1 and sys.argv[1] == "--check":
        header = target.read_text()
        if header != text:
            print("include/gnl_regs.h is out of date with rtl/pkg/gnl_reg_pkg.sv")
            return 1
        print("include/gnl_regs.h matches rtl/pkg/gnl_reg_pkg.sv")

        # E1 fields against the specification
        wrong = spec_mismatches(header)
        for line in wrong:
            print(line)
        if wrong:
            return 1
        print(f"{len(gnl_regs.e1_layout())} E1 values of include/gnl_regs.h match doc/interface.rst")
        return 0
    target.write_text(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
