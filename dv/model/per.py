#!/usr/bin/env python3
"""Run the floating-point receiver on the bursts a testbench run dumped and compare outcomes."""
import argparse
import os
import sys
from multiprocessing import Pool

import numpy as np

import bdm_model as model
import bdm_receiver

OUTCOMES = ["ok", "rs_fail", "hdr_fail", "truncated", "no report", "bad payload"]
NO_REPORT = 4
BAD_PAYLOAD = 5
TOA_WINDOW = 256.0
TARGET_PER = 0.01
TARGET_DB = 0.5
LAST_ON_TIME = 24


def read_samples(text):
    words = np.frombuffer(bytes.fromhex(text), dtype=">u4").astype(np.int64)
    rail_i = words & 0xFFF
    rail_q = (words >> 16) & 0xFFF
    rail_i = np.where(rail_i >= 2048, rail_i - 4096, rail_i)
    rail_q = np.where(rail_q >= 2048, rail_q - 4096, rail_q)
    return rail_i + 1j * rail_q


def read_run(directory):
    """Bursts of one run with the block's outcome of each."""
    names = ("id", "channel", "rate", "rs_code", "kprime", "depth", "noise_free", "esn0_qdb", "amplitude",
             "threshold", "acq_bins", "uw", "freq_micro", "timing_step", "lead", "first_index")
    bursts = {}
    with open(os.path.join(directory, "per_bursts.txt")) as handle:
        lines = handle.read().split("\n")
    for index in range(0, len(lines) - 2, 3):
        fields = lines[index].split()
        if not fields or fields[0] != "burst":
            continue
        burst = dict(zip(names, map(int, fields[1:17])))
        burst["toa_true"] = float(fields[17])
        if len(fields) >= 21:
            # A close below the open stands for a free-running window
            opening, close = (int(value) - burst["first_index"] for value in fields[18:20])
            burst["window"] = (opening, close if close >= opening else None)
            # A search start of -1 leaves the phase of the groups to the burst before
            burst["group_start"] = None if int(fields[20]) < 0 else int(fields[20]) - burst["first_index"]
        if len(fields) >= 22:
            burst["max_depth"] = int(fields[21])
        if len(fields) >= 23:
            burst["rotation"] = int(fields[22])
        burst["data"] = list(bytes.fromhex(lines[index + 1].strip()))
        burst["samples"] = lines[index + 2].strip()
        burst["run"] = directory
        bursts[burst["id"]] = burst
    rotations = os.path.join(directory, "rotations.txt")
    if os.path.exists(rotations):
        with open(rotations) as handle:
            for line in handle:
                fields = line.split()
                if fields:
                    bursts[int(fields[0])]["rtl_rotation"] = int(fields[2])
    with open(os.path.join(directory, "per_results.txt")) as handle:
        for line in handle:
            fields = line.split()
            if fields:
                bursts[int(fields[0])]["rtl"] = int(fields[1])
                bursts[int(fields[0])]["rtl_toa"] = float(fields[2])
                if len(fields) > 3:
                    bursts[int(fields[0])]["rtl_header"] = int(fields[3])
    missing = [b for b in bursts.values() if "rtl" not in b]
    if missing:
        raise SystemExit(f"FAIL per: {directory} has {len(missing)} bursts without a block outcome")
    return list(bursts.values())


def header_kept(burst, word):
    """The decoded header names the sent code. The spare bits are not dumped, so they are not
    compared."""
    return (word >> 29 == burst["rate"] and (word >> 28) & 1 == burst["rs_code"]
            and (word >> 20) & 0xFF == burst["kprime"] and ((word >> 17) & 7) + 1 == burst["depth"])


def model_outcome(burst, group_start=0, ends=None):
    """Outcome, TOA error in 1/64 symbol, whether the header was kept and the report, for the
    floating-point receiver. A stretch may hold failed bursts ahead of the dumped one, whose
    reports are passed over."""
    samples = read_samples(burst["samples"])
    reports = bdm_receiver.receive_all(samples, burst["threshold"], burst["acq_bins"], burst["uw"],
                                       burst.get("max_depth", 8), burst.get("window"), group_start, ends=ends)
    errors = [16.0 * burst["first_index"] + report["toa"] - burst["toa_true"] for report in reports]
    matched = [(report, error) for report, error in zip(reports, errors) if abs(error) <= TOA_WINDOW]
    if not matched:
        return NO_REPORT, None, False, None
    report, error = matched[0]
    kept = report["status"] != "hdr_fail" and header_kept(burst, report["header"])
    if report["status"] != "ok":
        return bdm_receiver.STATUS_NAMES.index(report["status"]), error, kept, report
    return (0 if report["bytes"] == burst["data"] else BAD_PAYLOAD), error, kept, report


def model_chain(chain):
    """Outcomes of consecutive bursts of one channel. A burst whose group phase the bench left
    open starts its groups where the receiver's search of the stretch before it stopped."""
    results = []
    stop = 0
    for burst in chain:
        start = burst.get("group_start", 0)
        if start is None:
            start = stop - burst["first_index"]
        ends = []
        results.append(model_outcome(burst, start, ends))
        stop = burst["first_index"] + ends[0]
    return results


def run_model(bursts, processes):
    chains = []
    for burst in sorted(bursts, key=lambda b: (b["run"], b["channel"], b["first_index"])):
        previous = chains[-1][-1] if chains else None
        if (burst.get("group_start", 0) is None and previous is not None and previous["run"] == burst["run"]
                and previous["channel"] == burst["channel"]):
            chains[-1].append(burst)
        else:
            chains.append([burst])
    with Pool(processes) as pool:
        outcomes = pool.map(model_chain, chains, chunksize=1 if len(chains) < 4 * processes else 4)
    results = {(b["run"], b["id"]): result for chain, chain_results in zip(chains, outcomes)
               for b, result in zip(chain, chain_results)}
    for burst in bursts:
        outcome, error, kept, report = results[(burst["run"], burst["id"])]
        burst["model"] = outcome
        burst["model_toa"] = error
        burst["model_header"] = kept
        burst["model_report"] = report


def crossing(points):
    """Es/N0 in dB where a logistic curve fitted to (Es/N0, failures, bursts) by maximum
    likelihood passes the target PER, or None if the points do not bracket it."""
    esn0 = np.array([p[0] for p in points])
    failures = np.array([p[1] for p in points], dtype=float)
    count = np.array([p[2] for p in points], dtype=float)
    rate = failures / count
    if not (rate > TARGET_PER).any() or not (rate <= TARGET_PER).any():
        return None
    centres = np.arange(esn0.min() - 3.0, esn0.max() + 3.0, 0.01)
    widths = np.exp(np.linspace(np.log(0.02), np.log(3.0), 120))
    centre, width = np.meshgrid(centres, widths, indexing="ij")
    argument = (esn0[None, None, :] - centre[..., None]) / width[..., None]
    log_fail = -np.logaddexp(0.0, argument)
    log_pass = -np.logaddexp(0.0, -argument)
    likelihood = (failures * log_fail + (count - failures) * log_pass).sum(axis=-1)
    best = np.unravel_index(np.argmax(likelihood), likelihood.shape)
    return centres[best[0]] + widths[best[1]] * np.log(1.0 / TARGET_PER - 1.0)


def table(rows, header):
    widths = [max(len(str(row[c])) for row in rows + [header]) for c in range(len(header))]
    rule = "  ".join("=" * w for w in widths)
    lines = [rule, "  ".join(str(h).ljust(w) for h, w in zip(header, widths)), rule]
    lines += ["  ".join(str(v).ljust(w) for v, w in zip(row, widths)) for row in rows]
    return "\n".join(lines + [rule])


def agreement(bursts):
    both = sum(b["rtl"] != 0 and b["model"] != 0 for b in bursts)
    rtl_only = sum(b["rtl"] != 0 and b["model"] == 0 for b in bursts)
    model_only = sum(b["rtl"] == 0 and b["model"] != 0 for b in bursts)
    return both, rtl_only, model_only


def outside(groups, side):
    """Where the crossing lies when the points do not bracket it."""
    rates = [sum(b[side] != 0 for b in group) / len(group) for _, group in groups]
    if min(rates) > TARGET_PER:
        return f"above {groups[-1][0]:.2f}"
    return f"below {groups[0][0]:.2f}"


def breakdown(bursts, side):
    counts = [sum(b[side] == outcome for b in bursts) for outcome in range(len(OUTCOMES))]
    return ", ".join(f"{count} {OUTCOMES[outcome]}" for outcome, count in enumerate(counts) if outcome and count) or "-"


def compare_per(bursts, output):
    points = {}
    for burst in bursts:
        points.setdefault((burst["rate"], burst["esn0_qdb"]), []).append(burst)
    rows = []
    for (rate, qdb), group in sorted(points.items()):
        both, rtl_only, model_only = agreement(group)
        rows.append((model.RATE_LABEL[rate], f"{qdb / 4:.2f}", len(group), both + rtl_only, both + model_only,
                     rtl_only, model_only, breakdown(group, "rtl"), breakdown(group, "model")))
    lines = ["Packet error rate per point", "",
             table(rows, ("Rate", "Es/N0 dB", "Bursts", "Block fails", "Model fails", "Block only",
                          "Model only", "Block outcomes", "Model outcomes")), ""]
    summary = []
    verdict = True
    for rate in range(5):
        groups = [(qdb / 4.0, group) for (r, qdb), group in sorted(points.items()) if r == rate]
        if not groups:
            continue
        rtl = crossing([(e, sum(b["rtl"] != 0 for b in g), len(g)) for e, g in groups])
        ours = crossing([(e, sum(b["model"] != 0 for b in g), len(g)) for e, g in groups])
        if rtl is None or ours is None:
            verdict = False
            summary.append((model.RATE_LABEL[rate], outside(groups, "rtl") if rtl is None else f"{rtl:.2f}",
                            outside(groups, "model") if ours is None else f"{ours:.2f}", "not bracketed"))
            continue
        difference = rtl - ours
        verdict &= abs(difference) <= TARGET_DB
        summary.append((model.RATE_LABEL[rate], f"{rtl:.2f}", f"{ours:.2f}", f"{difference:+.2f}"))
    lines += ["1 % PER crossing", "", table(summary, ("Rate", "Block dB", "Model dB", "Difference dB"))]
    text = "\n".join(lines)
    print(text)
    if output:
        with open(output, "w") as handle:
            handle.write(text + "\n")
    if not summary:
        verdict = False
    return verdict


def compare_counts(bursts, label):
    """Failure counts of the block against the model on the same bursts. The block may fail a
    burst the model decodes now and then, but not much more often than the model fails."""
    both, rtl_only, model_only = agreement(bursts)
    rtl = both + rtl_only
    ours = both + model_only
    limit = 2 * ours + 2
    print(f"{label}: {len(bursts)} bursts, block {rtl} failed, model {ours} failed, {rtl_only} only by the block, "
          f"{model_only} only by the model (limit {limit})")
    toa = [(b["rtl_toa"], b["model_toa"]) for b in bursts if b["rtl"] != NO_REPORT and b["model_toa"] is not None]
    if toa:
        toa = np.array(toa)
        print(f"TOA error in 1/64 symbol over {len(toa)} bursts: block RMS {np.sqrt(np.mean(toa[:, 0] ** 2)):.2f}, "
              f"model RMS {np.sqrt(np.mean(toa[:, 1] ** 2)):.2f}, "
              f"RMS difference {np.sqrt(np.mean((toa[:, 0] - toa[:, 1]) ** 2)):.2f}")
    late_headers(bursts)
    for burst in bursts:
        if burst["rtl"] != burst["model"]:
            print(f"  burst {burst['id']} rate {burst['rate']} Es/N0 {burst['esn0_qdb'] / 4:.2f} dB "
                  f"f {burst['freq_micro']} ppm timing {burst['timing_step']}: block {OUTCOMES[burst['rtl']]}, "
                  f"model {OUTCOMES[burst['model']]}")
    return len(bursts) > 0 and rtl <= limit


def window_offset(burst):
    """Symbols from the preamble start to the window's opening, None for a free-running search."""
    if "window" not in burst:
        return None
    return burst["window"][0] / 4.0 - burst["lead"]


def late_headers(bursts):
    """Lost headers of windows opening late in the preamble against those opening on time, for
    the block and the model alike."""
    windowed = [b for b in bursts if window_offset(b) is not None and "rtl_header" in b]
    late = [b for b in windowed if window_offset(b) > LAST_ON_TIME]
    early = [b for b in windowed if window_offset(b) <= LAST_ON_TIME]
    if not late or not early:
        return
    for side, key in (("block", "rtl_header"), ("model", "model_header")):
        print(f"Headers lost by the {side}: {sum(not b[key] for b in late)} of {len(late)} in late windows, "
              f"{sum(not b[key] for b in early)} of {len(early)} in on-time windows")


def esn0_within(burst, reading):
    level = burst["esn0_qdb"] / 4.0
    if burst["noise_free"] or level > 20.0:
        return reading >= 18.0
    return abs(reading - level) <= 1.5


def window_kind(burst):
    if "window" not in burst or burst["window"][1] is None:
        return "free-running"
    return "late" if window_offset(burst) > LAST_ON_TIME else "on time"


def compare_esn0(bursts):
    """The receiver's Es/N0 reading of every report above 4 dB against the Interface's limit, by
    kind of window. A truncated report's reading is free. The error statistics cover the bursts
    sent at 20 dB or less, whose limit is a tolerance."""
    reports = {}
    errors = {}
    outside = {}
    misses = []
    for burst in bursts:
        report = burst["model_report"]
        if report is None or report["status"] == "truncated":
            continue
        if not burst["noise_free"] and burst["esn0_qdb"] <= 16:
            continue
        kind = window_kind(burst)
        reports[kind] = reports.get(kind, 0) + 1
        if not burst["noise_free"] and burst["esn0_qdb"] <= 80:
            errors.setdefault(kind, []).append(report["esn0"] - burst["esn0_qdb"] / 4.0)
        if not esn0_within(burst, report["esn0"]):
            outside[kind] = outside.get(kind, 0) + 1
            misses.append(burst)
    rows = []
    for kind in sorted(reports):
        spread = np.array(errors.get(kind, [np.nan]))
        rows.append((kind, reports[kind], outside.get(kind, 0), f"{spread.mean():+.2f}", f"{spread.min():+.2f}",
                     f"{spread.max():+.2f}"))
    print(table(rows, ("Window", "Reports", "Outside", "Mean error dB", "Lowest", "Highest")))
    for burst in misses:
        kind = window_kind(burst)
        place = f"{window_offset(burst):.0f} symbols into the preamble" if kind != "free-running" else kind
        level = "noise-free" if burst["noise_free"] else f"{burst['esn0_qdb'] / 4:.2f} dB"
        report = burst["model_report"]
        print(f"  burst {burst['id']} ch {burst['channel']} rate {burst['rate']} k' {burst['kprime']} {level} "
              f"f {burst['freq_micro']} ppm, window {place}: {report['status']}, read {report['esn0']:.2f} dB")
    return bool(reports) and not misses


def rotation_span(burst):
    """Windows that load the preamble estimate, that miss it, and that meet the first UW chips in
    the tracked symbols"""
    kind = window_kind(burst)
    if kind != "late":
        return kind
    return "25 to 104 symbols" if window_offset(burst) < 105 else "105 to 119 symbols"


def compare_rotation(bursts):
    """The rotation that the receiver and the block report against the one sent, by kind of
    window, on the bursts whose dump names the rotation sent."""
    sent = [b for b in bursts if "rotation" in b]
    rows = []
    for kind in sorted({rotation_span(b) for b in sent}):
        group = [b for b in sent if rotation_span(b) == kind]
        model_reports = [b for b in group if b["model_report"] is not None]
        model_wrong = sum(b["model_report"]["rotation"] != b["rotation"] for b in model_reports)
        block_reports = [b for b in group if b.get("rtl_rotation", -1) >= 0]
        block_wrong = sum(b["rtl_rotation"] != b["rotation"] for b in block_reports)
        rows.append((kind, len(group), len(model_reports), model_wrong, len(block_reports), block_wrong))
    print(table(rows, ("Window", "Bursts", "Model reports", "Model another r", "Block reports", "Block another r")))
    wrong = False
    for burst in sent:
        report = burst["model_report"]
        model_read = None if report is None else report["rotation"]
        block_read = burst.get("rtl_rotation")
        if model_read == burst["rotation"] and block_read in (None, -1, burst["rotation"]):
            continue
        wrong |= model_read != burst["rotation"]
        print(f"  burst {burst['id']} ch {burst['channel']} {burst['esn0_qdb'] / 4:.2f} dB f {burst['freq_micro']} ppm "
              f"window {window_offset(burst):.0f} symbols in: sent r = {burst['rotation']}, model "
              f"{'no report' if model_read is None else model_read}, block {block_read}")
    return bool(sent) and not wrong


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("mode", choices=["per", "counts", "esn0", "rotation"])
    parser.add_argument("runs", nargs="+", help="test directories holding per_bursts.txt and per_results.txt")
    parser.add_argument("--out", help="file for the PER tables")
    parser.add_argument("--noisy-only", action="store_true", help="counts: only bursts with noise below 10 dB")
    parser.add_argument("--processes", type=int, default=3)
    args = parser.parse_args()
    bursts = [burst for run in args.runs for burst in read_run(run)]
    if args.noisy_only:
        bursts = [b for b in bursts if not b["noise_free"] and b["esn0_qdb"] < 40]
    if not bursts:
        print("FAIL per: no bursts to compare")
        return 1
    run_model(bursts, args.processes)
    if args.mode == "per":
        passed = compare_per(bursts, args.out)
    elif args.mode == "esn0":
        passed = compare_esn0(bursts)
    elif args.mode == "rotation":
        passed = compare_rotation(bursts)
    else:
        passed = compare_counts(bursts, " ".join(args.runs))
    verdicts = {"esn0": "receiver Es/N0 within the limit", "rotation": "receiver rotation as sent"}
    verdict = verdicts.get(args.mode, f"model comparison {args.mode}")
    print(f"{'PASS' if passed else 'FAIL'} {verdict}")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
