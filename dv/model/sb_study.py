#!/usr/bin/env python3
# Sideband tolerance study on three-sector generator events

import argparse
import math
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import otf_gen as gen  # noqa: E402
from otf_model import chain, formats as fmt, kfupd, regs  # noqa: E402
from otf_model import sideband as sb  # noqa: E402

QOPT_LSB = 2.0 ** -16
PHI0_LSB = 2.0 ** -17
COT_LSB = 2.0 ** -14
Z0_LSB = 2.0 ** -6
FIELDS = ("qopt", "phi0", "cot_theta", "z0")


def truth_of(word, sector_phi, tracks):
    """Generated track nearest to a fitted one, or None when none is close."""
    track = fmt.TRACK_WORD.unpack(word)
    qopt = track["qopt"] * QOPT_LSB
    phi0 = sector_phi + track["phi0"] * PHI0_LSB
    cot = track["cot_theta"] * COT_LSB
    z0 = track["z0"] * Z0_LSB
    best = None
    for truth in tracks:
        distance = ((gen.wrap(phi0 - truth.phi0) / 2e-3) ** 2 + ((qopt - truth.qopt) / 0.01) ** 2
                    + ((cot - truth.cot_theta) / 0.02) ** 2 + ((z0 - truth.z0) / 2.0) ** 2)
        if best is None or distance < best[0]:
            best = (distance, truth.track_id)
    return best[1] if best is not None and best[0] < 9.0 else None


def sent_tracks(words, side):
    """Beat fields of the tracks a chip sends on one side, as the unit picks them, with their words."""
    out = []
    for word in words:
        track = fmt.TRACK_WORD.unpack(word)
        if track["flag_overlap"] and sb.side_of(track["phi0"]) == side and len(out) < sb.CAP:
            out.append((word, sb.beat_fields(sb.track_beat(word))))
    return out


def chip_words(geometry, events):
    """Track words of each event from the chip's model with the sideband disabled, and every fitted track.

    The fitted tracks include those that select rejects, each as the word that it would have had.
    """
    registers = {regs.SECTOR_PHI: geometry.sector_phi_code}
    streams = [[(1, fmt.marker_beat(events[0].tag - 1))] for _ in range(fmt.NUM_LINKS)]
    for event in events:
        for link in range(fmt.NUM_LINKS):
            streams[link].extend(event.links[link])
    words, model = chain.run(geometry.table, geometry.blk_layer, registers, streams, keep_results=True)
    out = []
    current = []
    for item in words:
        if item[0] == "K":
            current.append(item[1])
        elif item[0] in ("T", "M"):
            out.append(current)
            current = []
    fitted = []
    for result in model.results:
        bank = model.banks[result.record.bank]
        exports = [kfupd.export(track.state, bank) for track in result.tracks]
        fitted.append([fmt.TRACK_WORD.pack(flag_overlap=1, z0=e.z0, cot_theta=e.cot_theta, phi0=e.phi0, qopt=e.qopt)
                       for e in exports])
    return out, fitted


def tolerance_counts(pairs, settings):
    """Duplicates resolved and distinct tracks merged by the one-to-one rule under a set of tolerances."""
    resolved = merged = missed = 0
    for own, other, duplicates in pairs:
        found = sb.one_to_one(list(enumerate([fields for _, fields, _ in own])), [fields for _, fields, _ in other],
                              sb.UPPER, settings)
        matched = set()
        for index, _, neighbour in found:
            truth = own[index][2]
            partner = next(t for _, fields, t in other if fields is neighbour)
            if truth is not None and truth == partner:
                resolved += 1
                matched.add(truth)
            else:
                merged += 1
        missed += len([t for t in duplicates if t not in matched])
    return resolved, merged, missed


def main():
    parser = argparse.ArgumentParser(description="Beat-field differences of the two chips' copies of a track")
    parser.add_argument("--events", type=int, default=200)
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--batch", type=int, default=20)
    args = parser.parse_args()

    geometry = gen.build_geometry(args.seed)
    upper = gen.neighbour_geometry(args.seed, geometry, sb.UPPER)
    lower = gen.neighbour_geometry(args.seed, geometry, sb.LOWER)
    print("sb_study: {} three-sector events, seed {}, own chip at {:.1f} deg and its upper neighbour".format(
        args.events, args.seed, math.degrees(geometry.sector_phi)))

    # Run both chips on the same events in batches
    pairs = []
    differences = {name: [] for name in FIELDS}
    fitted_copies = {name: [] for name in FIELDS}
    counts = {"own": 0, "other": 0, "duplicates": 0, "unmatched": 0}
    for first in range(0, args.events, args.batch):
        count = min(args.batch, args.events - first)
        events = gen.generate_events(geometry, count, args.seed * 1000 + first, neighbours=(lower, upper),
                                     tags=[(first + k) & 0xFF for k in range(count)])
        own_words, own_fitted = chip_words(geometry, events)
        other_words, other_fitted = chip_words(upper, [event.neighbours[sb.UPPER] for event in events])
        for event, own_event, other_event, own_all, other_all in zip(events, own_words, other_words, own_fitted,
                                                                      other_fitted):
            # Copies of one generated track, kept by one chip and fitted by the other
            for mine_word, other_list, theirs_geometry, upward in ((own_event, other_all, upper, True),
                                                                   (other_event, own_all, geometry, False)):
                for word in mine_word:
                    truth = truth_of(word, (geometry if upward else upper).sector_phi, event.tracks)
                    if truth is None:
                        continue
                    for candidate in other_list:
                        if truth_of(candidate, theirs_geometry.sector_phi, event.tracks) != truth:
                            continue
                        a = sb.beat_fields(sb.track_beat(word if upward else candidate))
                        b = sb.beat_fields(sb.track_beat(candidate if upward else word))
                        for name in FIELDS:
                            shift = sb.frame_shift(sb.UPPER) if name == "phi0" else 0
                            fitted_copies[name].append(a[name] - b[name] + shift)
                        break
            own = [(word, fields, truth_of(word, geometry.sector_phi, event.tracks))
                   for word, fields in sent_tracks(own_event, sb.UPPER)]
            other = [(word, fields, truth_of(word, upper.sector_phi, event.tracks))
                     for word, fields in sent_tracks(other_event, sb.LOWER)]
            counts["own"] += len(own)
            counts["other"] += len(other)
            counts["unmatched"] += sum(1 for item in own + other if item[2] is None)
            duplicates = []
            for _, mine, truth in own:
                for _, theirs, partner in other:
                    if truth is not None and truth == partner:
                        duplicates.append(truth)
                        differences["qopt"].append(mine["qopt"] - theirs["qopt"])
                        differences["phi0"].append(mine["phi0"] - theirs["phi0"] + sb.frame_shift(sb.UPPER))
                        differences["cot_theta"].append(mine["cot_theta"] - theirs["cot_theta"])
                        differences["z0"].append(mine["z0"] - theirs["z0"])
            counts["duplicates"] += len(duplicates)
            pairs.append((own, other, duplicates))
        print("sb_study: {} events run, {} duplicates so far".format(first + count, counts["duplicates"]))

    print("sb_study: {own} tracks sent up by the own chip, {other} down by the neighbour, {duplicates} copies of "
          "one generated track in both, {unmatched} sent tracks without a generated track".format(**counts))
    print("sb_study: |difference| of the duplicates in beat LSB, percentiles 50, 90, 99 and largest")
    for name in FIELDS:
        values = np.abs(np.array(differences[name])) if differences[name] else np.zeros(1)
        print("  {:10s} {:8.1f} {:8.1f} {:8.1f} {:8d}".format(
            name, *np.percentile(values, [50, 90, 99]), int(values.max())))

    print("sb_study: the same, between a track kept by one chip and the other chip's fit of the same generated "
          "track, kept or not, over {} such copies".format(len(fitted_copies["qopt"])))
    for name in FIELDS:
        values = np.abs(np.array(fitted_copies[name])) if fitted_copies[name] else np.zeros(1)
        print("  {:10s} {:8.1f} {:8.1f} {:8.1f} {:8d}".format(
            name, *np.percentile(values, [50, 90, 99]), int(values.max())))

    default = sb.bank_settings(regs.Bank())
    candidates = [("default", default)]
    source = differences if differences["qopt"] else fitted_copies
    if source["qopt"]:
        wide = {name: int(math.ceil(1.5 * np.percentile(np.abs(source[name]), 99))) for name in FIELDS}
        candidates.append(("1.5 x 99th percentile", sb.Settings(
            enable=3, timeout=default.timeout, qopt=wide["qopt"], phi0=wide["phi0"], cot=wide["cot_theta"],
            z0=wide["z0"])))
    for label, settings in candidates:
        resolved, merged, missed = tolerance_counts(pairs, settings)
        print("sb_study: {} tolerances qopt {} phi0 {} cot {} z0 {}: {} duplicates resolved, {} left, "
              "{} pairs of distinct tracks resolved as duplicates".format(
                  label, settings.qopt, settings.phi0, settings.cot, settings.z0, resolved, missed, merged))


if __name__ == "__main__":
    main()
