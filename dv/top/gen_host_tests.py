#!/usr/bin/env python3
"""Host scripts for the host-interface tests: refusals, channel commands, rings."""

import argparse
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
import gnl_acq_model as acq  # noqa: E402
import gnl_regs  # noqa: E402
import gnl_signal as sig  # noqa: E402

OKAY = 0
SLVERR = 2
MS = 40920

# STATUS bits
ST_REFUSED = 1 << 6
ST_ACQ_RING_ERR = 1 << 7
ST_RING_DROP = 1 << 10
ST_CMT_DONE = 1 << 16
STATUS_ALL = (1 << 17) - 1

# REFUSE bits
RF = {name: 1 << bit for bit, name in enumerate(
    ("PENDING", "MARGIN", "QUEUE_FULL", "NC", "VERIFY", "SPACING", "CODE_LEN", "BIT_SYNC", "HANDOFF", "RESERVED",
     "SEED_CH", "BAD_CMD", "RING_CFG", "VMS"))}
REFUSE_ALL = (1 << 14) - 1

# CH_CMD bits
COMMIT_CFG, COMMIT_NCO, START, DISABLE, CANCEL = 1, 2, 4, 8, 16

DWELL_DEFAULT = 0x0203230A
CODE_LEN_CA = 0x03FF03FF


def tap_word(low, high):
    return (low & 0x3FF) | ((high & 0x3FF) << 16)


class Script:
    def __init__(self, params):
        self.params = params
        self.r = gnl_regs.by_label(gnl_regs.register_map(params))
        self.ops = []
        self.generation = {}

    def addr(self, name):
        return self.r[name].addr

    def write(self, name, value, resp=OKAY):
        self.ops.append(f"W {self.addr(name):04x} {value & 0xFFFFFFFF:08x} {resp}  # {name}")

    def read(self, name, value, mask=0xFFFFFFFF):
        self.ops.append(f"R {self.addr(name):04x} {value & 0xFFFFFFFF:08x} {mask:08x} {OKAY}  # {name}")

    def op(self, text):
        self.ops.append(text)

    def clear_status(self):
        self.write("STATUS", STATUS_ALL)
        self.write("REFUSE", REFUSE_ALL)

    def refused(self, name, value, causes, exact=True):
        """A refused write: SLVERR, the cause bits and STATUS.REFUSED, then cleared."""
        self.write(name, value, SLVERR)
        self.read("REFUSE", causes, REFUSE_ALL if exact else causes)
        self.read("STATUS", ST_REFUSED, ST_REFUSED)
        self.clear_status()
        self.read("REFUSE", 0)

    def command(self, ch, bits, causes=0, exact=True):
        if causes:
            self.refused(f"CH_CMD_{ch}", bits, causes, exact)
        else:
            self.write(f"CH_CMD_{ch}", bits)
            self.generation[ch] = (self.generation.get(ch, 0) + 1) & 0xF

    def state(self, ch, pending=None, enabled=None, reserved=None, check_gen=True):
        value = mask = 0
        for bit, flag in ((0, pending), (1, enabled), (2, reserved)):
            if flag is not None:
                value |= int(flag) << bit
                mask |= 1 << bit
        if check_gen:
            value |= self.generation.get(ch, 0) << 4
            mask |= 0xF0
        self.read(f"CH_STATE_{ch}", value, mask)

    def stage_channel(self, ch, code_len=1023):
        code = acq.ca_code_cfg(1 + ch)
        self.write(f"CH_TAP01_{ch}", tap_word(256, 128))
        self.write(f"CH_TAP23_{ch}", tap_word(128, 0))
        self.write(f"CH_TAP45_{ch}", tap_word(-128, -128))
        self.write(f"CH_TAP6_{ch}", tap_word(-256, 0))
        self.write(f"CH_CODE_POLY_{ch}", code["poly_a"] | (code["poly_b"] << 16))
        self.write(f"CH_CODE_INIT_{ch}", code["init_a"] | (code["init_b"] << 16))
        self.write(f"CH_CODE_LEN_{ch}", code["len_a"] | (code_len << 16))
        self.write(f"CH_CODE_CTRL_{ch}", code["stages_a"] | (code["stages_b"] << 4))
        self.write(f"CH_CARR_RATE_{ch}", 0)
        self.write(f"CH_CODE_RATE_{ch}", 1 << 30)


def refusals(s, params, div):
    l1 = params["NUM_L1_CH"]
    absent = l1 + params["NUM_L5_CH"]
    s.clear_status()

    # Search descriptor checks
    code = acq.ca_code_cfg(3)
    s.write("JOB_CODE_POLY", code["poly_a"] | (code["poly_b"] << 16))
    s.write("JOB_CODE_INIT", code["init_a"] | (code["init_b"] << 16))
    s.write("JOB_CODE_LEN", CODE_LEN_CA)
    s.write("JOB_CODE_CTRL", code["stages_a"] | (code["stages_b"] << 4))
    s.write("JOB_CTRL", 1 << 8)
    for nc in (0, 65):
        s.write("JOB_DWELL", (DWELL_DEFAULT & ~0x7F) | nc)
        s.refused("JOB_SUBMIT", 0, RF["NC"])
    for a, b, v, peaks in ((0, 0, 3, 2), (3, 0, 3, 2), (2, 3, 3, 2), (3, 2, 0, 2), (3, 2, 3, 0), (3, 2, 3, 5)):
        s.write("JOB_DWELL", 10 | (a << 8) | (b << 12) | (v << 16) | (peaks << 24))
        causes = RF["VERIFY"]
        s.refused("JOB_SUBMIT", 0, causes)
    s.write("JOB_DWELL", DWELL_DEFAULT)
    for code_len in (0, 1024):
        s.write("JOB_CODE_LEN", 1023 | (code_len << 16))
        s.refused("JOB_SUBMIT", 0, RF["CODE_LEN"])
    s.write("JOB_CODE_LEN", CODE_LEN_CA)

    # A search with every fault at once reports every cause
    s.write("JOB_DWELL", 0)
    s.write("JOB_CODE_LEN", 1023)
    s.refused("JOB_SUBMIT", 0, RF["NC"] | RF["VERIFY"] | RF["CODE_LEN"])
    s.write("JOB_DWELL", DWELL_DEFAULT)
    s.write("JOB_CODE_LEN", CODE_LEN_CA)

    # Hand-off channel absent or not L1
    for ch in (absent, l1):
        s.write("JOB_CTRL", (1 << 8) | (1 << 4) | (ch << 16))
        s.refused("JOB_SUBMIT", 0, RF["HANDOFF"])

    # A capture, then a search that reserves channel 0
    s.write("JOB_CTRL", (1 << 8) | 1)
    s.write("JOB_SUBMIT", 0)
    s.write("JOB_CTRL", (1 << 8) | (1 << 4) | (0 << 16))
    s.write("JOB_SUBMIT", 0)
    s.state(0, pending=False, enabled=False, reserved=True, check_gen=False)
    s.stage_channel(0)
    s.command(0, COMMIT_CFG, RF["RESERVED"])
    s.command(0, COMMIT_CFG | DISABLE, RF["RESERVED"] | RF["BAD_CMD"])
    s.refused("JOB_SUBMIT", 0, RF["HANDOFF"])

    # Fill the queue, the next submission is refused
    s.write("JOB_CTRL", (1 << 8) | 1)
    for _ in range(params["JOB_DEPTH"] - 2):
        s.write("JOB_SUBMIT", 0)
    s.read("JOBQ_STATUS", params["JOB_DEPTH"] | (1 << 17), 0x2000F)
    s.refused("JOB_SUBMIT", 0, RF["QUEUE_FULL"])

    # Tap and code checks on channel 1
    ch = 1
    s.stage_channel(ch)
    for word, value in (("CH_TAP23", tap_word(12, 0)), ("CH_TAP23", tap_word(257, 0)),
                        ("CH_TAP23", tap_word(-128, 0)), ("CH_TAP23", tap_word(128, 1)),
                        ("CH_TAP45", tap_word(-12, -128)), ("CH_TAP45", tap_word(-300, -128)),
                        ("CH_TAP45", tap_word(128, -128)), ("CH_TAP01", tap_word(257, 128)),
                        ("CH_TAP6", tap_word(-257, 0))):
        s.write(f"{word}_{ch}", value)
        s.command(ch, COMMIT_CFG, RF["SPACING"])
        s.stage_channel(ch)
    for code_len in (0, 10231):
        s.write(f"CH_CODE_LEN_{ch}", 1023 | (code_len << 16))
        s.command(ch, COMMIT_CFG, RF["CODE_LEN"])
    s.stage_channel(ch)

    # Start margin and bad commands
    s.write(f"CH_START_LO_{ch}", 0)
    s.write(f"CH_START_HI_{ch}", 0)
    s.command(ch, START, RF["MARGIN"])
    s.op(f"WSC {s.addr(f'CH_START_LO_{ch}'):04x} {s.addr(f'CH_START_HI_{ch}'):04x} 4000")
    s.command(ch, START, RF["MARGIN"])
    s.command(ch, COMMIT_CFG | COMMIT_NCO, RF["BAD_CMD"])
    s.state(ch, pending=False, enabled=False)

    # Seeding refusals, none of the L1 channels has bit sync
    l5 = l1
    s.write("SEED_BIAS", 0)
    s.refused("SEED_REQ", 1 | (l5 << 8), RF["BIT_SYNC"])
    s.refused("SEED_REQ", l5 | (l5 << 8), RF["SEED_CH"], exact=False)
    s.refused("SEED_REQ", 1 | (absent << 8), RF["SEED_CH"], exact=False)
    s.refused("SEED_REQ", 1 | (1 << 8), RF["SEED_CH"], exact=False)

    # Ring configuration
    s.write("RING_ADDR_MEAS", 0x20000)
    for size in (0, 17):
        s.refused("RING_SIZE_MEAS", size, RF["RING_CFG"])
    s.write("RING_CTRL_MEAS", 1)
    s.refused("RING_ADDR_MEAS", 0x30000, RF["RING_CFG"])
    s.refused("RING_SIZE_MEAS", 4, RF["RING_CFG"])
    s.read("RING_ADDR_MEAS", 0x20000)
    s.write("RING_CTRL_MEAS", 0)
    s.clear_status()


def commits(s, params, div):
    ch = 1
    s.clear_status()
    s.stage_channel(ch)

    # A start far ahead stays pending, blocks other writes and is cancelled
    s.write(f"CH_START_LO_{ch}", 0)
    s.write(f"CH_START_HI_{ch}", 0x100)
    s.command(ch, START)
    s.state(ch, pending=True, enabled=False)
    s.read(f"CH_STATE_{ch}", 2 << 8, 0x300)
    s.command(ch, COMMIT_CFG, RF["PENDING"])
    s.command(ch, DISABLE, RF["PENDING"])
    s.command(ch, CANCEL)
    s.op("WAIT 200")
    s.state(ch, pending=False, enabled=False)
    s.read("STATUS", ST_CMT_DONE, ST_CMT_DONE)
    s.clear_status()

    # A start 2 ms ahead enables the channel at its pair
    s.op(f"WSC {s.addr(f'CH_START_LO_{ch}'):04x} {s.addr(f'CH_START_HI_{ch}'):04x} {2 * MS}")
    s.command(ch, START)
    s.state(ch, pending=True, enabled=False)
    s.op(f"WAIT {(div + 1) * 3 * MS}")
    s.state(ch, pending=False, enabled=True)
    s.read("STATUS", ST_CMT_DONE, ST_CMT_DONE)
    s.command(ch, START, RF["BAD_CMD"] | RF["MARGIN"])

    # A configuration commit then an NCO commit, each at the next code epoch
    s.write(f"CH_TAP23_{ch}", tap_word(64, 0))
    s.write(f"CH_TAP45_{ch}", tap_word(-64, -128))
    s.command(ch, COMMIT_CFG)
    s.state(ch, pending=True, enabled=True)
    s.command(ch, COMMIT_NCO, RF["PENDING"])
    s.op(f"WAIT {(div + 1) * 2 * MS}")
    s.state(ch, pending=False, enabled=True)
    s.read(f"CH_STATE_{ch}", 0 << 8, 0x300)
    s.write(f"CH_CARR_RATE_{ch}", 0x00100000)
    s.command(ch, COMMIT_NCO)
    s.op(f"WAIT {(div + 1) * 2 * MS}")
    s.state(ch, pending=False, enabled=True)
    s.read(f"CH_STATE_{ch}", 1 << 8, 0x300)
    s.read(f"CH_CARR_RATE_{ch}", 0x00100000)

    # Disable
    s.command(ch, DISABLE)
    s.op(f"WAIT {(div + 1) * 2 * MS}")
    s.state(ch, pending=False, enabled=False)
    s.read(f"CH_STATE_{ch}", 3 << 8, 0x300)

    # Same-cycle read and write of one register. After a write the read goes
    # first and sees the old value, after a read the write goes first.
    s.write("JOB_TAG", 0x1111)
    s.op(f"RWX {s.addr('JOB_TAG'):04x} 00002222 00001111 0000ffff")
    s.read("JOB_TAG", 0x2222)
    s.op(f"RWX {s.addr('JOB_TAG'):04x} 00003333 00003333 0000ffff")
    s.read("JOB_TAG", 0x3333)


def rings(s, params, div):
    s.clear_status()
    base = 0x40000
    s.write("RING_ADDR_ACQ", base)
    s.write("RING_SIZE_ACQ", 2)
    s.write("RING_CTRL_ACQ", 1)
    s.op(f"RING ACQ {base:08x} 100")
    s.op("MEM 40 50 30")
    s.op("ERR 1 2")

    # A capture, then short searches on its snapshot, one record each
    code = acq.ca_code_cfg(3)
    s.write("JOB_CODE_POLY", code["poly_a"] | (code["poly_b"] << 16))
    s.write("JOB_CODE_INIT", code["init_a"] | (code["init_b"] << 16))
    s.write("JOB_CODE_LEN", CODE_LEN_CA)
    s.write("JOB_CODE_CTRL", code["stages_a"] | (code["stages_b"] << 4))
    s.write("JOB_BINS", params["NUM_LANES"] << 16)
    s.write("JOB_DWELL", 1 | (1 << 8) | (1 << 12) | (1 << 16) | (1 << 24))

    def job(tag):
        s.write("JOB_TAG", tag)
        s.write("JOB_SUBMIT", 0)

    s.write("JOB_CTRL", (1 << 8) | 1)
    job(1)
    s.write("JOB_CTRL", 1 << 8)
    s.op(f"WAITRECS ACQ 1 {(div + 1) * 22 * MS}")
    s.op("WAIT 500")
    s.read("RING_WP_ACQ", 1, 0xFFFF)

    # The second burst answers SLVERR and stops the ring
    job(2)
    s.op("WAITRECS ACQ 2 200000")
    s.op("WAIT 500")
    s.read("RING_WP_ACQ", 1, 0xFFFF)
    s.read("RING_STATUS_ACQ", 1, 1)
    s.read("RING_ERRORS_ACQ", 1)
    s.read("STATUS", ST_ACQ_RING_ERR, ST_ACQ_RING_ERR)

    # A record for the stopped ring is dropped and its job still ends
    job(3)
    s.op("WAIT 20000")
    s.read("RING_DROPS_ACQ", 1)
    s.read("JOBQ_STATUS", 0, 0xF)
    s.op("RECS ACQ 2")
    s.read("STATUS", ST_RING_DROP, ST_RING_DROP)

    # Re-arm continues at the write pointer
    s.write("RING_CTRL_ACQ", 3)
    s.op("WAIT 200")
    s.read("RING_STATUS_ACQ", 0, 1)
    s.read("RING_DROPS_ACQ", 0)
    s.read("RING_ERRORS_ACQ", 0)
    job(4)
    s.op("WAITRECS ACQ 3 200000")
    s.op("WAIT 500")
    s.read("RING_WP_ACQ", 2, 0xFFFF)

    # Three records fill a ring of four slots, the fourth waits for the host
    job(5)
    s.op("WAITRECS ACQ 4 200000")
    s.op("WAIT 500")
    s.read("RING_WP_ACQ", 3, 0xFFFF)
    job(6)
    s.op("WAIT 20000")
    s.op("RECS ACQ 4")
    s.read("RING_STATUS_ACQ", 2, 2)
    s.read("JOBQ_STATUS", 1, 0xF)
    s.write("RING_RP_ACQ", 2)
    s.op("WAITRECS ACQ 5 200000")
    s.op("WAIT 500")
    s.read("RING_WP_ACQ", 0, 0xFFFF)
    s.read("JOBQ_STATUS", 0, 0xF)
    s.op("MEM 100 100 0")


def vms(s, params, div):
    """Verification tests longer than the snapshot are refused, 20 ms is accepted."""
    s.clear_status()
    code = acq.ca_code_cfg(3)
    s.write("JOB_CODE_POLY", code["poly_a"] | (code["poly_b"] << 16))
    s.write("JOB_CODE_INIT", code["init_a"] | (code["init_b"] << 16))
    s.write("JOB_CODE_LEN", CODE_LEN_CA)
    s.write("JOB_CODE_CTRL", code["stages_a"] | (code["stages_b"] << 4))
    s.write("JOB_CTRL", 1 << 8)

    def dwell(nc, a, b, v, peaks=2):
        s.write("JOB_DWELL", nc | (a << 8) | (b << 12) | (v << 16) | (peaks << 24))

    for v in (21, 24, 31):
        dwell(1, 1, 1, v)
        s.refused("JOB_SUBMIT", 0, RF["VMS"])
    dwell(10, 3, 2, 21)
    s.refused("JOB_SUBMIT", 0, RF["VMS"])
    dwell(1, 0, 1, 21)
    s.refused("JOB_SUBMIT", 0, RF["VMS"] | RF["VERIFY"])
    dwell(65, 1, 1, 25)
    s.refused("JOB_SUBMIT", 0, RF["VMS"] | RF["NC"])
    dwell(1, 1, 1, 0)
    s.refused("JOB_SUBMIT", 0, RF["VERIFY"])
    s.read("JOBQ_STATUS", 0, 0xF)

    # The longest test the snapshot holds is accepted and queued
    dwell(1, 1, 1, 20)
    s.write("JOB_SUBMIT", 0)
    s.read("REFUSE", 0)
    s.read("STATUS", 0, ST_REFUSED)
    s.read("JOBQ_STATUS", 1, 0xF)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("kind", choices=("refusals", "commits", "rings", "vms"))
    parser.add_argument("--seed", type=int, default=41)
    parser.add_argument("--div", type=int, default=3)
    args = parser.parse_args()
    params = dict(NUM_LANES=8, NUM_L1_CH=2, NUM_L5_CH=1, EN_L5=1, EN_MPMON=1, CODE_CHIPS=1023, JOB_DEPTH=8)
    sig.write_noise_file("samples.txt", 8192, args.seed)
    s = Script(params)
    s.op("WAIT 2000")
    {"refusals": refusals, "commits": commits, "rings": rings, "vms": vms}[args.kind](s, params, args.div)
    pathlib.Path("host.txt").write_text("\n".join(s.ops) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
