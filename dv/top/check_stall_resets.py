#!/usr/bin/env python3
"""Check a stalled-clock reset run: the popped samples against the ADC log, then the
final acquisition and tracking bit for bit against the model."""

import json
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
import gnl_acq_model as acq  # noqa: E402
import gnl_model as model  # noqa: E402
import gnl_path as path  # noqa: E402
import gnl_track as track  # noqa: E402
from check_acq import decode_result, expected_record  # noqa: E402
from check_track import (DUMP_FIELDS, UPDATE_FIELDS, compare_list, compare_pairs, corr_records,  # noqa: E402
                         read_records, read_trace)

SHOWN = 6

# Clock periods of the testbench, to estimate SC between two traced pops
CORE_PS = 2036
SAMPLE_SKEW_PS = 7

# A capture started this few core cycles before the first pop after a reset
# may start after the restart pulse, which the trace does not show
RESUME_SLACK = 16

# Captures hit within this many samples of their aligned start are not
# counted as waiting or writing
ALIGN_MARGIN = 200

# The interface bound on the samples taken after the release of a sample
# reset, before the first one that reaches the core, plus one for the ADC
# model, which logs a sample one edge before it drives it
LOSS_AFTER_RELEASE = 20 + 1
MATCH_RUN = 8
ZERO_WORDS = 2
SEARCH_FIELDS = ("crossings", "saturated", "tests_run", "tests_passed", "peaks_verified", "floor", "threshold")
STATUS_CODES = {"ACQUIRED": 0x00, "VERIFIED": 0x01, "NOT_FOUND": 0x02, "CAPTURED": 0x03, "ABORT_RESTART": 0x10}

# Samples the port takes after the assertion before the synchronized reset
# reaches the capture flops (the ADC model drives a line one edge after it reads it)
ASSERT_SLACK = 4


def read_table(name, columns):
    text = pathlib.Path(name).read_text().split()
    return np.array(text, dtype=np.int64).reshape(-1, columns)


def read_pops(name):
    """Epochs between core resets, each a list of pops and the sample resets seen before each pop."""
    epochs = [dict(pops=[], resets={}, core_index=None)]
    pending = []
    for line in pathlib.Path(name).read_text().splitlines():
        word = line.split()
        if word[0] == "P":
            epoch = epochs[-1]
            if pending:
                epoch["resets"][len(epoch["pops"])] = pending
                pending = []
            epoch["pops"].append([int(w) for w in word[1:]])
        elif word[0] == "C":
            if pending:
                epochs[-1]["resets"][len(epochs[-1]["pops"])] = pending
            epochs.append(dict(pops=[], resets={}, core_index=int(word[1])))
            pending = []
        else:
            pending.append((word[0], int(word[1])))
    return epochs


def raw_codes(fe, shift):
    """ADC codes from DC-removed samples, running the estimate forward from zero.
    Sample n has the estimate after sample n-2 taken off."""
    codes = np.zeros_like(fe)
    bad = []
    for column in range(fe.shape[1]):
        acc = 0
        lagged = 0
        for n, y in enumerate(fe[:, column].tolist()):
            dc = (lagged + (1 << 14)) >> 15
            x = y + dc
            if x % 16 or not -128 <= x <= 112:
                bad.append(n)
                x = max(-128, min(112, x - x % 16))
            codes[n, column] = x // 16
            lagged = acc
            if shift:
                acc += (x * (1 << 15) - acc) >> shift
    return codes, sorted(set(bad))


def find_run(log_codes, start, stop, want):
    """First ADC index in [start, stop) where the log holds the given run of codes."""
    run = len(want)
    for j in range(max(0, start), min(stop, len(log_codes) - run + 1)):
        if np.array_equal(log_codes[j:j + run], want):
            return j
    return None


def check_epoch(epoch, log_codes, shift, problems, label):
    """Pops must be ADC samples in order, with forward gaps only at a reset."""
    pops = np.array(epoch["pops"], dtype=np.int64).reshape(-1, 7)
    if len(pops) == 0:
        return None, []
    sc = pops[:, 0]
    if sc[0] != 0 or np.any(np.diff(sc) != 1):
        problems.append(f"{label}: pops carry SC {sc[0]} onwards with {int(np.sum(np.diff(sc) != 1))} steps "
                        f"other than one, expected SC 0 and steps of one")
    if np.any(pops[:, 5] != 0):
        problems.append(f"{label}: time marks at SC {sc[pops[:, 5] != 0][:4].tolist()}, the file has none")
    codes, bad = raw_codes(pops[:, 1:5], shift)
    for n in bad[:SHOWN]:
        problems.append(f"{label}: SC {sc[n]} sample {pops[n, 1:5].tolist()} is no ADC code after DC removal")
    # A run matched against the log stops at the next reset, and a sample is
    # popped at least one ADC edge after the model drove it
    keys = sorted(epoch["resets"]) + [len(pops)]
    driven = pops[:, 6]

    def run_at(n):
        stop = next(k for k in keys if k > n)
        return codes[n:min(n + MATCH_RUN, stop)]

    gaps = []
    shown = 0
    expect = None
    zeros = 0
    since_reset = None
    for n in range(len(pops)):
        if n in epoch["resets"]:
            asserts = [i for kind, i in epoch["resets"][n] if kind == "SA"]
            releases = [i for kind, i in epoch["resets"][n] if kind == "SR"]
            first = since_reset[0] if since_reset else (asserts[0] if asserts else None)
            since_reset = (first, releases[-1] if releases else None)
            zeros = 0
        row = codes[n]
        if expect is None:
            # The port is idle at zero until the file starts
            if epoch["core_index"] is None and not row.any():
                continue
            low = 0 if epoch["core_index"] is None else max(0, epoch["core_index"] - 1)
            if since_reset and since_reset[1] is not None:
                low = max(low, since_reset[1] - 1)
            j = find_run(log_codes, low, driven[n], run_at(n))
            if j is None:
                problems.append(f"{label}: first sample at SC {sc[n]} {row.tolist()} is not an ADC sample taken "
                                f"from index {low} on")
                return codes, gaps
            released = since_reset[1] if since_reset else None
            gaps.append(dict(sc=int(sc[n]), index=j, lost=None, after=None if released is None else j - released))
            expect = j + 1
            since_reset = None
            continue
        if expect < len(log_codes) and np.array_equal(row, log_codes[expect]):
            if since_reset and since_reset[0] is not None and expect >= since_reset[0] + ASSERT_SLACK:
                shown += 1
                if shown <= SHOWN:
                    problems.append(f"{label}: SC {sc[n]} popped ADC sample {expect}, taken after the reset "
                                    f"asserted at {since_reset[0]} with no break in the stream")
            expect += 1
            continue
        if since_reset is not None:
            asserted, released = since_reset
            if not row.any() and zeros < ZERO_WORDS:
                zeros += 1
                continue
            if asserted is not None and expect - 1 >= asserted + ASSERT_SLACK:
                problems.append(f"{label}: ADC sample {expect - 1} popped before the break, taken after the "
                                f"reset asserted at {asserted}")
            low = max(expect, (released or 1) - 1)
            j = find_run(log_codes, low, driven[n], run_at(n))
            if j is not None:
                gaps.append(dict(sc=int(sc[n]), index=j, lost=j - expect,
                                 after=None if released is None else j - released))
                expect = j + 1
                since_reset = None
                continue
        shown += 1
        if shown <= SHOWN:
            back = find_run(log_codes, max(0, expect - 4096), expect, run_at(n))
            where = f", a repeat of ADC sample {back}" if back is not None else ", found nowhere in the ADC log"
            problems.append(f"{label}: SC {sc[n]} popped {row.tolist()}, expected ADC sample {expect} "
                            f"{log_codes[expect].tolist() if expect < len(log_codes) else None}"
                            f"{' after a reset' if since_reset else ' with no reset since the last pop'}{where}")
        again = find_run(log_codes, max(0, expect - 4096), expect + 4096, run_at(n))
        if again is None:
            problems.append(f"{label}: the pops never line up with the ADC log again after SC {sc[n]}")
            return codes, gaps
        expect = again + 1
    if shown > SHOWN:
        problems.append(f"{label}: {shown} breaks in the pop stream in all")
    return codes, gaps


def applied_resets(config, domain):
    return sum(1 for r in config["resets"] for step in r["burst"] if step["domain"] == domain)


def check_traffic(records, config, problems):
    """Records of jobs cut by resets: one each, and an abort carries zeros."""
    statuses = []
    for k, (_, resp, data) in enumerate(records):
        status = data[1]
        statuses.append(status)
        tag = int.from_bytes(data[4:6], "little")
        if data[0] != 0x01 or resp != 0 or tag != config["traffic_tag"]:
            problems.append(f"traffic record {k}: type {data[0]:#x}, response {resp}, tag {tag:#x}")
        if status not in STATUS_CODES.values():
            problems.append(f"traffic record {k}: status {status:#x}")
        if status == STATUS_CODES["ABORT_RESTART"]:
            zero = data[3] & 0x1D == 0 and data[7] == 0 and not any(data[16:28]) and not any(data[32:64])
            if not zero:
                problems.append(f"traffic record {k}: ACQ_ABORT_RESTART with non-zero result fields {data.hex()}")
    aborts = statuses.count(STATUS_CODES["ABORT_RESTART"])
    applied = applied_resets(config, "sample")
    if aborts > applied:
        problems.append(f"{aborts} ACQ_ABORT_RESTART records for {applied} sample resets")
    return [f"{s:#04x}" for s in statuses]


def acq_events():
    """Job, capture and result events of the acquisition trace, with the sample
    resets and the first pop after each, in trace order."""
    events = []
    if not pathlib.Path("trace_acq.txt").exists():
        return events
    for line in pathlib.Path("trace_acq.txt").read_text().splitlines():
        word = line.split()
        if word[0] in ("cap_start", "sample_reset"):
            events.append((word[0], int(word[1])))
        elif word[0] in ("cap_done", "cap_abort"):
            events.append((word[0], int(word[2]), int(word[1])))
        elif word[0] == "resume":
            events.append((word[0], int(word[1]), int(word[2])))
        elif word[0] == "job":
            events.append(("job", None))
        elif word[0] == "res":
            events.append(("res", decode_result(word[1])))
    return events


def check_restart_rules(config, problems):
    """Every capture in progress at a sample restart ends in an abort and its
    job in one ACQ_ABORT_RESTART record, every other capture completes, and a
    search takes a capture of its own exactly when no valid snapshot is held."""
    events = acq_events()

    # Words still in the FIFO can be popped between the resets of one burst,
    # so a burst ends at the first pop after its last reset
    sizes = [sum(1 for step in r["burst"] if step["domain"] == "sample") for r in config["resets"]]
    bursts = []
    left = 0
    for event in events:
        if event[0] == "sample_reset":
            if left == 0:
                if len(bursts) == len(sizes):
                    problems.append("more sample resets in the acquisition trace than applied")
                    break
                bursts.append(dict(first=event[1]))
                left = sizes[len(bursts) - 1]
            left -= 1
        elif event[0] == "resume" and left == 0 and bursts and "resume" not in bursts[-1]:
            bursts[-1].update(resume=event[1], resume_sc=event[2])
    if len(bursts) != len(sizes) or any("resume" not in b for b in bursts):
        problems.append(f"{len(bursts)} reset bursts in the acquisition trace, {len(sizes)} applied, or one has no "
                        f"pop after it")
        return dict(waiting=0, writing=0, own=0)

    def burst_during(start, end):
        return next((b for b in bursts if start < b["resume"] and end >= b["first"]), None)

    def sc_at(cycle):
        """SC reached at a core cycle, from the last pop after a reset before it."""
        known = [b for b in bursts if b["resume"] <= cycle]
        if not known:
            return None
        b = known[-1]
        return b["resume_sc"] + (cycle - b["resume"]) * CORE_PS // (config["div"] * CORE_PS + SAMPLE_SKEW_PS)

    reached = dict(waiting=0, writing=0, own=0)
    valid = False
    job = None
    capture = None
    jobs = []
    for event in events:
        kind = event[0]
        if kind == "job":
            job = dict(captures=[], valid_at_start=valid)
        elif kind == "cap_start":
            capture = dict(start=event[1])
            valid = False
        elif kind in ("cap_done", "cap_abort") and capture is not None:
            capture.update(end=event[1], done=kind == "cap_done", sc=event[2])
            valid = capture["done"]
            if job is not None:
                job["captures"].append(capture)
            capture = None
        elif kind == "res" and job is not None:
            job["result"] = event[1]
            jobs.append(job)
            job = None

    # The last burst comes while the final search reads its snapshot, which it
    # must go on reading
    final = [job for job in jobs if job["result"]["tag"] == config["search"]["tag"]]
    if len(final) == 2 and final[1]["captures"]:
        problems.append("the final search took a capture of its own after the restart during its passes")

    kinds = config["traffic_kinds"]
    traffic = [job for job in jobs if job["result"]["tag"] == config["traffic_tag"]]
    if len(traffic) != len(kinds):
        problems.append(f"{len(traffic)} traffic jobs traced, {len(kinds)} submitted")
    for k, (job, kind) in enumerate(zip(traffic, kinds)):
        result = job["result"]
        label = f"traffic job {k}, {kind} ({result['status_name']})"
        if kind == "capture":
            if len(job["captures"]) != 1:
                problems.append(f"{label}: {len(job['captures'])} captures, expected one")
            elif job["captures"][0]["done"] and (result["status_name"] != "CAPTURED"
                                                 or result["capture_sc"] != job["captures"][0]["sc"]):
                problems.append(f"{label}: capture done at SC {job['captures'][0]['sc']}, record capture_sc "
                                f"{result['capture_sc']}")
        aborted = False
        for capture in job["captures"]:
            burst = burst_during(capture["start"], capture["end"])
            if burst is None:
                if not capture["done"]:
                    problems.append(f"{label}: capture from cycle {capture['start']} aborted at {capture['end']} "
                                    f"with no sample reset during it")
                continue
            complete = capture["done"] and capture["sc"] + path.SNAP_SAMPLES * 20 <= burst["resume_sc"]
            if complete:
                continue
            if capture["done"]:
                problems.append(f"{label}: capture from SC {capture['sc']} completed at cycle {capture['end']} "
                                f"across the sample restart before SC {burst['resume_sc']}")
                continue
            if capture["start"] >= burst["resume"] - RESUME_SLACK:
                continue
            aborted = True
            aligned = sc_at(capture["start"])
            if aligned is not None:
                aligned = -(-aligned // path.CAPTURE_ALIGN) * path.CAPTURE_ALIGN
                reset_sc = sc_at(burst["first"])
                reached["waiting" if reset_sc < aligned - ALIGN_MARGIN else "writing"] += 1
            if kinds[k] == "search":
                reached["own"] += 1
        if aborted and result["status_name"] != "ABORT_RESTART":
            problems.append(f"{label}: a capture of the job was aborted by a sample restart, expected "
                            f"ACQ_ABORT_RESTART")
        if not aborted and result["status_name"] == "ABORT_RESTART":
            problems.append(f"{label}: ACQ_ABORT_RESTART without a capture in progress at a sample restart")
        if kind == "search" and bool(job["captures"]) == job["valid_at_start"]:
            problems.append(f"{label}: {len(job['captures'])} captures taken with the snapshot "
                            f"{'valid' if job['valid_at_start'] else 'invalid'} at its start")
    return reached


def check_acquisition(expected, config, problems):
    lines = pathlib.Path("trace_acq.txt").read_text().splitlines() if pathlib.Path("trace_acq.txt").exists() else []
    captures = []
    snapshot = []
    results = []
    for line in lines:
        word = line.split()
        if word[0] == "cap_start":
            snapshot = []
        elif word[0] == "snap":
            snapshot.append((int(word[1]), int(word[2], 16)))
        elif word[0] == "cap_done":
            captures.append((int(word[1]), snapshot))
        elif word[0] == "res":
            results.append(decode_result(word[1]))
    final = [r for r in results if r["tag"] == config["search"]["tag"]]
    if not captures or len(final) != 2:
        problems.append(f"final phase: {len(captures)} captures done and {len(final)} results traced, expected a "
                        f"capture and two results")
        return "no search"
    cap_sc, writes = captures[-1]
    if cap_sc % path.CAPTURE_ALIGN:
        problems.append(f"capture SC {cap_sc} is not a multiple of {path.CAPTURE_ALIGN}")
    first = cap_sc // 20
    samples = expected["l1_acq"][first:first + path.SNAP_SAMPLES]
    if len(samples) < path.SNAP_SAMPLES:
        problems.append("the final capture runs past the modelled samples")
        return "no search"
    want_words = path.snapshot_words(samples)
    if [a for a, _ in writes] != list(range(path.SNAP_WORDS)):
        problems.append(f"snapshot written at {len(writes)} addresses, not 0 to {path.SNAP_WORDS - 1} in order")
    bad = [a for a, w in writes if a < len(want_words) and w != want_words[a]]
    for a in bad[:SHOWN]:
        problems.append(f"snapshot word {a}: seen {dict(writes)[a]:064x}, expected {want_words[a]:064x}")
    if len(bad) > SHOWN:
        problems.append(f"{len(bad)} snapshot words differ from the model in all")

    # Capture record, then the search from the model's own snapshot
    capture, search = final
    if capture["status_name"] != "CAPTURED" or capture["capture_sc"] != cap_sc:
        problems.append(f"final capture ended {capture['status_name']} at SC {capture['capture_sc']}, expected "
                        f"CAPTURED at {cap_sc}")
    job = dict(config["search"])
    levels = acq.snapshot_levels(want_words)
    chips = acq.code_buffer(config["code"], 1023)
    want = acq.SearchModel(job, config["params"]["NUM_LANES"], 1023, levels, chips, cap_sc).run()
    for name in SEARCH_FIELDS:
        if search[name] != want[name]:
            problems.append(f"search {name} {search[name]}, the model gives {want[name]}")
    if search["status_name"] != want["status"]:
        problems.append(f"search ended {search['status_name']}, the model gives {want['status']}")
    for k in range(4):
        a, b = search["peaks"][k], want["peaks"][k]
        if (a["bin"], a["dopp"], a["value"]) != (b["bin"], b["dopp"], b["value"]):
            problems.append(f"peak {k}: seen {a}, the model gives bin {b['bin']} Doppler {b['dopp']} value "
                            f"{b['value']}")
    if search["capture_sc"] != cap_sc or search["attempt"] != 1:
        problems.append(f"search capture_sc {search['capture_sc']} attempt {search['attempt']}, expected {cap_sc} "
                        f"and 1")

    # Ring records of both jobs
    ring = read_records("ACQ")
    tail = ring[config["traffic_jobs"]:]
    if len(tail) != 2:
        problems.append(f"{len(tail)} final acquisition records in the ring, expected 2")
    for k, ((addr, resp, data), result) in enumerate(zip(tail, final)):
        want_bytes = expected_record(result, job if result is search else {})
        if resp != 0 or data != want_bytes:
            diff = [n for n in range(64) if data[n] != want_bytes[n]]
            problems.append(f"final record {k} answered {resp}, differs in bytes {diff}: seen {data.hex()}, "
                            f"expected {want_bytes.hex()}")
        slot = (config["traffic_jobs"] + k) % 16
        if addr != 0x10000 + 64 * slot:
            problems.append(f"final record {k} at {addr:#x}, expected slot {slot}")
    peak = search["peaks"][0]
    return f"search {search['status_name']} peak bin {peak['bin']} Doppler {peak['dopp']}"


def check_tracking(expected, config, problems):
    params = config["params"]
    pairs = {0: expected["l1_pairs"], 1: expected["l5_pairs"]}
    last_pair = {}
    for band, name in ((0, "l1"), (1, "l5")):
        seen = model.read_pairs(f"trace_{name}_pairs.txt") if pathlib.Path(f"trace_{name}_pairs.txt").exists() else []
        step = track.BANDS[band]["pair_samples"]
        if not seen:
            problems.append(f"no {name.upper()} pairs traced")
            last_pair[band] = -1
            continue
        last_pair[band] = compare_pairs(name.upper(), seen, pairs[band], step, problems)

    trace = read_trace("trace_track.txt")
    starts = {}
    for channel in config["channels"]:
        ch = channel["ch"]
        commits = [c for c in trace["commits"] if c["ch"] == ch and c["kind"] == 2]
        if not commits:
            problems.append(f"channel {ch}: no start commit traced")
            continue
        c = commits[0]
        starts[ch] = dict(start_sc=c["start_sc"], code_frac=c["code_frac"], carr_phase=c["carr_phase"],
                          carr_rate=c["carr_rate"], code_rate=c["code_rate"], gen=c["gen"])
        carr, code = track.rate_words(channel)
        if (c["carr_rate"], c["code_rate"]) != (carr, code):
            problems.append(f"channel {ch}: start commit rates {c['carr_rate']} {c['code_rate']}, written "
                            f"{carr} {code}")
    channels = [c for c in config["channels"] if c["ch"] in starts]
    model_out = track.run_channels(channels, starts, pairs, last_pair, params)
    summary = []
    for channel in channels:
        ch = channel["ch"]
        want_dumps, want_updates = model_out[ch]["dumps"], model_out[ch]["updates"]
        seen_dumps, seen_updates = trace["dumps"].get(ch, []), trace["updates"].get(ch, [])
        same = compare_list(f"channel {ch} dump", seen_dumps, want_dumps, DUMP_FIELDS, problems)
        compare_list(f"channel {ch} update", seen_updates, want_updates, UPDATE_FIELDS, problems)
        for label, seen, want in (("dumps", seen_dumps, want_dumps), ("updates", seen_updates, want_updates)):
            if not 0 <= len(want) - len(seen) <= 1:
                problems.append(f"channel {ch}: {len(seen)} {label} traced, the model makes {len(want)}")
        full = sum(1 for d in seen_dumps[:same] if not d["partial"])
        if full < 2:
            problems.append(f"channel {ch}: {full} full dumps agree, at least 2 are needed")
        summary.append(f"ch {ch} {same}/{len(want_dumps)} dumps")

    corr_records("CORR", trace, model_out, summary, problems)
    return ", ".join(summary)


def main():
    problems = []
    config = json.loads(pathlib.Path("stall_config.json").read_text())
    for name in ("pops.txt", "adc_log.txt"):
        if not pathlib.Path(name).exists():
            print(f"MISMATCH the run left no {name}")
            return 1
    log = read_table("adc_log.txt", 6)
    if not np.array_equal(log[:, 0], np.arange(len(log))):
        problems.append("the ADC log skips samples")
    log_codes = log[:, 1:5]

    # Every epoch's pops against the ADC log, the last one kept for the model
    epochs = read_pops("pops.txt")
    applied = applied_resets(config, "core")
    if len(epochs) != applied + 1:
        problems.append(f"{len(epochs) - 1} core resets logged, {applied} applied")
    applied = applied_resets(config, "sample")
    resets_seen = sum(1 for e in epochs for events in e["resets"].values() for kind, _ in events if kind == "SA")
    if resets_seen != applied:
        problems.append(f"{resets_seen} sample resets logged between pops, {applied} applied")
    codes = None
    lost = []
    afters = []
    for k, epoch in enumerate(epochs):
        codes, gaps = check_epoch(epoch, log_codes, config["dc_shift"], problems, f"epoch {k}")
        lost += [g["lost"] for g in gaps if g["lost"] is not None]
        afters += [g["after"] for g in gaps if g.get("after") is not None]
    if codes is None or len(codes) == 0:
        print("MISMATCH no samples popped after the last core reset")
        return 1

    for after in afters:
        if after > LOSS_AFTER_RELEASE:
            problems.append(f"the first sample after a sample reset was taken {after} ADC samples after its release, "
                            f"the bound is {LOSS_AFTER_RELEASE}")

    # Traffic records
    traffic = read_records("ACQ")[:config["traffic_jobs"]] if config["kind"] == "sample" else read_records("PRE")
    statuses = check_traffic(traffic, config, problems)
    reached = ""
    if config["kind"] == "sample":
        cases = check_restart_rules(config, problems)
        for name, text in (("waiting", "a capture waiting for its aligned start"),
                           ("writing", "a capture writing the snapshot"),
                           ("own", "a search's own capture")):
            if not cases[name]:
                problems.append(f"no sample restart hit {text}, the stimulus missed its case")
        reached = f", restarts hit {cases}"
    elif statuses:
        problems.append(f"traffic records {statuses} after core resets, expected none")

    # The last epoch through the sample path, acquisition and tracking models
    rq = {name: dict(freeze=1, manual=value) for name, value in track.RQ_MANUAL.items()}
    shift = config["dc_shift"]
    expected = path.SamplePath(dc_shift=(shift, shift), rq=rq, en_l5=True).run(codes)
    acquisition = check_acquisition(expected, config, problems)
    tracking = check_tracking(expected, config, problems)

    for line in problems:
        print("MISMATCH", line)
    print(f"stalled resets ({config['kind']}): {len(epochs)} epochs, samples lost at each restart {lost}, traffic "
          f"records {statuses}{reached}, first kept sample after each release {afters}, {acquisition}, "
          f"{tracking}, {len(problems)} problems")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
