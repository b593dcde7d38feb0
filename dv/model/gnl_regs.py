"""Register map of the host interface, read from the tables of doc/interface.rst."""

import pathlib
import re

ROOT = pathlib.Path(__file__).resolve().parents[2]
INTERFACE = ROOT / "doc" / "interface.rst"

# Blocks repeated per band, ring or channel: table's first name, base, stride
BLOCKS = {
    "FE_CFG0": (0x0100, 0x40, "bands"),
    "IMIT_CFG0": (0x0200, 0x40, "bands"),
    "RING_ADDR": (0x0700, 0x20, "rings"),
    "CH_TAP01": (0x4000, 0x80, "channels"),
}
BAND_NAMES = ("L1", "L5")
RING_NAMES = ("ACQ", "MEAS", "CORR")

# Registers whose value follows the sample traffic, so their reset value can
# only be read with the sample path held still
TRAFFIC = {"SC_LO", "SC_HI", "FE_STATUS", "FE_DC", "FE_HIST01", "FE_HIST23", "FE_HIST45", "FE_HIST67",
           "DEC_STATUS", "STATUS", "IMIT_NOTCH_FREQ", "IMIT_NOTCH_DEPTH", "IMIT_BLANK_COUNT"}


class Register:
    def __init__(self, name, addr, access, reset, fields, mask, block=None, index=None):
        self.name = name
        self.addr = addr
        self.access = access
        self.reset = reset
        self.fields = fields
        self.mask = mask
        self.block = block
        self.index = index

    def __repr__(self):
        return f"{self.name}@{self.addr:04x} {self.access} reset={self.reset} mask={self.mask:08x}"


def field_mask(text):
    """Bits named by [h:l] or [b] ranges, or the whole word when none are given."""
    ranges = re.findall(r"(?:^|,\s*)\[(\d+)(?::(\d+))?\]\s+[A-Za-z_]", text)
    if not ranges:
        return 0xFFFFFFFF
    mask = 0
    for high, low in ranges:
        high = int(high)
        low = int(low) if low else high
        mask |= ((1 << (high - low + 1)) - 1) << low
    return mask


def build_values(params):
    l5 = params["NUM_L5_CH"] if params["EN_L5"] else 0
    build0 = params["NUM_LANES"] | (params["NUM_L1_CH"] << 16) | (l5 << 24)
    build1 = (params["CODE_CHIPS"] | (params["JOB_DEPTH"] << 16) | (params["EN_L5"] << 24)
              | (params["EN_MPMON"] << 25))
    # Requantizer levels start at 32, and the L5 level reads zero without L5
    dec_status = 0x00002020 | (0x20 << 16 if params["EN_L5"] else 0)
    return {"BUILD0": build0, "BUILD1": build1, "DEC_STATUS": dec_status}


def parse_tables(text):
    """Rows of every register table: (offset, name, type, reset, fields)."""
    rows = []
    table = []
    for line in text.splitlines():
        match = re.match(r"^(0x[0-9A-Fa-f]{2,4})\s+([A-Z][A-Z0-9_]+)\s+(RO/WO|RW/WO|RO|RW|W1C|WO)\s+(\S+)\s*(.*)$",
                         line)
        if match:
            table.append(match.groups())
        elif line.startswith("====") and table and not line.strip().replace("=", "").strip():
            pass
        elif table and not line.strip():
            rows.append(table)
            table = []
    if table:
        rows.append(table)
    return rows


def band_resets(text):
    """L5 reset values of the channel registers whose reset depends on the band."""
    resets = {}
    for line in text.splitlines():
        match = re.match(r"^([A-Z][A-Z0-9_]+)\s+(0x[0-9A-Fa-f]{8})\s+(0x[0-9A-Fa-f]{8})\s*$", line)
        if match:
            resets[match.group(1)] = int(match.group(3), 16)
    return resets


def parse_reset(text, name, builds):
    if text == "build":
        return builds[name]
    if text == "n/a":
        return None
    return int(text, 0)


def register_map(params, path=INTERFACE):
    """Every register of a build, at its absolute address."""
    text = pathlib.Path(path).read_text()
    builds = build_values(params)
    num_ch = params["NUM_L1_CH"] + (params["NUM_L5_CH"] if params["EN_L5"] else 0)
    counts = {"bands": 2, "rings": 3, "channels": num_ch}
    l5_resets = band_resets(text)
    registers = []
    for table in parse_tables(text):
        first = table[0][1]
        if first in BLOCKS:
            base, stride, kind = BLOCKS[first]
            for index in range(counts[kind]):
                for offset, name, access, reset, fields in table:
                    addr = base + stride * index + int(offset, 16)
                    value = parse_reset(reset, name, builds)
                    if kind == "channels" and index >= params["NUM_L1_CH"] and name in l5_resets:
                        value = l5_resets[name]
                    registers.append(Register(name, addr, access, value, fields,
                                              field_mask(fields), kind, index))
        else:
            for offset, name, access, reset, fields in table:
                mask = field_mask(fields)
                if fields.startswith("Same fields") and registers:
                    mask = registers[-1].mask
                registers.append(Register(name, int(offset, 16), access, parse_reset(reset, name, builds),
                                          fields, mask))
    return registers


def label(reg):
    if reg.block == "bands":
        return f"{reg.name}_{BAND_NAMES[reg.index]}"
    if reg.block == "rings":
        return f"{reg.name}_{RING_NAMES[reg.index]}"
    if reg.block == "channels":
        return f"{reg.name}_{reg.index}"
    return reg.name


def by_label(registers):
    return {label(r): r for r in registers}


PACKAGE = ROOT / "rtl" / "pkg" / "gnl_reg_pkg.sv"


def package_constant(name, path=PACKAGE):
    """A 32-bit localparam of the register package."""
    match = re.search(rf"localparam\s+logic\s*\[31:0\]\s*{name}\s*=\s*32'h([0-9A-Fa-f_]+)\s*;",
                      pathlib.Path(path).read_text())
    if match is None:
        raise KeyError(f"{name} is not in {path}")
    return int(match.group(1).replace("_", ""), 16)


def reset_loop(band):
    """Reset words and loop configuration of a channel of the band (0 L1, 1 L5)."""
    suffix = "_L5" if band else ""
    words = {name: package_constant(f"{name}_RESET{suffix}") for name in ("CH_LOOP_PLL", "CH_LOOP_FD", "CH_LOOP_CTRL")}
    pll, fd, ctrl = words["CH_LOOP_PLL"], words["CH_LOOP_FD"], words["CH_LOOP_CTRL"]
    cfg = dict(pll_k1=pll & 0xFFFF, pll_k2=pll >> 16, fll_k1=fd & 0xFFFF, dll_k1=fd >> 16,
               lock_thresh=ctrl & 0xFFFF, alpha_log2=(ctrl >> 16) & 0xF, fll_en=(ctrl >> 20) & 1)
    return words, cfg



def bit_fields(text):
    """Fields of a description such as "[3:0] generation, [5:4] signal type": name -> (lsb, width)."""
    fields = {}
    for high, low, name in re.findall(r"\[(\d+)(?::(\d+))?\]\s+([^,\[]+)", text):
        low = int(low) if low else int(high)
        fields[name.strip()] = (low, int(high) - low + 1)
    return fields


def line_index(lines, pattern):
    """Index of the first line that matches pattern."""
    for index, line in enumerate(lines):
        if re.match(pattern, line):
            return index
    raise ValueError(f"no line matches {pattern!r}")


def record_table(text, title):
    """Rows of the record table after the paragraph that starts with title: byte -> field text."""
    lines = text.splitlines()
    start = line_index(lines, re.escape(title))
    rows = {}
    for line in lines[start:]:
        match = re.match(r"^(\d+)\s+(\d+)\s+(.+)$", line)
        if match:
            rows[int(match.group(1))] = match.group(3).strip()
        elif rows and line.startswith("===="):
            break
    if not rows:
        raise ValueError(f"no table after {title!r}")
    return rows


def record_field(rows, name):
    """Byte, lsb and width of a named field in a record table."""
    hits = [(byte, bit_fields(text)[name]) for byte, text in rows.items() if name in bit_fields(text)]
    if len(hits) != 1:
        raise ValueError(f"field {name!r} found {len(hits)} times")
    byte, (lsb, width) = hits[0]
    return byte, lsb, width


def e1_layout(path=INTERFACE):
    """E1 signal types, register fields and record fields, named as in include/gnl_regs.h."""
    text = pathlib.Path(path).read_text()
    values = {}

    # Signal types
    lines = text.splitlines()
    start = line_index(lines, r"Type\s+Signal\s+Code setup")
    names = {"C/A": "CA", "E1-B": "E1B", "E1-C": "E1C", "none": "NONE"}
    for line in lines[start + 2:]:
        match = re.match(r"^(\d+)\s+(\S+)\s", line)
        if not match:
            break
        values[f"SIG_TYPE_{names[match.group(2)]}"] = int(match.group(1))
    if len(values) != len(names):
        raise ValueError(f"signal type table has {sorted(values)}")

    def put(prefix, lsb, width, bit=False):
        if bit:
            if width != 1:
                raise ValueError(f"{prefix} is {width} bits wide")
            values[f"{prefix}_BIT"] = lsb
        else:
            values[f"{prefix}_LSB"] = lsb
            values[f"{prefix}_W"] = width

    # Register fields
    registers = {row[1]: row[4] for table in parse_tables(text) for row in table}
    put("CH_CODE_CTRL_SIG", *bit_fields(registers["CH_CODE_CTRL"])["sig_type"])
    put("CH_STATE_SIG", *bit_fields(registers["CH_STATE"])["signal type of the last start"])
    stat = bit_fields(registers["CH_STAT_E1"])
    put("CH_STAT_E1_JUMPS", *stat["jumps"])
    put("CH_STAT_E1_JUMP_DIR", *stat["jump_dir"], bit=True)
    put("CH_STAT_E1_SEC_KNOWN", *stat["sec_known"], bit=True)
    put("CH_STAT_E1_BUMP", *stat["bump"])
    put("CH_STAT_E1_SEC_CHIP", *stat["sec_chip"])

    # Record fields, bit positions within their byte
    meas = record_table(text, "Measurement record (type 0x02)")
    corr = record_table(text, "Correlation record (type 0x03)")
    for prefix, rows, field, byte_name, bit in (
            ("REC_MEAS_SIG", meas, "signal type", "REC_MEAS_SIG_BYTE", False),
            ("REC_MEAS_SEC_CHIP", meas, "secondary chip", "REC_MEAS_SEC_BYTE", False),
            ("REC_MEAS_SEC_KNOWN", meas, "secondary chip known", "REC_MEAS_SEC_BYTE", True),
            ("REC_CORR_JUMP", corr, "jump", "REC_CORR_FLAGS_BYTE", True),
            ("REC_CORR_JUMP_DIR", corr, "jump direction", "REC_CORR_FLAGS_BYTE", True),
            ("REC_CORR_QUARTER", corr, "quarter", "REC_CORR_FLAGS_BYTE", False),
            ("REC_CORR_SIG", corr, "signal type", "REC_CORR_SIG_BYTE", False)):
        byte, lsb, width = record_field(rows, field)
        if values.setdefault(byte_name, byte) != byte:
            raise ValueError(f"{field!r} is in byte {byte}, not in byte {values[byte_name]}")
        put(prefix, lsb, width, bit)
    return values

if __name__ == "__main__":
    params = dict(NUM_LANES=8, NUM_L1_CH=2, NUM_L5_CH=1, EN_L5=1, EN_MPMON=1, CODE_CHIPS=1023, JOB_DEPTH=8)
    for reg in register_map(params):
        print(f"{label(reg):24s} {reg}")
