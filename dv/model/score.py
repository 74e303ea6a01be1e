#!/usr/bin/env python3
# Scoring of a top-level run against the requirements' targets

import json
import math
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import floatfit  # noqa: E402
import otf_gen as gen  # noqa: E402
from otf_model import kfupd  # noqa: E402

QOPT_LSB = 2.0 ** -16
PHI_LSB = 2.0 ** -17
COT_LSB = 2.0 ** -14
Z0_LSB = 2.0 ** -6
D0_LSB = 2.0 ** -10
CHI2_LSB = 2.0 ** -6
FLAG_LINK_FULL = 0
FLAG_HIT_CAP = 1
FLAG_DROPPED = 10

# Targets of the requirements
ACCURACY_FRACTION = 0.99
ACCURACY_OF_RMS = 0.10
CHI2_RELATIVE = 0.05
CHI2_FLOOR_LSB = 2
EFFICIENCY_MIN = 0.97
FAKE_MAX = 0.05
EVENT_PERIOD = 240
LATENCY_MAX = 1440

# Calibration report
ETA_BINS = (0.0, 0.25, 0.5, 0.75, 1.0)


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def decode_track(word):
    return {
        "cand": (word >> 120) & 0x7F,
        "overlap": (word >> 117) & 1,
        "sat": (word >> 116) & 1,
        "layer_mask": (word >> 110) & 0x3F,
        "chi2_rz": ((word >> 96) & 0x3FFF) * CHI2_LSB,
        "chi2_rphi": ((word >> 82) & 0x3FFF) * CHI2_LSB,
        "d0": signed(word >> 66, 16) * D0_LSB,
        "z0": signed(word >> 50, 16) * Z0_LSB,
        "cot_theta": signed(word >> 34, 16) * COT_LSB,
        "phi0": signed(word >> 16, 18) * PHI_LSB,
        "qopt": signed(word, 16) * QOPT_LSB,
    }


def decode_trailer(word):
    return {
        "tag": (word >> 119) & 0xFF,
        "track_count": (word >> 111) & 0xFF,
        "cand_count": (word >> 103) & 0xFF,
        "hit_count": (word >> 91) & 0xFFF,
        "bank": (word >> 90) & 1,
        "flags": (word >> 74) & 0xFFFF,
        "vtx_z0": signed(word >> 46, 16) * Z0_LSB,
        "vtx_sum": (word >> 34) & 0xFFF,
        "vtx_tracks": (word >> 26) & 0xFF,
    }


# Run files


def read_run(folder):
    words = []
    markers = [[] for _ in range(gen.NUM_LINKS)]
    with open(os.path.join(folder, "out.txt")) as handle:
        for line in handle:
            parts = line.split()
            if len(parts) < 3:
                continue
            edge = int(parts[0])
            if parts[1] in ("K", "T"):
                words.append((edge, parts[1], int(parts[2], 16)))
            elif parts[1] == "E":
                markers[int(parts[2])].append((edge, int(parts[3], 16), int(parts[4])))
    with open(os.path.join(folder, "truth.json")) as handle:
        truth = json.load(handle)
    return words, markers, truth


def split_events(words):
    events = []
    tracks = []
    for edge, kind, word in words:
        if kind == "K":
            tracks.append((edge, decode_track(word)))
        else:
            events.append({"edge": edge, "trailer": decode_trailer(word), "tracks": tracks})
            tracks = []
    return events


def align_events(out_events, truth_events):
    """Pair output events with generated events in order, by tag."""
    pairs = []
    missing = 0
    k = 0
    for event in out_events:
        while k < len(truth_events) and truth_events[k]["tag"] != event["trailer"]["tag"]:
            k += 1
            missing += 1
        if k == len(truth_events):
            break
        pairs.append((event, truth_events[k]))
        k += 1
    missing += len(truth_events) - k
    return pairs, missing


def last_hit_edges(out_events, markers):
    """Edge of each output event's last hit, from the marker lines of every link."""
    pointers = [0] * len(markers)
    edges = []
    for event in out_events:
        tag = event["trailer"]["tag"]
        last = None
        marker_last = None
        for link, items in enumerate(markers):
            while pointers[link] < len(items) and items[pointers[link]][1] != tag:
                pointers[link] += 1
            if pointers[link] == len(items):
                continue
            edge, _, hit_edge = items[pointers[link]]
            pointers[link] += 1
            marker_last = edge if marker_last is None else max(marker_last, edge)
            if hit_edge >= 0:
                last = hit_edge if last is None else max(last, hit_edge)
        edges.append(last if last is not None else marker_last)
    return edges


def read_track_hits(folder):
    path = os.path.join(folder, "hits.json")
    if not os.path.exists(path):
        raise SystemExit("score: no hits.json in {}, rebuild the case with make_case.py".format(folder))
    with open(path) as handle:
        return json.load(handle)["events"]


def align_entries(out_events, hit_events):
    """hits.json entry of each output event, paired in order by tag, or None."""
    out = []
    k = 0
    for event in out_events:
        tag = event["trailer"]["tag"]
        while k < len(hit_events) and hit_events[k]["tag"] != tag:
            k += 1
        out.append(hit_events[k] if k < len(hit_events) else None)
        k += 1
    return out


def align_hits(out_events, hit_events):
    """Model hit record of each output event, paired in order by tag."""
    return [entry["tracks"] if entry is not None else {} for entry in align_entries(out_events, hit_events)]


def refit_report(folder, words):
    """Print the refits per event from the model and the refitted tracks kept in the output."""
    kept = []
    count = 0
    for _, kind, word in words:
        if kind == "K":
            count += (word >> 118) & 1
        else:
            kept.append(count)
            count = 0
    path = os.path.join(folder, "refits.json")
    if not os.path.exists(path):
        print("score: no refits.json, refits per event not reported")
        return
    with open(path) as handle:
        model = json.load(handle)
    if not model["hit_drop_refit"]:
        print("score: built without the refit")
        return
    refits = [item[1] for item in model["events"]]
    if not refits or not kept:
        return
    print("score: refits per event {:.2f} (maximum {}), discarded again {:.2f}, kept in the output "
          "{:.2f} (maximum {})".format(sum(refits) / len(refits), max(refits),
                                       sum(item[2] for item in model["events"]) / len(refits),
                                       sum(kept) / len(kept), max(kept)))


# Hit choice and matching


class EventHits:
    """Hits of one event in lane order, converted as the geometry unit does."""

    def __init__(self, truth_event, table, sector_phi_code):
        by_link = [[] for _ in range(gen.NUM_LINKS)]
        for hit in truth_event["hits"]:
            by_link[hit[2]].append(hit)
        self.points = []
        self.track = []
        lanes = []
        for layer in range(gen.NUM_LAYERS):
            first = sorted(by_link[2 * layer], key=lambda h: h[3])
            second = sorted(by_link[2 * layer + 1], key=lambda h: h[3])
            merged = []
            for k in range(max(len(first), len(second))):
                merged += first[k:k + 1] + second[k:k + 1]
            lanes.append(list(range(len(self.points), len(self.points) + len(merged))))
            for hit in merged:
                entry = table[hit[7]]
                self.points.append(floatfit.convert_hit(entry, layer, hit[8], hit[9], hit[10],
                                                        sector_phi_code))
                self.track.append(hit[0])

        # Number the hits in lockstep lane order, as ingress gives hit_idx
        self.by_index = {}
        for position in range(max(len(lane) for lane in lanes)):
            for lane in lanes:
                if position < len(lane):
                    self.by_index[len(self.by_index)] = lane[position]

    def layer_hits(self, layer):
        return [[k for k, p in enumerate(self.points) if p.layer == layer]]


def reference_fit(hits, record, fit_d0):
    """Float fit of the hits the model chose for the track, from its bin's seed in its layer order.

    Returns (fit, hits), or (None, hits) when a hit index does not give the model's position.
    """
    chosen = []
    agree = True
    for layer, item in enumerate(record["hits"]):
        if item is None:
            continue
        k = hits.by_index.get(item[0])
        if k is None:
            return None, chosen
        point = hits.points[k]
        agree = agree and point.layer == layer and [point.r, point.phi, point.z] == item[1:]
        chosen.append(k)
    if not agree:
        return None, chosen
    result = floatfit.fit(record["col"], record["row"], [hits.points[k] for k in chosen],
                          record["order"], fit_d0)
    return result, chosen


def match_track(hits, chosen):
    ids = [int(hits.track[k]) for k in chosen if hits.track[k] >= 0]
    if not ids:
        return -1
    best = max(set(ids), key=ids.count)
    return best if ids.count(best) >= max(len(chosen) - 1, 4) else -1


def reconstructable(truth_event, sector_phi):
    layers = {}
    for hit in truth_event["hits"]:
        if hit[0] >= 0:
            layers.setdefault(hit[0], set()).add(hit[1])
    out = set()
    for track in truth_event["tracks"]:
        track_id, qopt, phit = track[0], track[1], track[6]
        in_sector = abs(gen.wrap(phit - sector_phi)) < 0.5 * gen.SECTOR_WIDTH
        if 1.0 / abs(qopt) >= gen.PT_THRESHOLD and len(layers.get(track_id, ())) >= 5 and in_sector:
            out.add(track_id)
    return out


# Report


def verdict(ok):
    if ok is None:
        return "REPORT"
    return "PASS" if ok else "FAIL"


def print_table(rows):
    width = max(len(r[0]) for r in rows)
    print("{:<{w}}  {:<34}  {:<30}  {}".format("target", "requirement", "measured", "result", w=width))
    for name, requirement, measured, ok in rows:
        print("{:<{w}}  {:<34}  {:<30}  {}".format(name, requirement, measured, verdict(ok), w=width))


def print_calibration(records, fit_d0):
    """Mean chi-square per degree of freedom of matched tracks in bins of true |eta|."""
    fitted_rphi = 3 if fit_d0 else 2
    print("score: chi-square per degree of freedom of matched tracks, {} r-phi and 2 r-z parameters"
          .format(fitted_rphi))
    print("{:<12}  {:>6}  {:>10}  {:>10}  {:>10}  {:>10}".format(
        "|eta|", "tracks", "r-phi RTL", "r-phi float", "r-z RTL", "r-z float"))
    for low, high in zip(ETA_BINS[:-1], ETA_BINS[1:]):
        rows = [r for r in records if low <= r["eta"] < high or (high == ETA_BINS[-1] and r["eta"] >= high)]
        sums = [0.0] * 4
        count = 0
        for r in rows:
            ndf_rphi = r["layers"] - fitted_rphi
            ndf_rz = r["layers"] - 2
            if ndf_rphi < 1:
                continue
            count += 1
            sums[0] += r["chi2_rphi"] / ndf_rphi
            sums[1] += r["float_rphi"] / ndf_rphi
            sums[2] += r["chi2_rz"] / ndf_rz
            sums[3] += r["float_rz"] / ndf_rz
        means = ["{:>10.3f}".format(v / count) if count else "{:>10}".format("-") for v in sums]
        print("{:<12}  {:>6}  {}".format("{:.2f} - {:.2f}".format(low, high), count, "  ".join(means)))


def timing_rows(out_events, markers, missing):
    """Throughput and latency rows of the report."""
    rows = []
    dropped = sum(1 for e in out_events if (e["trailer"]["flags"] >> FLAG_DROPPED) & 1)
    overflow = sum(1 for e in out_events if e["trailer"]["flags"] & ((1 << FLAG_LINK_FULL) | (1 << FLAG_HIT_CAP)))
    last_hits = last_hit_edges(out_events, markers)
    latencies = []
    track_latencies = []
    for event, last_hit in zip(out_events, last_hits):
        if last_hit is None:
            continue
        latencies.append(event["edge"] - last_hit)
        if event["tracks"]:
            track_latencies.append(event["tracks"][-1][0] - last_hit)
    period = float(np.median(np.diff([e for e in last_hits if e is not None]))) if len(last_hits) > 1 else 0.0
    rows.append(("throughput", "1 event / 240 cycles, no drops",
                 "period {:.0f}, {} dropped, {} lost, {} cut".format(period, dropped, missing, overflow),
                 dropped == 0 and missing == 0 and overflow == 0 and 0 < period <= EVENT_PERIOD))
    worst = max(latencies) if latencies else -1
    worst_track = max(track_latencies) if track_latencies else -1
    rows.append(("latency", "last track <= 1440 cycles",
                 "max {} (trailer), {} (track)".format(worst, worst_track),
                 0 <= worst <= LATENCY_MAX))
    if latencies:
        print("score: latency mean {:.0f}, 99th percentile {:.0f} cycles".format(
            float(np.mean(latencies)), float(np.percentile(latencies, 99))))
    return rows


def main():
    if len(sys.argv) != 2:
        raise SystemExit("usage: score.py <run dir>")
    folder = sys.argv[1]
    fit_d0 = kfupd.build_fit_d0()
    print("score: reading {}, FIT_D0 = {}".format(folder, int(fit_d0)))
    print("score: the float reference of a track is the float64 fit of exactly the hits the model chose "
          "for it (hits.json), seeded from its bin in its layer order, without the dropped layer after a refit")
    words, markers, truth = read_run(folder)
    sector_phi = truth["sector_phi"]
    out_events = split_events(words)
    pairs, missing = align_events(out_events, truth["events"])
    track_hits = align_hits([event for event, _ in pairs], read_track_hits(folder))
    refit_report(folder, words)
    print("score: {} output events, {} generated, {} without a trailer".format(
        len(out_events), len(truth["events"]), missing))

    # Finding, and the float fit of every matched track on its own hits
    table = {int(k): int(v, 16) for k, v in truth["table"].items()}
    generated = found = 0
    tracks_out = fakes = duplicates = unfitted = 0
    names = ("qopt", "phi0", "cot_theta", "z0") + (("d0",) if fit_d0 else ())
    truth_index = {"qopt": 1, "phi0": 2, "cot_theta": 3, "z0": 4, "d0": 5}
    calibration = []
    unrecorded = 0
    rtl = {n: [] for n in names}
    flt = {n: [] for n in names}
    tru = {n: [] for n in names}
    chi2_ok = []
    for number, (event, truth_event) in enumerate(pairs):
        hits = EventHits(truth_event, table, truth["sector_phi_code"])
        targets = reconstructable(truth_event, sector_phi)
        true_by_id = {t[0]: t for t in truth_event["tracks"]}
        seen = set()
        for _, params in event["tracks"]:
            tracks_out += 1
            record = track_hits[number].get(str(params["cand"]))
            if record is None:
                unrecorded += 1
                fakes += 1
                continue
            result, chosen = reference_fit(hits, record, fit_d0)
            unfitted += result is None
            track_id = match_track(hits, chosen)
            if track_id < 0:
                fakes += 1
                continue
            if track_id in seen:
                duplicates += 1
            seen.add(track_id)
            if result is None:
                chi2_ok.append(False)
                for n in names:
                    rtl[n].append(params[n])
                    flt[n].append(math.inf)
                    tru[n].append(0.0)
                continue
            exported = result.export()
            true_track = true_by_id[track_id]
            for n in names:
                rtl[n].append(params[n])
                flt[n].append(exported[n])
                value = true_track[truth_index[n]]
                if n == "phi0":
                    value = gen.wrap(value - sector_phi)
                tru[n].append(value)
            calibration.append({
                "eta": abs(math.asinh(true_track[3])),
                "layers": bin(params["layer_mask"]).count("1"),
                "chi2_rphi": params["chi2_rphi"], "chi2_rz": params["chi2_rz"],
                "float_rphi": result.chi2_rphi, "float_rz": result.chi2_rz,
            })
            ok = True
            for part, value in (("chi2_rphi", result.chi2_rphi), ("chi2_rz", result.chi2_rz)):
                limit = max(CHI2_RELATIVE * abs(value), CHI2_FLOOR_LSB * CHI2_LSB)
                ok = ok and abs(params[part] - value) <= limit
            chi2_ok.append(ok)
        generated += len(targets)
        found += len(targets & seen)
        if number % 200 == 0:
            print("score: event {} of {}".format(number, len(pairs)))
    print("score: a generated track counts when pT >= 3 GeV, it has hits in 5 or more layers "
          "and its phiT lies inside the sector")
    efficiency = found / generated if generated else 0.0
    fake_rate = fakes / tracks_out if tracks_out else 0.0
    matched = chi2_ok
    if unrecorded:
        print("score: {} output tracks with no entry in hits.json, counted as fakes".format(unrecorded))
    if unfitted:
        print("score: {} output tracks whose hit indices do not give the model's hit positions".format(unfitted))

    rows = []
    close_all = np.ones(len(matched), dtype=bool)
    for n in names:
        r = np.array(rtl[n])
        f = np.array(flt[n])
        t = np.array(tru[n])
        diff_ft = np.angle(np.exp(1j * (f - t))) if n == "phi0" else f - t
        finite = np.isfinite(f)
        resolution = float(np.sqrt(np.mean(diff_ft[finite] ** 2))) if finite.any() else 0.0
        close = np.abs(r - f) < ACCURACY_OF_RMS * resolution
        fraction = float(np.mean(close)) if len(close) else 0.0
        # Report d0 by the same rule, outside the targets
        if n == "d0":
            rows.append(("accuracy d0", "no target, same rule reported",
                         "{:.2%} (RMS {:.3g})".format(fraction, resolution), None))
            continue
        close_all &= close
        rows.append(("accuracy " + n, ">= 99% within 10% of RMS",
                     "{:.2%} (RMS {:.3g})".format(fraction, resolution),
                     fraction >= ACCURACY_FRACTION and len(close) > 0))
    fraction = float(np.mean(chi2_ok)) if chi2_ok else 0.0
    rows.append(("accuracy chi2", ">= 99% within 5%", "{:.2%}".format(fraction),
                 fraction >= ACCURACY_FRACTION and len(chi2_ok) > 0))
    fraction = float(np.mean(close_all & np.array(chi2_ok, dtype=bool))) if chi2_ok else 0.0
    rows.append(("accuracy all", ">= 99% of matched tracks", "{:.2%}".format(fraction),
                 fraction >= ACCURACY_FRACTION and len(chi2_ok) > 0))
    rows.append(("efficiency", ">= 97% at pT >= 3 GeV, 5 layers",
                 "{:.2%} ({} of {})".format(efficiency, found, generated),
                 efficiency >= EFFICIENCY_MIN and generated > 0))
    rows.append(("fakes", "<= 5% of output tracks", "{:.2%} ({} of {})".format(fake_rate, fakes, tracks_out),
                 fake_rate <= FAKE_MAX and tracks_out > 0))

    rows += timing_rows(out_events, markers, missing)
    if duplicates:
        print("score: {} output tracks duplicate an earlier match".format(duplicates))

    print_calibration(calibration, fit_d0)
    print_table(rows)
    failed = [r[0] for r in rows if r[3] is not None and not r[3]]
    if failed:
        print("SCORE FAILED: {}".format(", ".join(failed)))
        sys.exit(1)
    print("SCORE PASSED")


if __name__ == "__main__":
    main()
