#!/usr/bin/env python3
"""Check the acquisition nets of a top-level run against the model."""

import json
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
import gnl_acq_model as acq  # noqa: E402
import gnl_model as model  # noqa: E402

SHOWN = 6
BEATS_PER_LANE = acq.FFT_N // 4
MS_SAMPLES = 40920
SNAP_WORDS = 1279

# acq_result_t of gnl_pkg, most significant field first
RESULT_FIELDS = (("job", 3), ("tag", 16), ("status", 8), ("attempt", 4), ("saturated", 1), ("handoff", 1),
                 ("capture_sc", 64), ("peaks", 4 * 53), ("floor", 32), ("threshold", 32), ("crossings", 32),
                 ("tests_run", 3), ("tests_passed", 3), ("peaks_verified", 3), ("cycles", 32))
# job_issue_t of gnl_pkg, most significant field first, with job_t's code_cfg_t as one field
JOB_ISSUE_FIELDS = (("index", 3), ("attempt", 4), ("force_capture", 1), ("kind", 2), ("tag", 16), ("code", 106),
                    ("centre_rate", 32), ("start_bin", 15), ("bin_count", 15), ("nc_ms", 7), ("a_tests", 3),
                    ("b_needed", 3), ("v_ms", 5), ("verify_peaks", 3), ("alpha", 16), ("search_thresh_en", 1),
                    ("new_capture", 1), ("handoff_en", 1), ("handoff_ch", 7), ("attempts", 4), ("penalty_ms", 16),
                    ("confirm_ms", 16))
SEQUENCES = ("start_reduce", "start_reduce_wide", "no_bins", "bins_over")

# Record fields that the model predicts, every one but job, tag and cycles
MODELLED = ("status_name", "attempt", "saturated", "handoff", "capture_sc", "floor", "threshold", "crossings",
            "tests_run", "tests_passed", "peaks_verified")
STATUS = {0x00: "ACQUIRED", 0x01: "VERIFIED", 0x02: "NOT_FOUND", 0x03: "CAPTURED", 0x04: "FALSE_ALARM",
          0x10: "ABORT_RESTART", 0x11: "ABORT_PARITY", 0x12: "ABORT_HOST", 0x13: "ABORT_NO_SNAP",
          0x14: "ABORT_RESET", 0x15: "ABORT_TIMEOUT"}


def decode_fields(text, fields):
    value = int(text, 16)
    width = sum(w for _, w in fields)
    out = {}
    for name, w in fields:
        width -= w
        out[name] = (value >> width) & ((1 << w) - 1)
    return out


def decode_result(text):
    out = decode_fields(text, RESULT_FIELDS)
    peaks = []
    for k in range(4):
        p = (out["peaks"] >> (53 * k)) & ((1 << 53) - 1)
        dopp = (p >> 32) & 0x3F
        peaks.append(dict(bin=p >> 38, dopp=dopp - 64 if dopp >= 32 else dopp, value=p & 0xFFFFFFFF))
    out["peaks"] = peaks
    out["status_name"] = STATUS.get(out["status"], f"0x{out['status']:02x}")
    return out


def record_bytes(line):
    """Bytes 0 to 63 of a record logged as ring, address, response and beats 7 down to 0."""
    ring, addr, resp, data = line.split()
    return ring, int(addr, 16), int(resp), int(data, 16).to_bytes(64, "little")


def expected_record(result, job):
    """Acquisition record bytes of doc/interface.rst from one acq_result_t."""
    out = bytearray(64)
    out[0] = 0x01
    out[1] = result["status"]
    out[2] = (result["job"] & 7) | ((result["attempt"] & 0xF) << 4)
    out[3] = result["saturated"] | (result["handoff"] << 1) | ((result["peaks_verified"] & 7) << 2)
    out[4:6] = result["tag"].to_bytes(2, "little")
    out[6] = (job.get("handoff_ch", 0) & 0x7F) | (job.get("handoff_en", 0) << 7)
    out[7] = (result["tests_run"] & 7) | ((result["tests_passed"] & 7) << 3)
    out[8:16] = result["capture_sc"].to_bytes(8, "little")
    for offset, name in ((16, "floor"), (20, "threshold"), (24, "crossings"), (28, "cycles")):
        out[offset:offset + 4] = result[name].to_bytes(4, "little")
    for k, peak in enumerate(result["peaks"]):
        base = 32 + 8 * k
        out[base:base + 4] = peak["value"].to_bytes(4, "little")
        out[base + 4:base + 6] = peak["bin"].to_bytes(2, "little")
        out[base + 6] = peak["dopp"] & 0xFF
    return bytes(out)


def signed32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value >= 1 << 31 else value


class Pass:
    def __init__(self, fields, levels, chips, config):
        self.start_bin, self.nc_ms, self.snap_ms, rate, self.last, self.number, self.cycle = fields
        self.load = config.get("loads", 0)
        self.levels = levels
        self.capture_sc = config.get("last_capture_sc")
        self.rate = signed32(rate)
        self.beats = []
        lanes = config["lanes"]
        self.total = self.nc_ms * lanes * BEATS_PER_LANE
        self.expected = None
        if levels is not None and chips is not None:
            self.expected = acq.pass_partials(levels, chips, self.start_bin, self.nc_ms, self.snap_ms, self.rate,
                                              lanes, config["code_chips"])

    def expected_beat(self, index, config):
        lanes = config["lanes"]
        ms, rest = divmod(index, lanes * BEATS_PER_LANE)
        lane, cycle = divmod(rest, BEATS_PER_LANE)
        mask = acq.lane_masked(self.number, lane, self.last, lanes, config["code_chips"])
        points = []
        for j in range(4 * cycle, 4 * cycle + 4):
            if j < acq.PARTIALS:
                points += [int(self.expected[0][ms, lane, j]), int(self.expected[1][ms, lane, j])]
            else:
                points += [0, 0]
        return [lane, int(ms == 0), int(ms == self.nc_ms - 1), int(mask)] + points


def float_peak(levels, chips, config, snap_ms, nc_ms):
    """Code bin and Doppler bin of the largest cell over the whole range, in double precision."""
    i_part, q_part = acq.pass_partials(levels, chips, 0, nc_ms, snap_ms, config["centre_rate"], 2046, 1023)
    z = np.zeros((nc_ms, 2046, acq.FFT_N), dtype=complex)
    z[:, :, :acq.PARTIALS] = i_part + 1j * q_part
    power = (np.abs(np.fft.fft(z, axis=2)) ** 2).sum(axis=0)
    b, k = np.unravel_index(np.argmax(power), power.shape)
    return int(b), int(k - 64 if k >= 32 else k)


def wrap_corner(index, job, want, lanes):
    """Say if a wrapped-window case missed its corner on the model's own result."""
    count = acq.search_pass_count(job["bin_count"], lanes, 2046)
    last = (count - 1) * lanes
    last_start = (job["start_bin"] + last) % 2046
    wrapped = [(last_start + k) % 2046 for k in range(lanes) if last_start + k >= 2046 and last + k < job["bin_count"]]
    if not wrapped:
        return [f"search {index} window's last pass evaluates no wrapped bin"]
    if index == 0 and (want["status"] != "VERIFIED" or want["peaks"][0]["bin"] not in wrapped):
        return [f"the model's search {index} ends {want['status']} with its best peak at bin "
                f"{want['peaks'][0]['bin']}, not verified on a wrapped bin {wrapped[0]} to {wrapped[-1]}"]
    if index == 1 and want["status"] != "NOT_FOUND":
        return [f"the model's search {index} ends {want['status']}, so its window is not free of the signal"]
    return []


def signal_corner(label, levels, chips, job, want):
    """Say if a job that should verify the signal missed it, against a double-precision search."""
    code_bin, dopp_bin = float_peak(levels, chips, job, 0, job["nc_ms"])
    peak = want["peaks"][0]
    if want["status"] != "VERIFIED" or min((peak["bin"] - code_bin) % 2046, (code_bin - peak["bin"]) % 2046) > 1:
        return [f"the model's {label} ends {want['status']} with its best peak at bin {peak['bin']}, not verified at "
                f"the signal's bin {code_bin} Doppler {dopp_bin}"]
    return []


def check_sequence(config, results, done, dwell_captures, load_chunks, issues, chips, want_chips):
    """Search jobs in a row on one capture, each record against the model from its own descriptor."""
    problems = []
    lanes = config["lanes"]
    jobs = config["searches"]
    if len(results) != len(jobs):
        problems.append(f"{len(results)} results for {len(jobs)} search jobs")
    if chips is None:
        return problems + ["no code was loaded, so no search can be modelled"]
    wants = []
    models = []
    for index, (job, seen) in enumerate(zip(jobs, results)):
        job["centre_rate"] = signed32(job["centre_rate"])
        label = f"job {index} (start_bin {job['start_bin']}, bin_count {job['bin_count']}, attempts {job['attempts']})"

        # Issue, tag and code load
        attempt = 1
        issued = [i for i in issues if i["chunk"] == index]
        if len(issued) != 1:
            problems.append(f"{label} issued {len(issued)} times before its result")
        else:
            attempt = issued[0]["attempt"]
            if (attempt, issued[0]["force_capture"], issued[0]["index"]) != (1, 0, seen["job"]):
                problems.append(f"{label} issued with attempt {attempt}, force_capture "
                                f"{issued[0]['force_capture']} and entry {issued[0]['index']}, expected 1, 0 and "
                                f"the record's entry {seen['job']}")
        if seen["tag"] != job["tag"]:
            problems.append(f"{label} result carries tag {seen['tag']:#x}, expected {job['tag']:#x}")
        if load_chunks.count(index) != 1:
            problems.append(f"{label} loaded its code {load_chunks.count(index)} times")

        # The first job finds no snapshot and captures, later jobs search the
        # snapshot held, and every re-dwell captures its own
        own = [c for c in dwell_captures if c["chunk"] == index]
        held = [c for c in dwell_captures if c["chunk"] < index]
        first, redwells = (own[0] if own else None, own[1:]) if index == 0 else (held[-1] if held else None, own)
        wants.append(None)
        models.append(None)
        if first is None:
            problems.append(f"{label} has no completed capture to search")
            continue
        model = acq.SearchModel(job, lanes, config["code_chips"], first["levels"], want_chips, first["sc"])
        try:
            want = model.run_job(attempt, [(c["levels"], c["sc"]) for c in redwells])
        except ValueError as error:
            problems.append(f"{label}: {error}, {len(redwells)} re-dwell captures seen")
            continue
        want.update(status_name=want["status"], handoff=0, tests_run=min(want["tests_run"], 7),
                    tests_passed=min(want["tests_passed"], 7))
        wants[-1], models[-1] = want, (model, first["levels"])
        if len(redwells) != want["attempt"] - attempt:
            problems.append(f"{label} took {len(redwells)} re-dwell captures, the model re-dwells "
                            f"{want['attempt'] - attempt} times")

        # Passes, with the pass number of every search pass
        group = [p for p in done if p.chunk == index]
        want_passes = [(p["start_bin"], p["nc_ms"], p["snap_ms"], p["centre_rate"], p["last_pass"])
                       for p in model.passes]
        seen_passes = [(p.start_bin, p.nc_ms, p.snap_ms, p.rate, p.last) for p in group]
        if seen_passes != want_passes:
            k = next((k for k, (a, b) in enumerate(zip(seen_passes, want_passes)) if a != b),
                     min(len(seen_passes), len(want_passes)))
            problems.append(f"{label}: {len(seen_passes)} passes issued, the model issues {len(want_passes)}, first "
                            f"difference at pass {k}: seen {seen_passes[k:k + 1]}, expected {want_passes[k:k + 1]}")
        else:
            numbers = [(k, p.number, want_pass["pass"]) for k, (p, want_pass) in enumerate(zip(group, model.passes))
                       if "pass" in want_pass and p.number != want_pass["pass"]]
            if numbers:
                problems.append(f"{label}: search pass {numbers[0][0]} carries pass number {numbers[0][1]}, "
                                f"expected {numbers[0][2]} ({len(numbers)} differ)")

        # Every modelled field of the record
        for name in MODELLED:
            if seen[name] != want[name]:
                problems.append(f"{label} {name} {seen[name]}, expected {want[name]}")
        for k in range(4):
            a, b = seen["peaks"][k], want["peaks"][k]
            if (a["bin"], a["dopp"], a["value"]) != (b["bin"], b["dopp"], b["value"]):
                problems.append(f"{label} peak slot {k}: seen {a}, expected bin {b['bin']} Doppler {b['dopp']} "
                                f"value {b['value']}")

        # A job over the same bins as an earlier one repeats its record apart from tag, entry and cycles
        reference = job.get("reference")
        if reference is not None and reference < len(results) and wants[reference] is not None:
            fields = MODELLED + ("peaks",)
            if [want[n] for n in fields] != [wants[reference][n] for n in fields]:
                problems.append(f"the model's {label} result differs from that of job {reference}")
            if [seen[n] for n in fields] != [results[reference][n] for n in fields]:
                problems.append(f"{label} record differs from that of job {reference} beyond tag, entry and cycles")

    return problems + sequence_corners(config, jobs, results, wants, models, chips)


def sequence_corners(config, jobs, results, wants, models, chips):
    """Say if a sequence missed the corner it was written for, on the model's own results."""
    problems = []
    lanes = config["lanes"]
    if not wants or wants[0] is None:
        return ["the first job could not be modelled"]
    problems += signal_corner("job 0", models[0][1], chips, jobs[0], wants[0])
    kind = config["kind"]
    if kind in ("start_reduce", "start_reduce_wide"):
        raised = [job["start_bin"] for job in jobs if job["start_bin"] >= 2046]
        if len(raised) < 2 or max(raised) < 14 * 2046:
            problems.append(f"start bins {raised} do not reach 2,046 k for k up to 14")
        wrapped = [k for k, job in enumerate(jobs) if job.get("reference") is None and k > 0]
        for k in wrapped:
            problems += wrap_corner(0, jobs[k], wants[k], lanes) if k < len(wants) and wants[k] else []
        if kind == "start_reduce" and not wrapped:
            problems.append("no window crosses bin 2,045")
    elif kind == "no_bins":
        empty = [k for k, job in enumerate(jobs) if job["bin_count"] == 0]
        if not any(k < len(wants) and wants[k] and wants[k]["attempt"] > 1 for k in empty):
            problems.append("no job over no bins re-dwells")
        for k in empty:
            if k >= len(results):
                continue
            seen = results[k]
            counts = [seen[n] for n in ("floor", "threshold", "crossings", "tests_run", "tests_passed",
                                        "peaks_verified", "saturated", "handoff")]
            if seen["status_name"] != "NOT_FOUND" or any(counts):
                problems.append(f"job {k} over no bins ended {seen['status_name']} with floor, threshold, crossings, "
                                f"tests run and passed, peaks_verified, saturated and handoff {counts}, expected "
                                f"NOT_FOUND and zeros")
            if any(peak["value"] or peak["bin"] or peak["dopp"] for peak in seen["peaks"]):
                problems.append(f"job {k} over no bins lists peaks {seen['peaks']}, expected four empty slots")
    elif kind == "bins_over":
        for k, job in enumerate(jobs[:len(models)]):
            full = acq.search_pass_count(2046, lanes, 2046)
            if models[k] and len([p for p in models[k][0].passes if "pass" in p]) != full:
                problems.append(f"the model searches job {k} over {job['bin_count']} bins in other than "
                                f"{full} passes")
    return problems


def main():
    problems = []
    config = json.loads(pathlib.Path("acq_config.json").read_text())
    lanes = config["lanes"]
    job = config["search"]
    job["centre_rate"] = signed32(job["centre_rate"])
    want_chips = acq.code_buffer(config["code"], config["code_chips"])

    lines = pathlib.Path("trace_acq.txt").read_text().splitlines() if pathlib.Path("trace_acq.txt").exists() else []
    if not lines:
        print("MISMATCH no acquisition trace")
        return 1

    snapshot = {}
    levels = None
    loads = []
    load = []
    chips = None
    queue = []
    done = []
    captures = []
    results = []
    events = []
    dwell_captures = []
    load_chunks = []
    issues = []
    beat_errors = 0
    for line in lines:
        word = line.split()
        tag = word[0]
        if tag == "snap":
            snapshot[int(word[1])] = int(word[2], 16)
            levels = None
        elif tag in ("cap_done", "cap_abort"):
            captures.append((tag, int(word[1]), int(word[2])))
            events.append(tag)
            if tag == "cap_done":
                config["last_capture_sc"] = int(word[1])
                if sorted(snapshot) != list(range(SNAP_WORDS)):
                    problems.append(f"capture done with {len(snapshot)} snapshot words written")
                problems += model.check_snapshot(sorted(snapshot.items()))
                levels = acq.snapshot_levels([snapshot.get(a, 0) for a in range(SNAP_WORDS)])
                dwell_captures.append(dict(sc=int(word[1]), levels=levels, chunk=len(results)))
        elif tag == "cb":
            load.append((int(word[1]), int(word[2])))
        elif tag == "load_done":
            loads.append(load)
            load_chunks.append(len(results))
            config["loads"] = len(loads)
            addrs = [a for a, _ in load]
            seen = np.array([c for _, c in load], dtype=np.int64)
            if addrs != list(range(config["code_chips"])):
                problems.append(f"code load {len(loads)} wrote {len(addrs)} chips, not addresses 0 to "
                                f"{config['code_chips'] - 1} in order")
            elif not np.array_equal(seen, want_chips):
                bad = np.nonzero(seen != want_chips)[0]
                problems.append(f"code load {len(loads)}: {len(bad)} chips differ from the model, first at {bad[0]}")
            chips = seen if len(seen) == config["code_chips"] else None
            load = []
        elif tag == "pass":
            if levels is None:
                problems.append("a pass was issued with no completed capture in the snapshot")
            queue.append(Pass([int(w) for w in word[1:8]], levels, chips, config))
            queue[-1].chunk = len(results)
            events.append("pass")
        elif tag == "ct":
            beat = [int(w) for w in word[1:]]
            if not queue:
                problems.append(f"corner-turn beat with no pass issued: {beat[:4]}")
                continue
            current = queue[0]
            index = len(current.beats)
            current.beats.append(beat)
            if current.expected is not None:
                want = current.expected_beat(index, config)
                if beat != want:
                    beat_errors += 1
                    if beat_errors <= SHOWN:
                        problems.append(f"pass {len(done)} (start_bin {current.start_bin}, rate {current.rate}, "
                                        f"snap_ms {current.snap_ms}) beat {index}: seen {beat}, expected {want}")
            if len(current.beats) == current.total:
                done.append(queue.pop(0))
        elif tag == "abort":
            queue.clear()
            events.append("abort")
        elif tag == "res":
            results.append(decode_result(word[1]))
            events.append("res")
        elif tag == "cap_start":
            events.append("cap_start")
        elif tag == "job":
            issues.append(dict(decode_fields(word[1], JOB_ISSUE_FIELDS), chunk=len(results)))
    if beat_errors > SHOWN:
        problems.append(f"{beat_errors} corner-turn beats differ in all")
    if queue:
        problems.append(f"{len(queue)} passes did not stream all their beats")

    if config["kind"] in SEQUENCES:
        problems += check_sequence(config, results, done, dwell_captures, load_chunks, issues, chips, want_chips)
        return report(problems, config, results, loads, done, logged_records(), [])

    # Pass rules of the search geometry
    search_passes = [p for p in done if p.nc_ms == job["nc_ms"]]
    count = acq.search_pass_count(job["bin_count"], lanes, 2046)
    bins = [(job["start_bin"] + k * lanes) % 2046 for k in range(count)]
    seen_bins = [p.start_bin for p in search_passes[:count]]
    if "search" in config["jobs"] and config["kind"] not in ("restart",):
        if seen_bins != bins:
            problems.append(f"search passes start at bins {seen_bins[:8]}..., expected {bins[:8]}...")
        lasts = [p.last for p in search_passes[:count]]
        if lasts != [0] * (count - 1) + ([1] if count else []):
            problems.append("last_pass is not set on exactly the last search pass")
    for p in done:
        if p.snap_ms + p.nc_ms > 20:
            problems.append(f"pass reads snapshot ms {p.snap_ms} to {p.snap_ms + p.nc_ms - 1}, beyond the snapshot")

    # Job outcomes
    kinds = config["jobs"]
    records = [r for r in results]
    summary = [r["status_name"] for r in records]
    for r in records:
        if r["tag"] != job["tag"]:
            problems.append(f"result of job {r['job']} carries tag {r['tag']:#x}")
    first_done = next((c for c in captures if c[0] == "cap_done"), None)
    if config["kind"] == "restart":
        if not captures or captures[0][0] != "cap_abort":
            problems.append(f"the sample reset did not abort the capture (capture events {captures[:2]})")
        if summary[:1] != ["ABORT_RESTART"]:
            problems.append(f"first record {summary[:1]}, expected ABORT_RESTART")
        # The capture start cleared the snapshot, so the search captures first
        if summary[1:2] not in (["VERIFIED"], ["NOT_FOUND"], ["ABORT_RESTART"]):
            problems.append(f"search behind the aborted capture ended {summary[1:2]}")
        elif summary[1:2] != ["ABORT_RESTART"] and [c[0] for c in captures[1:2]] != ["cap_done"]:
            problems.append("the search behind the aborted capture ran without a capture of its own")
    elif config["kind"] == "captimeout":
        # The capture job ends at the core-clock bound with an empty record, the abandoned
        # capture's late done changes nothing, and the search takes a capture after it
        order = [e for e in events if e in ("cap_start", "cap_done", "cap_abort", "abort", "res")]
        want_order = ["cap_start", "abort", "res", "cap_done", "cap_start", "cap_done", "res"]
        if order != want_order:
            problems.append(f"captures, aborts and results came as {order}, expected {want_order}")
        if summary[:1] != ["ABORT_TIMEOUT"]:
            problems.append(f"first record {summary[:1]}, expected ABORT_TIMEOUT")
        else:
            first = records[0]
            for name in ("saturated", "handoff", "capture_sc", "floor", "threshold", "crossings", "tests_run",
                         "tests_passed", "peaks_verified"):
                if first[name] != 0:
                    problems.append(f"timeout record {name} {first[name]}, expected 0")
            if any(peak["value"] or peak["bin"] or peak["dopp"] for peak in first["peaks"]):
                problems.append(f"timeout record peaks {first['peaks']}, expected none")
            bound = config["cap_wait_ms"] * config["cap_core_ms"]
            low, high = bound - config["cap_core_ms"], bound + 24
            if not low < first["cycles"] <= high:
                problems.append(f"timeout record after {first['cycles']} cycles, expected in ({low}, {high}]")
        if summary[1:2] not in (["VERIFIED"], ["NOT_FOUND"]):
            problems.append(f"search behind the timed-out capture ended {summary[1:2]}")
        if len(records) != 2:
            problems.append(f"{len(records)} results, expected 2")
    else:
        if summary[:1] != ["CAPTURED"]:
            problems.append(f"first record {summary[:1]}, expected CAPTURED")
        elif first_done and records[0]["capture_sc"] != first_done[1]:
            problems.append(f"capture record SC {records[0]['capture_sc']}, capture wrote from {first_done[1]}")
        if first_done and first_done[1] % MS_SAMPLES:
            problems.append(f"capture SC {first_done[1]} is not a multiple of {MS_SAMPLES}")
        if config.get("expect"):
            if summary[1:2] != [config["expect"]]:
                problems.append(f"search ended {summary[1:2]}, the model predicts {config['expect']} here")
        elif len(summary) < 2 or (job["bin_count"] == 2046 and summary[1] not in ("VERIFIED", "ACQUIRED")):
            problems.append(f"search ended {summary[1:2]}, a {config['signal']['cn0']} dB-Hz signal should verify")

    # The search job, bit for bit from its snapshot and descriptor
    searches = [r for r in records if r["status_name"] in ("VERIFIED", "NOT_FOUND", "ABORT_TIMEOUT", "ACQUIRED")]
    if config["kind"] == "captimeout":
        searches = [r for r in records[1:] if r["status_name"] in ("VERIFIED", "NOT_FOUND")]
    issued = done + queue
    jobs_searched = config.get("searches", [job])
    if len(searches) == len(jobs_searched) and issued and issued[0].levels is not None and chips is not None:
        # Each search job loads its code before its passes
        groups = [issued]
        if len(jobs_searched) > 1:
            groups = [[p for p in issued if p.load == n] for n in sorted({p.load for p in issued})]
            if len(groups) != len(jobs_searched):
                problems.append(f"passes follow {len(groups)} code loads for {len(jobs_searched)} search jobs")
        for index, (seen, search_job, group) in enumerate(zip(searches, jobs_searched, groups)):
            first = group[0]
            label = "search result" if len(jobs_searched) == 1 else f"search {index} result"
            search = acq.SearchModel(search_job, lanes, config["code_chips"], first.levels, want_chips,
                                     first.capture_sc)
            want = search.run()
            want_passes = [(p["start_bin"], p["nc_ms"], p["snap_ms"], p["centre_rate"], p["last_pass"])
                           for p in search.passes]
            seen_passes = [(p.start_bin, p.nc_ms, p.snap_ms, p.rate, p.last) for p in group]
            if seen_passes != want_passes:
                k = next((k for k, (a, b) in enumerate(zip(seen_passes, want_passes)) if a != b),
                         min(len(seen_passes), len(want_passes)))
                problems.append(f"{len(seen_passes)} passes issued, the model issues {len(want_passes)}, first "
                                f"difference at pass {k}: seen {seen_passes[k:k + 1]}, expected "
                                f"{want_passes[k:k + 1]}")
            for name in ("crossings", "saturated", "tests_run", "tests_passed", "peaks_verified", "floor",
                         "threshold"):
                if seen[name] != want[name]:
                    problems.append(f"{label} {name} {seen[name]}, expected {want[name]}")
            # A verified peak handed off waits for a lock that cannot come once the samples stop
            want_status = want["status"]
            if search_job.get("handoff_en") and want_status == "VERIFIED":
                want_status = "ABORT_TIMEOUT" if config["kind"] == "timeout" else "ACQUIRED"
            # A hand-off result still waiting for its confirmation is seen before its record status is known
            if config["kind"] in ("handoff", "timeout") and seen["status_name"] == "VERIFIED":
                want_status = "VERIFIED"
            if seen["status_name"] != want_status:
                problems.append(f"{label} {seen['status_name']}, expected {want_status}")
            if config["kind"] == "order" and not config.get("expect") and \
                    [(p["bin"], p["value"]) for p in want["slots"]] == \
                    [(p["bin"], p["value"]) for p in want["peaks"]]:
                problems.append("the model's peak slots are already strongest first, so the order is not exercised")
            if config["kind"] in ("wrap", "wrap_wide"):
                problems += wrap_corner(index, search_job, want, lanes)
            for k in range(4):
                a = seen["peaks"][k]
                b = want["peaks"][k]
                if (a["bin"], a["dopp"], a["value"]) != (b["bin"], b["dopp"], b["value"]):
                    problems.append(f"{label} peak slot {k}: seen {a}, expected bin {b['bin']} Doppler "
                                    f"{b['dopp']} value {b['value']}")
            want_handoff = int(bool(search_job.get("handoff_en")) and want["status"] == "VERIFIED")
            if seen["capture_sc"] != first.capture_sc or seen["attempt"] != 1 or seen["handoff"] != want_handoff:
                problems.append(f"{label} capture_sc {seen['capture_sc']} attempt {seen['attempt']} handoff "
                                f"{seen['handoff']}, expected {first.capture_sc}, 1 and {want_handoff}")
    elif "search" in kinds and searches:
        problems.append(f"{len(searches)} search results for {len(jobs_searched)} search jobs, or the search could "
                        f"not be modelled (no snapshot or code before its passes)")

    # Where the signal is, in double precision, against the search's best peak
    peak_text = ""
    if levels is not None and chips is not None and job["bin_count"] == 2046 and len(records) >= 2:
        code_bin, dopp_bin = float_peak(levels, chips, job, 0, job["nc_ms"])
        peak = records[1]["peaks"][0]
        peak_text = f", model peak bin {code_bin} Doppler {dopp_bin}, record peak bin {peak['bin']} Doppler " \
                    f"{peak['dopp']}"
        dopp_slack = 1 if config["kind"] in ("midbin", "bitflip") else 0
        if (min((peak["bin"] - code_bin) % 2046, (code_bin - peak["bin"]) % 2046) > 1
                or abs(peak["dopp"] - dopp_bin) > dopp_slack):
            problems.append(f"best peak at bin {peak['bin']} Doppler {peak['dopp']}, the model's is at "
                            f"bin {code_bin} Doppler {dopp_bin}")
        if config["kind"] == "straddle" and code_bin not in (2044, 2045, 0, 1):
            problems.append(f"the signal sits at bin {code_bin}, not across the millisecond boundary")
    if config["kind"] == "queue":
        order = [e for e in events if e in ("res", "cap_start")]
        if order[:4] != ["cap_start", "res", "res", "cap_start"]:
            problems.append(f"captures and results came as {order[:5]}, the second capture must follow the search")
    return report(problems, config, records, loads, done, logged_records(), searches, peak_text)


def logged_records():
    if not pathlib.Path("records.txt").exists():
        return []
    return [record_bytes(line) for line in pathlib.Path("records.txt").read_text().splitlines() if line.strip()]


def report(problems, config, records, loads, done, logged, searches, peak_text=""):
    """Ring records against the results handed to the record master, then the verdict."""
    job = config["search"]
    acq_records = [entry for entry in logged if entry[0] == "ACQ"]
    waiting = 1 if config["kind"] == "handoff" else 0
    if len(acq_records) != len(records) - waiting:
        problems.append(f"{len(acq_records)} acquisition records in the ring for {len(records)} results")
    for k, (entry, result) in enumerate(zip(acq_records, records)):
        # The parked hand-off result is recorded with the status its wait ended in
        if config["kind"] == "timeout" and result in searches:
            result = dict(result, status=0x15)
        want = expected_record(result, job if result in searches or result["status"] == 0x15 else {})
        if entry[2] != 0:
            problems.append(f"acquisition record {k} answered {entry[2]}")
        if entry[3] != want:
            diff = [n for n in range(64) if entry[3][n] != want[n]]
            problems.append(f"acquisition record {k} differs from its result in bytes {diff}: seen "
                            f"{entry[3].hex()}, expected {want.hex()}")
        if entry[1] != 0x10000 + 64 * (k % 16):
            problems.append(f"acquisition record {k} at {entry[1]:#x}, expected slot {k % 16}")

    # Peaks strongest first, empty slots last
    for k, result in enumerate(records):
        values = [peak["value"] for peak in result["peaks"]]
        if values != sorted(values, reverse=True):
            problems.append(f"record {k} lists its peaks as {values}, not strongest first")

    summary = [r["status_name"] for r in records]
    for line in problems:
        print("MISMATCH", line)
    print(f"acquisition: {len(loads)} code loads, {len(done)} passes, {sum(len(p.beats) for p in done)} beats, "
          f"records {summary}{peak_text}, {len(problems)} problems")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
