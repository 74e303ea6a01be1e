#!/usr/bin/env python3
"""Hough array stimulus and expected bin contents."""

import random
import sys
from pathlib import Path

NUM_COLS = 32
SMALL_COLS = 8
NUM_ROWS = 64
NUM_LAYERS = 6
BIN_HITS = 4
FRAC = 12
ONE_ROW = 1 << FRAC
STEP_MAX = ONE_ROW - 1
PHIT_BITS = 21
STEP_BITS = 15
COL_BITS = 5
IDX_BITS = 11


def rows_marked(phit, step, col):
    """Rows a hit marks in one column, from the exact edges."""
    left = phit + col * step
    right = left + step
    low = min(left, right) >> FRAC
    high = max(left, right) >> FRAC
    return [row for row in sorted({low, high}) if 0 <= row < NUM_ROWS]


def pack_hit(hit):
    """ht_hit_t as an integer, fields from idx down to win_valid."""
    word = hit["idx"]
    word = (word << PHIT_BITS) | (hit["phit"] & ((1 << PHIT_BITS) - 1))
    word = (word << STEP_BITS) | (hit["step"] & ((1 << STEP_BITS) - 1))
    word = (word << COL_BITS) | hit["col_lo"]
    word = (word << COL_BITS) | hit["col_hi"]
    word = (word << 1) | hit["win_valid"]
    return word


def fill(event, num_cols=NUM_COLS):
    """Bins, the bin-full flag and the mark counts of one event, lane by lane in lane order."""
    bins = {}
    counts = {"marks": 0, "two_row": 0, "full_marks": 0}
    for layer in range(NUM_LAYERS):
        for cycle in event["cycles"]:
            hit = cycle[layer]
            if hit is None or not hit["win_valid"]:
                continue
            for col in range(hit["col_lo"], min(hit["col_hi"], num_cols - 1) + 1):
                rows = rows_marked(hit["phit"], hit["step"], col)
                counts["two_row"] += len(rows) == 2
                for row in rows:
                    counts["marks"] += 1
                    stored = bins.setdefault((row, col, layer), [])
                    if len(stored) < BIN_HITS:
                        stored.append(hit["idx"])
                    else:
                        counts["full_marks"] += 1
    return bins, counts["full_marks"] > 0, counts


def bin_word(stored):
    word = len(stored) << (BIN_HITS * IDX_BITS)
    for slot, idx in enumerate(stored):
        word |= idx << (slot * IDX_BITS)
    return word


def number(cycles):
    """Give hit indices in lane order, cycle by cycle, from 0."""
    idx = 0
    for cycle in cycles:
        for hit in cycle:
            if hit is not None:
                hit["idx"] = idx
                idx += 1
    return cycles


def hit(phit, step, col_lo=0, col_hi=NUM_COLS - 1, win_valid=1):
    return {"phit": phit, "step": step, "col_lo": col_lo, "col_hi": col_hi,
            "win_valid": win_valid, "idx": 0}


def random_hit(rng, wide=False):
    phit = rng.randint(-5 * ONE_ROW, 70 * ONE_ROW)
    step = rng.randint(-STEP_MAX, STEP_MAX)
    if wide:
        return hit(phit, step)
    centre = rng.randint(0, NUM_COLS - 1)
    col_lo = max(0, centre - 2)
    col_hi = min(NUM_COLS - 1, centre + 2)
    return hit(phit, step, col_lo, col_hi, int(rng.random() < 0.95))


def random_event(rng, hits_per_lane, fill_prob=0.9):
    cycles = []
    count = [0] * NUM_LAYERS
    while min(count) < hits_per_lane:
        cycle = []
        for layer in range(NUM_LAYERS):
            if count[layer] < hits_per_lane and rng.random() < fill_prob:
                cycle.append(random_hit(rng))
                count[layer] += 1
            else:
                cycle.append(None)
        cycles.append(cycle)
    # Edge rows: below 0, across 0, across 63 and above 63
    cycles.append([hit(-1, STEP_MAX), hit(-ONE_ROW - 1, 100), hit(63 * ONE_ROW + 4000, 200),
                   hit(64 * ONE_ROW, -STEP_MAX), hit(-2 * ONE_ROW, STEP_MAX), None])
    return number(cycles)


def lane_event(layer, hits, gaps=None):
    """Hits of one lane only, with idle cycles after the hits listed in gaps."""
    cycles = []
    for n, entry in enumerate(hits):
        cycle = [None] * NUM_LAYERS
        cycle[layer] = entry
        cycles.append(cycle)
        for _ in range((gaps or {}).get(n, 0)):
            cycles.append([None] * NUM_LAYERS)
    return number(cycles)


def boundary_pair(first_low_row):
    """Last mark of one event and first mark of the next on row 17 of column 5."""
    col = 5
    window = {"col_lo": col, "col_hi": col}
    single = hit(17 * ONE_ROW + 1000 - col * 100, 100, **window)
    last = hit((first_low_row * ONE_ROW + 2500) - col * 3000, 3000, **window)
    before = lane_event(0, [dict(single), dict(single), dict(last)])
    after = lane_event(0, [dict(single)])
    return before, after


def two_row_event(rng):
    """Hits whose edges cross a row boundary in most columns of their window, rows 0 and 63 included."""
    cycles = []
    for n in range(12):
        cycle = []
        for layer in range(NUM_LAYERS):
            step = rng.choice([1, -1]) * rng.randint(2000, STEP_MAX)
            centre = rng.randint(0, NUM_COLS - 1)
            cycle.append(hit(rng.randint(10 * ONE_ROW, 50 * ONE_ROW) - centre * step, step,
                             max(0, centre - 3), min(NUM_COLS - 1, centre + 3)))
        cycles.append(cycle)
    cycles.append([hit(-ONE_ROW // 2, 3000, 0, 0), hit(63 * ONE_ROW + 3000, 3000, 0, 0),
                   hit(64 * ONE_ROW + 100, -3000, 0, 0), hit(ONE_ROW // 2, -3000, 0, 0),
                   hit(63 * ONE_ROW + 3000, -4000, 1, 1), None])
    return number(cycles)


def fifth_hit_event():
    """Five hits of lane 2 in the bin of row 30, column 12, far enough apart to be read from memory."""
    col = 12
    one = hit(30 * ONE_ROW + 1000 - col * 50, 50, col, col)
    return lane_event(2, [dict(one) for _ in range(5)], gaps={n: 6 for n in range(4)})


def main():
    out_dir = Path(sys.argv[1]) if len(sys.argv) > 1 else Path(".")
    out_dir.mkdir(parents=True, exist_ok=True)
    rng = random.Random(20261220)
    events = []

    # Each case lists the hazards its own buffer must show: two-row marks, forwarding one and
    # two cycles back, forwarding across an event boundary, lane stall, hold and fifth hits
    def add(name, cycles, gap=0, reset_at=-1, needs="-"):
        events.append({"name": name, "cycles": cycles, "gap": gap, "reset_at": reset_at,
                       "needs": needs})

    # Typical events, two of them back to back
    add("random-a", random_event(rng, 100), gap=20)
    add("random-b", random_event(rng, 120), gap=0)
    add("random-c", random_event(rng, 60, 0.5), gap=0)

    # Hits marking two rows in a column, at the array edges too
    add("two-row", two_row_event(rng), gap=30, needs="two_row")

    # Back-to-back marks of one row, one cycle and two cycles apart, and more than four hits
    same = hit(20 * ONE_ROW + 2048, 1500, 3, 9)
    add("forward", lane_event(1, [dict(same) for _ in range(7)], gaps={2: 1, 4: 2}), gap=30,
        needs="fwd1,fwd2,full")

    # Same row across an event boundary in one column, forwarded from one and two cycles back
    before, after = boundary_pair(16)
    add("boundary-w1-a", before, gap=400)
    add("boundary-w1-b", after, gap=0, needs="bnd1")
    before, after = boundary_pair(17)
    add("boundary-w2-a", before, gap=400)
    add("boundary-w2-b", after, gap=0, needs="bnd2")

    # Two-row marks in every column of one lane fill the write queues
    stall_hits = [hit(rng.randint(0, 30 * ONE_ROW), STEP_MAX - rng.randint(0, 50)) for _ in range(40)]
    add("queue-stall", lane_event(3, stall_hits), gap=30, needs="two_row,stall")

    # A fifth hit in a bin that already holds four
    add("fifth-hit", fifth_hit_event(), gap=30, needs="full")

    # Every lane dense and wide enough to raise hold
    dense = []
    for _ in range(200):
        dense.append([hit(rng.randint(-30 * ONE_ROW, 60 * ONE_ROW),
                          rng.choice([1, -1]) * rng.randint(3800, STEP_MAX)) for _ in range(NUM_LAYERS)])
    add("dense-hold", number(dense), gap=30, needs="hold")

    # Reset in mid-event, then the same hits again into the same buffer, which must start clean
    reset_cycles = random_event(rng, 80)
    add("reset", reset_cycles, gap=30, reset_at=40)
    add("after-reset", [[dict(entry) if entry else None for entry in cycle] for cycle in reset_cycles],
        gap=0, needs="after_reset")

    # Empty event
    add("empty", [], gap=0)
    add("random-d", random_event(rng, 100), gap=0)

    # Buffers count from 0 after each reset
    buf = 0
    lines = [f"# Hough vectors, {NUM_COLS} columns"]
    two_row = 0
    for ev in events:
        if ev["reset_at"] >= 0:
            ev_buf = buf
        else:
            ev_buf = buf
            buf ^= 1
        bins, full, counts = fill(ev)
        _, full_small, _ = fill(ev, SMALL_COLS)
        for cycle in ev["cycles"]:
            for entry in cycle:
                if entry is not None and entry["win_valid"]:
                    for col in range(entry["col_lo"], min(entry["col_hi"], NUM_COLS - 1) + 1):
                        two_row += len(rows_marked(entry["phit"], entry["step"], col)) == 2
        nonzero = sorted(bins.items())
        lines.append(f"E {ev['name']} {len(ev['cycles'])} {ev['gap']} {ev['reset_at']} "
                     f"{ev_buf} {int(full)} {len(nonzero)} {int(full_small)} {counts['marks']} "
                     f"{counts['two_row']} {counts['full_marks']} {ev['needs']}")
        for cycle in ev["cycles"]:
            valid = sum(1 << n for n, entry in enumerate(cycle) if entry is not None)
            words = " ".join(f"{pack_hit(entry) if entry else 0:015x}" for entry in cycle)
            lines.append(f"H {valid:02x} {words}")
        for (row, col, layer), stored in nonzero:
            lines.append(f"W {row} {col} {layer} {bin_word(stored):012x}")
        if ev["reset_at"] >= 0:
            buf = 0
        print(f"gen_vectors: {ev['name']}: {len(ev['cycles'])} cycles, {len(nonzero)} bins, "
              f"{counts['marks']} marks, {counts['two_row']} two-row, {counts['full_marks']} fifth-hit, "
              f"bin full {int(full)}, buffer {ev_buf}")
    lines.append("END")
    (out_dir / "hough_vectors.txt").write_text("\n".join(lines) + "\n")
    print(f"gen_vectors: {len(events)} events, {two_row} two-row marks, written to hough_vectors.txt")


if __name__ == "__main__":
    main()
