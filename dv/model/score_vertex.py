#!/usr/bin/env python3
# Scoring of the vertex finder on vertex-mode events

import math
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import score  # noqa: E402
from otf_model import kfupd, pvfind  # noqa: E402

# Targets of the vertex finder
AGREE_FRACTION = 0.99
AGREE_OF_CORE = 0.10
CORE_WINDOW_MM = 1.0
TRUTH_WINDOW_MM = 1.0
TRUTH_FRACTION = 0.95
FLAG_NO_VERTEX = 13
TRAILER_MASK = (1 << 128) - 1


def float_vertex(tracks, settings):
    """Float version of the search: (found, z0 in mm, weight sum, tracks) from (z0 mm, q/pT) pairs.

    The bins, weights, window and minimum are those of the unit, with exact sums and no saturation.
    """
    shift, window, min_sum, weights = pvfind.check_settings(settings)
    width = float(1 << shift)
    weight = [0] * pvfind.BINS
    members = [[] for _ in range(pvfind.BINS)]
    for z0, qopt in tracks:
        low = math.floor(64.0 * z0 / width)
        if not -pvfind.CENTRE <= low < pvfind.BINS - pvfind.CENTRE:
            continue
        w = weights[min(pvfind.BUCKETS - 1, math.floor(32.0 * abs(qopt)))]
        weight[low + pvfind.CENTRE] += w
        members[low + pvfind.CENTRE].append((w, z0))

    # Take the first window with the largest exact sum
    best = -1
    first = 0
    for index in range(pvfind.BINS - window + 1):
        total = sum(weight[index:index + window])
        if total > best:
            best, first = total, index
    if best == 0:
        return False, 0.0, 0, 0
    inside = [item for b in range(first, first + window) for item in members[b]]
    mean = sum(w * z0 for w, z0 in inside) / best
    return best >= min_sum, mean, best, len(inside)


def read_expected(folder):
    """Expected trailers of expect.vec as (value, mask) in output order."""
    path = os.path.join(folder, "expect.vec")
    if not os.path.exists(path):
        raise SystemExit("score_vertex: no expect.vec in {}".format(folder))
    out = []
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if parts and parts[0] == "T":
                out.append((int(parts[1], 16), TRAILER_MASK))
            elif parts and parts[0] == "M":
                out.append((int(parts[1], 16), int(parts[2], 16)))
    return out


def trailer_check(words, expected):
    """Count the output trailers that differ from the model under its masks, matched by tag."""
    sent = [word for _, kind, word in words if kind == "T"]
    position = 0
    differ = 0
    for word in sent:
        tag = (word >> 119) & 0xFF
        while position < len(expected) and (expected[position][0] >> 119) & 0xFF != tag:
            position += 1
        if position == len(expected):
            differ += 1
            continue
        value, mask = expected[position]
        position += 1
        differ += (word & mask) != (value & mask)
    return len(sent), differ


def event_tracks(event, hits, records, fit_d0):
    """(z0, q/pT) of the float fit of every sent track without sat, or None if one cannot be fitted."""
    out = []
    for _, params in event["tracks"]:
        if params["sat"]:
            continue
        record = records.get(str(params["cand"]))
        if record is None:
            return None
        result, _ = score.reference_fit(hits, record, fit_d0)
        if result is None:
            return None
        exported = result.export()
        out.append((exported["z0"], exported["qopt"]))
    return out


def main():
    if len(sys.argv) != 2:
        raise SystemExit("usage: score_vertex.py <run dir>")
    folder = sys.argv[1]
    fit_d0 = kfupd.build_fit_d0()
    print("score_vertex: reading {}, FIT_D0 = {}".format(folder, int(fit_d0)))
    print("score_vertex: the float vertex is the search with exact sums over the float64 fits of the sent "
          "tracks without sat, with the bins, weights, window and minimum of the event's bank")
    words, markers, truth = score.read_run(folder)
    out_events = score.split_events(words)
    pairs, missing = score.align_events(out_events, truth["events"])
    entries = score.align_entries([event for event, _ in pairs], score.read_track_hits(folder))
    generated = len(truth["events"])
    print("score_vertex: {} output events, {} generated, {} without a trailer".format(
        len(out_events), generated, missing))
    if any("hard_scatter_z" not in event for event in truth["events"]):
        raise SystemExit("score_vertex: truth.json has no hard-scatter z, build the case in vertex mode")

    # Find the float vertex of every output event
    table = {int(k): int(v, 16) for k, v in truth["table"].items()}
    rows_in = []
    unfitted = 0
    for number, (event, truth_event) in enumerate(pairs):
        trailer = event["trailer"]
        entry = entries[number]
        if entry is None or "vertex_settings" not in entry:
            raise SystemExit("score_vertex: hits.json has no vertex settings for tag {}".format(trailer["tag"]))
        hits = score.EventHits(truth_event, table, truth["sector_phi_code"])
        tracks = event_tracks(event, hits, entry["tracks"], fit_d0)
        rtl_found = not trailer["flags"] >> FLAG_NO_VERTEX & 1
        if tracks is None:
            unfitted += 1
            flt = None
        else:
            flt = float_vertex(tracks, entry["vertex_settings"])
        rows_in.append({"rtl_found": rtl_found, "rtl_z": trailer["vtx_z0"], "float": flt,
                        "true_z": truth_event["hard_scatter_z"]})
        if number % 200 == 0:
            print("score_vertex: event {} of {}".format(number, len(pairs)))
    if unfitted:
        print("score_vertex: {} events with a sent track that has no float fit, counted as failures".format(
            unfitted))

    # Compare the RTL with the float version
    differ = sum(1 for r in rows_in if r["float"] is None or r["float"][0] != r["rtl_found"])
    both = [r for r in rows_in if r["float"] is not None and r["float"][0] and r["rtl_found"]]
    errors = np.array([r["float"][1] - r["true_z"] for r in rows_in if r["float"] is not None and r["float"][0]])
    core = errors[np.abs(errors) < CORE_WINDOW_MM]
    resolution = float(np.sqrt(np.mean(core ** 2))) if len(core) else 0.0
    gaps = np.array([abs(r["rtl_z"] - r["float"][1]) for r in both])
    close = float(np.mean(gaps < AGREE_OF_CORE * resolution)) if len(gaps) else 0.0
    near = sum(1 for r in rows_in if r["rtl_found"] and abs(r["rtl_z"] - r["true_z"]) < TRUTH_WINDOW_MM)
    near_float = sum(1 for r in rows_in if r["float"] is not None and r["float"][0]
                     and abs(r["float"][1] - r["true_z"]) < TRUTH_WINDOW_MM)
    print("score_vertex: {} events with an RTL vertex, {} with a float vertex, {} with both".format(
        sum(r["rtl_found"] for r in rows_in), len(errors), len(both)))
    if len(core):
        print("score_vertex: float vertex within {} mm of the hard scatter in {} events, core RMS {:.4f} mm, "
              "RMS of all {:.3f} mm".format(CORE_WINDOW_MM, len(core), resolution,
                                           float(np.sqrt(np.mean(errors ** 2)))))
    if len(gaps):
        print("score_vertex: RTL minus float vertex RMS {:.4f} mm, 99th percentile {:.4f} mm, largest {:.3f} mm"
              .format(float(np.sqrt(np.mean(gaps ** 2))), float(np.percentile(gaps, 99)), float(gaps.max())))
    print("score_vertex: float vertex within {} mm of the hard scatter in {:.2%} of events".format(
        TRUTH_WINDOW_MM, near_float / generated if generated else 0.0))

    rows = []
    rows.append(("vertex events", "same events as the float version",
                 "{} of {} events differ".format(differ, len(rows_in)),
                 differ == 0 and missing == 0 and len(rows_in) > 0))
    rows.append(("vertex accuracy", ">= 99% within 10% of core RMS",
                 "{:.2%} (core RMS {:.4f} mm)".format(close, resolution),
                 close >= AGREE_FRACTION and len(gaps) > 0 and resolution > 0))
    fraction = near / generated if generated else 0.0
    rows.append(("vertex truth", ">= 95% within 1 mm of hard scatter",
                 "{:.2%} ({} of {})".format(fraction, near, generated),
                 fraction >= TRUTH_FRACTION and generated > 0))
    sent, wrong = trailer_check(words, read_expected(folder))
    rows.append(("trailers", "bit-exact with the model", "{} of {} differ".format(wrong, sent),
                 wrong == 0 and sent > 0))
    rows += score.timing_rows(out_events, markers, missing)
    score.print_table(rows)
    failed = [r[0] for r in rows if not r[3]]
    if failed:
        print("SCORE FAILED: {}".format(", ".join(failed)))
        sys.exit(1)
    print("SCORE PASSED")


if __name__ == "__main__":
    main()
