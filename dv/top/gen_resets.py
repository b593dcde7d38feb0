#!/usr/bin/env python3
"""Host script for resets of one domain alone in mid-traffic."""

import argparse
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
import gnl_regs  # noqa: E402
import gnl_signal  # noqa: E402

OKAY = 0
SAMPLE_RESTART = 1 << 0
ACQ_REC = 1 << 11
RING_BASE = 0x8000_0000


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="host.txt")
    parser.add_argument("--seed", type=int, default=12)
    parser.add_argument("--records", action="store_true", help="cut a record burst with the core reset")
    args = parser.parse_args()
    params = dict(NUM_LANES=8, NUM_L1_CH=2, NUM_L5_CH=1, EN_L5=1, EN_MPMON=1, CODE_CHIPS=1023, JOB_DEPTH=8)
    r = gnl_regs.by_label(gnl_regs.register_map(params))
    ops = []

    def read(name, value, mask=0xFFFFFFFF):
        ops.append(f"R {r[name].addr:04x} {value:08x} {mask:08x} {OKAY}  # {name}")

    def write(name, value):
        ops.append(f"W {r[name].addr:04x} {value:08x} {OKAY}  # {name}")

    ops.append("WAIT 3000")
    write("TIMEBASE", 2)
    read("TIMEBASE", 1, 1)
    write("IRQ_MASK", SAMPLE_RESTART)
    write("JOB_TAG", 0x1234)
    ops.append("IRQ 0")

    # Sample reset alone: the core keeps its registers and flags the restart
    ops.append("RS 6")
    ops.append("WAIT 600")
    read("STATUS", SAMPLE_RESTART, SAMPLE_RESTART)
    ops.append("IRQ 1")
    read("TIMEBASE", 0, 1)
    read("JOB_TAG", 0x1234)
    write("STATUS", SAMPLE_RESTART)
    ops.append("IRQ 0")
    ops.append("WAIT 3000")

    # Core reset alone, then a read in the first cycle after it
    ops.append("RC 20")
    read("ID", r["ID"].reset)
    read("JOB_TAG", 0)
    read("IRQ_MASK", 0)
    read("STATUS", 0)
    read("TIMEBASE", 0, 1)

    # And a write in the first cycle after it
    ops.append("WAIT 500")
    ops.append("RC 20")
    write("JOB_TAG", 0x0077)
    read("JOB_TAG", 0x0077)

    # Core reset with a record burst cut after three beats
    if args.records:
        ops.append("MEM 100 20 40")
        ops.append(f"RING ACQ {RING_BASE:08x} 00000400")
        for cycle in range(2):
            write("RING_ADDR_ACQ", RING_BASE)
            write("RING_SIZE_ACQ", 4)
            write("RING_CTRL_ACQ", 1)
            write("JOB_CTRL", 0x101)
            write("JOB_SUBMIT", 0)
            if cycle == 0:
                ops.append("WAITW 3 4000000")
                ops.append("RC 20")
                read("RING_WP_ACQ", 0)
                read("RING_CTRL_ACQ", 0)
                read("JOBQ_STATUS", 0)
                ops.append("MEM 100 20 40")
        # A capture job ends only after its 20 ms capture
        ops.append("WAIT 2700000")
        read("RING_WP_ACQ", 1)
        read("STATUS", ACQ_REC, ACQ_REC)
    pathlib.Path(args.out).write_text("\n".join(ops) + "\n")
    gnl_signal.write_noise_file("samples.txt", 4096, args.seed)
    return 0


if __name__ == "__main__":
    sys.exit(main())
