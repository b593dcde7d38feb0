#!/usr/bin/env python3
"""Snapshot, code, passes and expected stream for the gnl_acq testbench."""

import argparse
import sys

import numpy as np

import acq_model

SNAP_DEPTH = 1280
SNAP_BYTES = 32


def m_sequence(n, taps, length):
    reg = [1] * n
    out = []
    for _ in range(length):
        out.append(reg[-1])
        f = 0
        for t in taps:
            f ^= reg[t - 1]
        reg = [f] + reg[:-1]
    return out


def make_snapshot(rng, code, delay, freq_cycles, amplitude, blank_rate):
    """Code at a half-chip delay plus noise, quantized to odd levels."""
    ms_samples = 2 * len(code)
    total = SNAP_DEPTH * SNAP_BYTES
    n = np.arange(total)
    chip = np.asarray(code)[((n % ms_samples + delay) % ms_samples) // 2]
    signal = amplitude * (1 - 2 * chip) * np.exp(2j * np.pi * freq_cycles * n)
    noise = rng.normal(size=total) + 1j * rng.normal(size=total)
    x = signal + noise
    level_i = np.clip(2 * np.floor(x.real / 0.6) + 1, -7, 7).astype(np.int64)
    level_q = np.clip(2 * np.floor(x.imag / 0.6) + 1, -7, 7).astype(np.int64)
    blank = (rng.random(total) < blank_rate).astype(np.int64)
    return acq_model.make_byte(level_i, level_q, blank)


def rate_of(freq_cycles):
    return int(round(freq_cycles * (1 << 32))) % (1 << 32)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--chips", type=int, default=1023)
    parser.add_argument("--case", choices=["basic", "wide", "parity", "short", "segments", "reset", "wrap"],
                        required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    chips = args.chips
    ms_samples = 2 * chips
    if chips == 1023:
        g1 = m_sequence(10, [3, 10], 1023)
        g2 = m_sequence(10, [2, 3, 6, 8, 9, 10], 1023)
        code = [g1[k] ^ g2[(k - 5) % 1023] for k in range(1023)]
    else:
        code = list(rng.integers(0, 2, chips))

    # Signal peak at bin 2045, next to bin 0 across the millisecond boundary
    delay = ms_samples - 1
    freq = 1250.0 / 2.046e6
    snapshot = make_snapshot(rng, code, delay, freq, 1.0, 0.02)
    rate = rate_of(freq)
    original_snapshot = snapshot.copy()

    # Passes: start_bin, nc_ms, snap_ms, rate, last_pass, wait_before, parity_fault, and optionally
    # resume, more_segments, cut by the reset, offered in the first cycle after it, and the pass
    # number in its job (the line number when left out)
    cut_after = -1
    if args.case == "basic":
        passes = [(2040, 2, 3, rate, 0, 0, 0), (2040, 1, 0, rate, 1, 0, 0, 0, 0, 0, 0, 255),
                  (0, 3, 17, rate_of(-3e-3), 0, 0, 0), (1000, 1, 5, rate_of(0.1234), 0, 0, 0)]
    elif args.case == "wide":
        passes = [(1920, 2, 0, rate, 1, 0, 0, 0, 0, 0, 0, 15), (1990, 2, 4, rate, 0, 0, 0),
                  (0, 1, 10, rate_of(0.01), 0, 0, 0)]
    elif args.case == "segments":
        # a pass in three segments, then a masked last pass in two
        passes = [(2040, 3, 0, rate, 0, 0, 0, 0, 1), (2040, 2, 5, rate, 0, 0, 0, 1, 1),
                  (2040, 1, 19, rate, 0, 0, 0, 1, 0), (2040, 2, 9, rate, 1, 0, 0, 0, 1, 0, 0, 255),
                  (2040, 1, 14, rate, 1, 0, 0, 1, 0, 0, 0, 255), (1000, 1, 3, rate, 0, 0, 0)]
    elif args.case == "reset":
        # The reset lands in the stream of the second millisecond of a three-ms
        # pass, while the third is in the lanes
        cut_after = 16 * args.lanes + 50
        passes = [(2040, 2, 3, rate, 0, 0, 0), (1000, 3, 5, rate_of(0.02), 0, 0, 0, 0, 0, 1, 0),
                  (2040, 2, 0, rate, 1, 0, 0, 0, 0, 0, 1, 255), (1000, 1, 7, rate, 0, 0, 0)]
    elif args.case == "wrap" and args.lanes == 128:
        # Last passes that cross bin 2045: a job from bin 2000 over 100 bins, whose lanes 46 to 127
        # hold bins 0 to 81, and the last pass of a full search from bin 2000, whose lanes 126 and
        # 127 repeat bins 2000 and 2001
        passes = [(2000, 1, 0, rate, 1, 0, 0, 0, 0, 0, 0, 0), (1874, 1, 3, rate, 1, 0, 0, 0, 0, 0, 0, 15)]
    elif args.case == "wrap":
        # Last passes that cross bin 2045: a job from bin 2040 over 8 bins, one from bin 2036 over
        # 16, and full searches from bins 1000 and 0, whose lanes 6 and 7 repeat pass 0's first bins
        passes = [(2040, 1, 2, rate, 1, 0, 0, 0, 0, 0, 0, 0), (2036, 1, 12, rate, 0, 0, 0, 0, 0, 0, 0, 0),
                  (2044, 2, 4, rate, 1, 0, 0, 0, 0, 0, 0, 1), (994, 1, 8, rate, 1, 0, 0, 0, 0, 0, 0, 255),
                  (2040, 1, 10, rate, 1, 0, 0, 0, 0, 0, 0, 255)]
    elif args.case == "parity":
        passes = [(2040, 1, 2, rate, 0, 0, 0), (8, 2, 6, rate, 0, 1, 1),
                  (2040, 2, 9, rate, 0, 1, 0)]
    else:
        passes = []
        for k, start in enumerate(range(0, ms_samples, args.lanes)):
            last = int(start + args.lanes >= ms_samples)
            passes.append((start, 2, int(rng.integers(0, 25)), rate_of(rng.uniform(-0.5, 0.5)),
                           last, 0, 0))

    beats = []
    fault_index = -1
    reset_beat = -1
    post_addr, post_word = 0, 0
    passes = [p + (0, 0, 0, 0, line)[len(p) - 7:] for line, p in enumerate(passes)]
    for start, nc_ms, snap_ms, pass_rate, last, _, fault, resume, more, cut, post, number in passes:
        if fault:
            fault_index = snap_ms * ms_samples + 100
            snapshot[fault_index] ^= 0x80
            continue
        if post:
            # Word 10 is rewritten in the first cycle after the reset, before
            # this pass reads it
            post_addr = 10
            chunk = slice(post_addr * SNAP_BYTES, (post_addr + 1) * SNAP_BYTES)
            snapshot[chunk] = acq_model.make_byte(rng.choice([-7, -3, 1, 5], SNAP_BYTES),
                                                  rng.choice([-5, -1, 3, 7], SNAP_BYTES),
                                                  np.zeros(SNAP_BYTES, dtype=np.int64))
            post_word = int("".join(f"{int(b):02x}" for b in reversed(snapshot[chunk])), 16)
        stream = acq_model.pass_stream(snapshot, code, args.lanes, start, nc_ms, snap_ms,
                                       pass_rate, last, number, resume, more)
        if cut:
            stream = stream[:cut_after]
            reset_beat = len(beats) + cut_after
        beats += stream

    # The model must put the strongest lane of the first basic pass at bin 2045
    if args.case in ("basic", "wide"):
        start = passes[0][0] if args.case == "basic" else passes[1][0]
        nc_ms, snap_ms = passes[0][1:3] if args.case == "basic" else passes[1][1:3]
        out_i, out_q = acq_model.pass_partials(snapshot, code, args.lanes, start, nc_ms,
                                               snap_ms, rate)
        power = out_i.sum(axis=2) ** 2 + out_q.sum(axis=2) ** 2
        best = (start + int(np.argmax(power[0]))) % ms_samples
        print(f"model peak at bin {best}")
        if best != 2045:
            print("model peak is not at bin 2045")
            return 1

    # The snapshot as first loaded, before the write after the reset
    if post_addr:
        snapshot = original_snapshot
    with open("snap.hex", "w") as f:
        for word in range(SNAP_DEPTH):
            chunk = snapshot[word * SNAP_BYTES:(word + 1) * SNAP_BYTES]
            f.write("".join(f"{int(b):02x}" for b in reversed(chunk)) + "\n")
    with open("code.hex", "w") as f:
        f.writelines(f"{c}\n" for c in code)
    with open("passes.txt", "w") as f:
        f.write(f"{len(passes)}\n")
        for start, nc_ms, snap_ms, pass_rate, last, wait, fault, resume, more, cut, post, number in passes:
            f.write(f"{start} {nc_ms} {snap_ms} {pass_rate:08x} {last} {wait} {fault} {resume} {more} "
                    f"{cut} {post} {number}\n")

    def part(value):
        return value & 0x3FF

    with open("expect.txt", "w") as f:
        f.write(f"{len(beats)} {int(fault_index >= 0)} {reset_beat} {post_addr} {post_word:064x}\n")
        for lane, first, last, mask, points in beats:
            words = " ".join(f"{(part(i) << 10) | part(q):05x}" for i, q in points)
            f.write(f"{lane} {first} {last} {mask} {words}\n")
    print(f"{len(passes)} passes, {len(beats)} beats")
    return 0


if __name__ == "__main__":
    sys.exit(main())
