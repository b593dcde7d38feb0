#!/usr/bin/env python3
"""Vectors and expected chips for the gnl_code testbench."""

import argparse
import random
import sys

CHIP_W = 14
NUM_CH = 8
CODE_CHIPS = 1023

# GPS C/A G2 tap pairs and delays per PRN, and the first ten chips in octal
CA_TAPS = [(2, 6), (3, 7), (4, 8), (5, 9), (1, 9), (2, 10), (1, 8), (2, 9), (3, 10), (2, 3),
           (3, 4), (5, 6), (6, 7), (7, 8), (8, 9), (9, 10), (1, 4), (2, 5), (3, 6), (4, 7),
           (5, 8), (6, 9), (1, 3), (4, 6), (5, 7), (6, 8), (7, 9), (8, 10), (1, 6), (2, 7),
           (3, 8), (4, 9)]
CA_DELAY = [5, 6, 7, 8, 17, 18, 139, 140, 141, 251, 252, 254, 255, 256, 257, 258, 469, 470,
            471, 472, 473, 474, 509, 512, 513, 514, 515, 516, 859, 860, 861, 862]
CA_OCTAL = [0o1440, 0o1620, 0o1710, 0o1744, 0o1133, 0o1455, 0o1131, 0o1454, 0o1626, 0o1504,
            0o1642, 0o1750, 0o1764, 0o1772, 0o1775, 0o1776, 0o1156, 0o1467, 0o1633, 0o1715,
            0o1746, 0o1763, 0o1063, 0o1706, 0o1743, 0o1761, 0o1770, 0o1774, 0o1127, 0o1453,
            0o1625, 0o1712]

# Example XB advances used to build L5 tables
L5_XB_ADVANCE = [266, 365]

# Core reset in the middle of the load that starts at cycle 3,000
LOAD_AT = 3000
RESET_AT = 3300
RESET_CYCLES = 2


def taps_to_poly(taps):
    return sum(1 << (t - 1) for t in taps)


G1_POLY = taps_to_poly([3, 10])
G2_POLY = taps_to_poly([2, 3, 6, 8, 9, 10])
XA_POLY = taps_to_poly([9, 10, 12, 13])
XB_POLY = taps_to_poly([1, 3, 4, 6, 7, 8, 12, 13])


# Direct generators written from the signal definitions, stage lists indexed 1..n
def direct_ca(prn):
    g1 = [None] + [1] * 10
    g2 = [None] + [1] * 10
    s1, s2 = CA_TAPS[prn - 1]
    out = []
    for _ in range(1023):
        out.append(g1[10] ^ g2[s1] ^ g2[s2])
        f1 = g1[3] ^ g1[10]
        f2 = g2[2] ^ g2[3] ^ g2[6] ^ g2[8] ^ g2[9] ^ g2[10]
        g1 = [None, f1] + g1[1:10]
        g2 = [None, f2] + g2[1:10]
    return out


def mseq(taps, n, length):
    reg = [None] + [1] * n
    out = []
    for _ in range(length):
        out.append(reg[n])
        f = 0
        for t in taps:
            f ^= reg[t]
        reg = [None, f] + reg[1:n]
    return out


def direct_l5(advance):
    xa = mseq([9, 10, 12, 13], 13, 8190)
    xb = mseq([1, 3, 4, 6, 7, 8, 12, 13], 13, 8191)
    return [xa[t % 8190] ^ xb[(t + advance) % 8191] for t in range(10230)]


# Firmware tables: initial state from a delayed output sequence
def init_from_sequence(seq, n, shift):
    state = 0
    for k in range(1, n + 1):
        state |= seq[(n - k + shift) % len(seq)] << (k - 1)
    return state


def ca_cfg(prn):
    g2 = mseq([2, 3, 6, 8, 9, 10], 10, 1023)
    return dict(poly_a=G1_POLY, poly_b=G2_POLY, init_a=0x3FF,
                init_b=init_from_sequence(g2, 10, -CA_DELAY[prn - 1]),
                stages_a=10, stages_b=10, len_a=1023, code_len=1023,
                out_inv=0, use_mem=0, mem_base=0)


def l5_cfg(advance):
    xb = mseq([1, 3, 4, 6, 7, 8, 12, 13], 13, 8191)
    return dict(poly_a=XA_POLY, poly_b=XB_POLY, init_a=0x1FFF,
                init_b=init_from_sequence(xb, 13, advance),
                stages_a=13, stages_b=13, len_a=8190, code_len=10230,
                out_inv=0, use_mem=0, mem_base=0)


def mem_cfg(base, length, inv=0):
    return dict(poly_a=0, poly_b=0, init_a=0, init_b=0, stages_a=0, stages_b=0,
                len_a=0, code_len=length, out_inv=inv, use_mem=1, mem_base=base)


FIELDS = [("poly_a", 14), ("poly_b", 14), ("init_a", 14), ("init_b", 14), ("stages_a", 4),
          ("stages_b", 4), ("len_a", 14), ("code_len", 14), ("out_inv", 1), ("use_mem", 1),
          ("mem_base", 12)]


def pack_cfg(cfg):
    value = 0
    for name, width in FIELDS:
        assert 0 <= cfg[name] < (1 << width), name
        value = (value << width) | cfg[name]
    return value


# Model of the code convention in the specification
def model_sequence(cfg, memory):
    length = cfg["code_len"]
    if cfg["use_mem"]:
        seq = []
        for k in range(length):
            word = memory.get(cfg["mem_base"] + k // 32, 0)
            seq.append((word >> (k % 32)) & 1)
    else:
        a, b, count_a = cfg["init_a"], cfg["init_b"], 0
        na, nb = cfg["stages_a"], cfg["stages_b"]
        seq = []
        for _ in range(length):
            out_a = (a >> (na - 1)) & 1 if na else 0
            out_b = (b >> (nb - 1)) & 1 if nb else 0
            seq.append(out_a ^ out_b)
            fa = bin(a & cfg["poly_a"]).count("1") & 1
            fb = bin(b & cfg["poly_b"]).count("1") & 1
            b = ((b << 1) | fb) & ((1 << CHIP_W) - 1)
            if count_a == cfg["len_a"] - 1:
                a, count_a = cfg["init_a"], 0
            else:
                a = ((a << 1) | fa) & ((1 << CHIP_W) - 1)
                count_a += 1
    return [c ^ cfg["out_inv"] for c in seq]


def check_tables():
    errors = 0
    for prn in range(1, 33):
        direct = direct_ca(prn)
        first = int("".join(str(c) for c in direct[:10]), 2)
        if first != CA_OCTAL[prn - 1]:
            print(f"PRN {prn}: direct generator gives {first:o}, expected {CA_OCTAL[prn-1]:o}")
            errors += 1
        table = model_sequence(ca_cfg(prn), {})
        if table != direct:
            print(f"PRN {prn}: table code differs from the direct generator")
            errors += 1
    for advance in L5_XB_ADVANCE:
        if model_sequence(l5_cfg(advance), {}) != direct_l5(advance):
            print(f"L5 XB advance {advance}: table code differs from the direct generator")
            errors += 1
    return errors


def e1_full_load(rng, cycles):
    """Every L1 channel of the shipped build on its own 4,092-chip stored code, the 32 codes filling
    the whole memory, beside 24 L5 channels at the full tracking load pattern."""
    num_l1, num_l5 = 48, 24
    memory = {word: rng.getrandbits(32) for word in range(4096)}
    cfgs = [mem_cfg(128 * (ch % 32), 4092) for ch in range(num_l1)]
    cfgs += [l5_cfg(L5_XB_ADVANCE[ch % 2]) for ch in range(num_l5)]
    cfgs.append(ca_cfg(1))
    seqs = [model_sequence(cfg, memory) for cfg in cfgs]

    with open("cfg.hex", "w") as f:
        for cfg in cfgs:
            f.write(f"{pack_cfg(cfg):027x}\n")
    with open("cmem.hex", "w") as f:
        for word, data in sorted(memory.items()):
            f.write(f"{word:03x} {data:08x}\n")

    # An L1 pass of 48 services every 240 cycles and an L5 pass of 24 every 48, one service a cycle.
    # E1 channels advance by one or two chips so that every code wraps within the run.
    position = [0] * (num_l1 + num_l5)
    wraps = [0] * num_l1
    queue = []
    lines = []
    for cycle in range(cycles):
        if cycle % 240 == 0:
            queue.extend(range(num_l1))
        if cycle % 48 == 0:
            queue.extend(range(num_l1, num_l1 + num_l5))
        req, expect = (0, 0, 0, 0), (0, 0)
        if queue:
            ch = queue.pop(0)
            seq = seqs[ch]
            restart = int(cycle < 240 if ch < num_l1 else cycle < 48)
            advance = rng.choice([1, 2, 2, 2]) if ch < num_l1 else rng.choice([0, 1, 1, 2])
            p = 0 if restart else position[ch]
            if p + advance >= len(seq) and ch < num_l1:
                wraps[ch] += 1
            position[ch] = (p + advance) % len(seq)
            req = (1, ch, advance, restart)
            expect = (1, seq[p] | (seq[(p + 1) % len(seq)] << 1))
        load = (1, len(cfgs) - 1) if cycle == LOAD_AT else (0, 0)
        lines.append(f"{req[0]} {req[1]:x} {req[2]} {req[3]} 0 0 0 0 000 00000000 {load[0]} {load[1]:x} "
                     f"{expect[0]} {expect[1]} 0\n")
    if min(wraps) == 0:
        print(f"{wraps.count(0)} E1 channels never wrapped at chip 4,091")
        return 1
    with open("traffic.txt", "w") as f:
        f.writelines(lines)
    with open("loads.txt", "w") as f:
        seq = seqs[-1]
        f.write(f"1\n{len(cfgs) - 1:x} " + "".join(str(c) for c in seq[:CODE_CHIPS]) + "\n")
    print(f"wrote {len(lines)} traffic cycles for {num_l1} E1 and {num_l5} L5 channels, every E1 code wrapped "
          f"{min(wraps)} to {max(wraps)} times")
    return 0


def e1_switch(rng, cycles):
    """E1 channels restarted mid-code and moved between codes: a code place rewritten by the host while
    its neighbour runs, then a channel switched onto it with the configuration write in the cycle of
    its restart, an E1 channel switched to C/A and a C/A channel to E1."""
    num_ch = 8
    memory = {word: rng.getrandbits(32) for word in range(4096)}
    fresh = {word: rng.getrandbits(32) for word in range(3968, 4096)}
    final = dict(memory)
    final.update(fresh)
    cfgs = [mem_cfg(0, 4092), mem_cfg(128, 4092), mem_cfg(256, 4092), mem_cfg(384, 4092), ca_cfg(1),
            l5_cfg(266), mem_cfg(3840, 4092), ca_cfg(7), mem_cfg(3968, 4092), ca_cfg(19), mem_cfg(512, 4092),
            ca_cfg(32)]
    seqs = [model_sequence(cfg, final) for cfg in cfgs]
    with open("cfg.hex", "w") as f:
        for cfg in cfgs:
            f.write(f"{pack_cfg(cfg):027x}\n")
    with open("cmem.hex", "w") as f:
        for word, data in sorted(memory.items()):
            f.write(f"{word:03x} {data:08x}\n")

    # Host writes of the fresh code every eighth cycle, then the switches
    writes = {2000 + 8 * k: (3968 + k, fresh[3968 + k]) for k in range(128)}
    switch_at = {4000: (2, 8, 0), 6000: (3, 9, 2), 8000: (7, 10, 0)}
    blocked = {}
    cfg_of = list(range(num_ch))
    position = [0] * num_ch
    last = [-10] * num_ch
    wraps = [0] * num_ch
    restarts = [0] * num_ch
    lines = []
    pending = []
    for cycle in range(cycles):
        ccfg = (0, 0, 0)
        req, expect = (0, 0, 0, 0), (0, 0)
        if cycle in switch_at:
            ch, index, delay = switch_at[cycle]
            ccfg = (1, ch, index)
            cfg_of[ch] = index
            pending.append((cycle + delay, ch))
            blocked[ch] = True
        due = [ch for at, ch in pending if at <= cycle and cycle - last[ch] > 3]
        if due:
            ch = due[0]
            pending = [(at, c) for at, c in pending if c != ch]
            blocked.pop(ch)
            restart = 1
        else:
            ready = [ch for ch in range(num_ch) if cycle - last[ch] > 3 and ch not in blocked]
            ch = rng.choice(ready) if ready else None
            restart = int(ch is not None and (last[ch] < 0 or rng.random() < 0.0002))
        if ch is not None:
            seq = seqs[cfg_of[ch]]
            advance = rng.choice([0, 1, 2, 2])
            p = 0 if restart else position[ch]
            restarts[ch] += restart
            if p + advance >= len(seq):
                wraps[ch] += 1
            position[ch] = (p + advance) % len(seq)
            last[ch] = cycle
            req = (1, ch, advance, restart)
            expect = (1, seq[p] | (seq[(p + 1) % len(seq)] << 1))
        write = (1,) + writes[cycle] if cycle in writes else (0, 0, 0)
        load = (1, len(cfgs) - 1) if cycle == LOAD_AT else (0, 0)
        lines.append(f"{req[0]} {req[1]:x} {req[2]} {req[3]} {ccfg[0]} {ccfg[1]:x} {ccfg[2]:x} {write[0]} "
                     f"{write[1]:03x} {write[2]:08x} {load[0]} {load[1]:x} {expect[0]} {expect[1]} 0\n")
    e1 = [ch for ch in range(num_ch) if cfgs[cfg_of[ch]]["code_len"] == 4092]
    print(f"restarts per channel {restarts}, wraps {wraps}")
    if min(wraps[ch] for ch in e1) == 0:
        print("an E1 channel never wrapped at chip 4,091")
        return 1
    with open("traffic.txt", "w") as f:
        f.writelines(lines)
    with open("loads.txt", "w") as f:
        f.write(f"1\n{len(cfgs) - 1:x} " + "".join(str(c) for c in seqs[-1][:CODE_CHIPS]) + "\n")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cycles", type=int, default=100000)
    parser.add_argument("--reset", action="store_true", help="core reset in the middle of a load")
    parser.add_argument("--e1", action="store_true", help="48 E1 channels at the full tracking load")
    parser.add_argument("--e1-switch", action="store_true", help="E1 restarts and code switches")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    if args.e1:
        return e1_full_load(rng, args.cycles)
    if args.e1_switch:
        return e1_switch(rng, args.cycles)

    errors = check_tables()
    if errors:
        print(f"{errors} table errors")
        return 1
    print("C/A PRN 1..32 and L5 tables agree with the direct generators")

    # Code memory: a 1,023-chip code at an odd base and a 10,230-chip code
    memory = {}
    for word in range(5, 5 + 32):
        memory[word] = rng.getrandbits(32)
    for word in range(40, 40 + 320):
        memory[word] = rng.getrandbits(32)
    late_memory = {word: rng.getrandbits(32) for word in range(2001, 2001 + 32)}
    # Word 3000 is written only in the first cycle after the reset
    for word in range(3001, 3000 + 32):
        memory[word] = rng.getrandbits(32)
    after_reset_word = (3000, rng.getrandbits(32))
    reset_at = RESET_AT if args.reset else -1
    if not args.reset:
        memory[after_reset_word[0]] = after_reset_word[1]

    cfgs = [ca_cfg(1), ca_cfg(7), ca_cfg(19), ca_cfg(32), l5_cfg(266), l5_cfg(365),
            mem_cfg(5, 1023), mem_cfg(40, 10230), ca_cfg(24), mem_cfg(2001, 1023, inv=1),
            mem_cfg(6, 40), mem_cfg(3000, 1023)]
    with open("cfg.hex", "w") as f:
        for cfg in cfgs:
            f.write(f"{pack_cfg(cfg):027x}\n")

    with open("cmem.hex", "w") as f:
        for word, data in sorted(memory.items()):
            f.write(f"{word:03x} {data:08x}\n")

    all_memory = dict(memory)
    all_memory.update(late_memory)
    all_memory[after_reset_word[0]] = after_reset_word[1]
    seqs = [model_sequence(cfg, all_memory) for cfg in cfgs]

    # Chip traffic with configuration writes, host writes and one load
    chan_cfg = list(range(NUM_CH))
    position = [0] * NUM_CH
    started = [False] * NUM_CH
    last_req = [-100] * NUM_CH
    wraps = [0] * len(cfgs)
    late_items = sorted(late_memory.items())
    lines = []
    rewritten = set(range(NUM_CH))
    for cycle in range(args.cycles):
        if 0 <= reset_at <= cycle < reset_at + RESET_CYCLES:
            # Requests in flight are lost, the started flags clear and the
            # configurations must be written again
            lines.append("0 0 0 0 0 0 0 0 000 00000000 0 0 0 0 1\n")
            started = [False] * NUM_CH
            rewritten = set()
            continue
        first_after_reset = reset_at >= 0 and cycle == reset_at + RESET_CYCLES
        req = (0, 0, 0, 0)
        expect = (0, 0)
        ccfg = (0, 0, 0)
        free = [ch for ch in range(NUM_CH) if cycle - last_req[ch] >= 4]
        if len(rewritten) < NUM_CH:
            waiting = [ch for ch in range(NUM_CH) if ch not in rewritten]
            ch = next((c for c in waiting if c in free), waiting[0])
            if ch in (0, 1, 2, 3, 6):
                chan_cfg[ch] = rng.choice([0, 1, 8, 10])
            ccfg = (1, ch, chan_cfg[ch])
            rewritten.add(ch)
        free = [ch for ch in free if ch in rewritten]
        if first_after_reset:
            # A request in the first cycle out of reset, without restart, on the
            # channel configured in the same cycle
            free = [ccfg[1]]
        if free and (first_after_reset or rng.random() < 0.85):
            ch = rng.choice(free)
            advance = rng.choice([0, 1, 2, 2, 2, 2])
            restart = int(ch not in (4, 5, 7) and rng.random() < 0.002) if started[ch] else int(ch != 3)
            if first_after_reset:
                restart = 0
            if ccfg[0] == 0 and ch in (0, 1, 2, 3, 6) and rng.random() < 0.002:
                new = rng.choice([0, 1, 8, 10])
                ccfg = (1, ch, new)
                chan_cfg[ch] = new
                restart = 1
            seq = seqs[chan_cfg[ch]]
            if restart or not started[ch]:
                position[ch] = 0
            p = position[ch]
            chips = seq[p] | (seq[(p + 1) % len(seq)] << 1)
            if p + advance >= len(seq):
                wraps[chan_cfg[ch]] += 1
            position[ch] = (p + advance) % len(seq)
            started[ch] = True
            last_req[ch] = cycle
            req = (1, ch, advance, restart)
            expect = (1, chips)
        cmem = (0, 0, 0)
        if 1000 <= cycle < 1000 + 2 * len(late_items) and cycle % 2 == 0:
            word, data = late_items[(cycle - 1000) // 2]
            cmem = (1, word, data)
        if first_after_reset:
            cmem = (1, *after_reset_word)
        # The load cut by the reset is asked for again in the first cycle after it
        load = (1, 9) if cycle == LOAD_AT or first_after_reset else (0, 0)
        lines.append(f"{req[0]} {req[1]:x} {req[2]} {req[3]} {ccfg[0]} {ccfg[1]:x} {ccfg[2]:x} "
                     f"{cmem[0]} {cmem[1]:03x} {cmem[2]:08x} {load[0]} {load[1]:x} "
                     f"{expect[0]} {expect[1]} 0\n")
    # Every long code must wrap at least once, through the early A reset
    for index in (4, 5, 7):
        if wraps[index] == 0:
            print(f"configuration {index} never wrapped in the traffic")
            return 1
    with open("traffic.txt", "w") as f:
        f.writelines(lines)

    # Quiet loads after the traffic
    loads = [9, 0, 4, 6, 7, 10, 2, 11]
    with open("loads.txt", "w") as f:
        f.write(f"{len(loads)}\n")
        for index in loads:
            seq = seqs[index]
            chips = [seq[k % len(seq)] for k in range(CODE_CHIPS)]
            f.write(f"{index:x} " + "".join(str(c) for c in chips) + "\n")
    print(f"wrote {len(lines)} traffic cycles and {len(loads)} loads")
    return 0


if __name__ == "__main__":
    sys.exit(main())
