#!/usr/bin/env python3
"""Host script for the register test: reset values, access types and decode errors."""

import argparse
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
import gnl_regs  # noqa: E402
import gnl_signal  # noqa: E402

OKAY = 0
SLVERR = 2
REFUSED_BIT = 1 << 6
RING_CFG_BIT = 1 << 12
SEC_CFG_BIT = 1 << 16


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="host.txt")
    parser.add_argument("--seed", type=int, default=12)
    for name, default in (("NUM_LANES", 8), ("NUM_L1_CH", 2), ("NUM_L5_CH", 1), ("EN_L5", 1), ("EN_MPMON", 1),
                          ("CODE_CHIPS", 1023), ("JOB_DEPTH", 8)):
        parser.add_argument(f"--{name}", type=int, default=default)
    parser.add_argument("--first-cycle", action="store_true",
                        help="start with a core reset alone and read ID in the first cycle after it")
    args = parser.parse_args()
    params = {k: getattr(args, k) for k in ("NUM_LANES", "NUM_L1_CH", "NUM_L5_CH", "EN_L5", "EN_MPMON",
                                            "CODE_CHIPS", "JOB_DEPTH")}
    regs = gnl_regs.register_map(params)
    named = gnl_regs.by_label(regs)
    ops = []

    def read(reg, value, mask=0xFFFFFFFF, resp=OKAY):
        ops.append(f"R {reg.addr:04x} {value & 0xFFFFFFFF:08x} {mask:08x} {resp}  # {gnl_regs.label(reg)}")

    def write(reg, value, resp=OKAY):
        ops.append(f"W {reg.addr:04x} {value & 0xFFFFFFFF:08x} {resp}  # {gnl_regs.label(reg)}")

    if args.first_cycle:
        ops.append("WAIT 200")
        ops.append("RC 20")
        read(named["ID"], named["ID"].reset)

    # Reset values
    ops.append("# reset values")
    for reg in regs:
        if reg.reset is None or reg.name in gnl_regs.TRAFFIC:
            continue
        if reg.access == "WO":
            continue
        read(reg, reg.reset)
    for reg in regs:
        if reg.access == "WO":
            read(reg, 0)

    # Read-only registers refuse writes and keep their value
    ops.append("# read-only")
    for reg in regs:
        if reg.access != "RO":
            continue
        write(reg, 0xFFFFFFFF, SLVERR)
        if reg.reset is not None and reg.name not in gnl_regs.TRAFFIC:
            read(reg, reg.reset)

    # Read-write registers keep exactly their field bits
    ops.append("# read-write")
    special = {"RING_SIZE", "RING_RP", "PPS_NEXT_LO", "MEAS_NEXT_LO", "CTRL", "IRQ_MASK", "E1_SEC_LEN"}
    for reg in regs:
        if reg.access != "RW" or reg.name in special:
            continue
        write(reg, 0xFFFFFFFF)
        read(reg, reg.mask)
        write(reg, 0)
        read(reg, 0)
        write(reg, reg.reset)
        read(reg, reg.reset)

    # Staged pairs load on the high word
    for low, high in (("PPS_NEXT_LO", "PPS_NEXT_HI"), ("MEAS_NEXT_LO", "MEAS_NEXT_HI")):
        write(named[low], 0x89ABCDEF)
        write(named[high], 0x00000001)
        read(named[low], 0x89ABCDEF)
        read(named[high], 0x00000001)

    # Ring pointers are masked to the ring size
    for ring in gnl_regs.RING_NAMES:
        size = named[f"RING_SIZE_{ring}"]
        rp = named[f"RING_RP_{ring}"]
        for log2 in (16, 4, 1):
            write(size, log2)
            read(size, log2)
            write(rp, 0xFFFF)
            read(rp, (1 << log2) - 1)
            write(rp, 0)

    # Sticky registers clear on one and start clear
    ops.append("# write-one-to-clear")
    for reg in regs:
        if reg.access == "W1C":
            write(reg, 0xFFFFFFFF)
            read(reg, 0)

    # Decode errors change nothing and are not refusals
    ops.append("# decode errors")
    mapped = {r.addr for r in regs}
    num_ch = params["NUM_L1_CH"] + (params["NUM_L5_CH"] if params["EN_L5"] else 0)
    holes = [a for a in range(0, 0x0800, 4) if a not in mapped]
    holes += list(range(0x0800, 0x4000, 0x100))
    holes += [0x4000 + 0x80 * c + off for c in range(num_ch) for off in (0x4C, 0x7C)]
    holes += [0x4000 + 0x80 * num_ch + off for off in (0x00, 0x44, 0x48)]
    holes += list(range(0x4000 + 0x80 * (num_ch + 1), 0x10000, 0x1000))
    for addr in holes:
        ops.append(f"R {addr:04x} 00000000 00000000 {SLVERR}")
        ops.append(f"W {addr:04x} ffffffff {SLVERR}")
    tag = named["JOB_TAG"]
    write(tag, 0x1234)
    for strb in (0x1, 0x3, 0xE, 0x0):
        ops.append(f"WS {tag.addr:04x} 0000abcd {strb:x} {SLVERR}")
    read(tag, 0x1234)
    ops.append(f"WU {tag.addr + 1:04x} 0000abcd {SLVERR}")
    ops.append(f"WU {tag.addr + 2:04x} 0000abcd {SLVERR}")
    read(tag, 0x1234)
    read(named["STATUS"], 0, REFUSED_BIT)
    read(named["REFUSE"], 0)

    # A read and a write of one register in the same cycle answer both, the
    # read with the old or the new value, and the new value stays
    ops.append("# same-cycle read and write")
    ops.append(f"RW {tag.addr:04x} 00005678 00001234 00005678 0000ffff")
    read(tag, 0x5678)

    # A refused ring size sets its cause
    ops.append("# refusal")
    size = named["RING_SIZE_ACQ"]
    write(size, 17, SLVERR)
    read(size, 1)
    read(named["REFUSE"], RING_CFG_BIT)
    read(named["STATUS"], REFUSED_BIT, REFUSED_BIT)
    write(named["REFUSE"], 0xFFFFFFFF)
    write(named["STATUS"], 0xFFFFFFFF)
    read(named["REFUSE"], 0)

    # A secondary code longer than 32 chips is refused and leaves the length
    sec_len = named["E1_SEC_LEN"]
    write(sec_len, 32)
    read(sec_len, 32)
    write(sec_len, 33, SLVERR)
    read(sec_len, 32)
    read(named["REFUSE"], SEC_CFG_BIT)
    write(named["REFUSE"], 0xFFFFFFFF)
    write(named["STATUS"], 0xFFFFFFFF)
    write(sec_len, sec_len.reset)
    read(sec_len, sec_len.reset)

    pathlib.Path(args.out).write_text("\n".join(ops) + "\n")
    gnl_signal.write_noise_file("samples.txt", 4096, args.seed)
    return 0


if __name__ == "__main__":
    sys.exit(main())
