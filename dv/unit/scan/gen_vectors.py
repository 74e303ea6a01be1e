#!/usr/bin/env python3
"""Scan stimulus and expected candidate beats."""

import random
import sys
from pathlib import Path

NUM_COLS = 32
NUM_ROWS = 64
NUM_LAYERS = 6
BIN_HITS = 4
MAX_CANDS = 128
BEAT_HITS = 8
NUM_BANKS = 16
MAX_HITS = 2048
FLAG_BIN_FULL = 8
FLAG_CAND_CAP = 9
IDX_BITS = 11


def pack(fields):
    """Concatenate (value, width) pairs, first pair most significant."""
    word = 0
    for value, width in fields:
        word = (word << width) | (value & ((1 << width) - 1))
    return word


def bin_word(indices):
    word = len(indices) << (BIN_HITS * IDX_BITS)
    for slot, idx in enumerate(indices):
        word |= idx << (slot * IDX_BITS)
    return word


def header_fields(ev, cand, col, row, counts):
    fields = [(ev["slot"], 3), (cand, 7), (col, 5), (row, 6)]
    fields += [(counts[layer], 3) for layer in reversed(range(NUM_LAYERS))]
    fields.append((ev["bank"], 1))
    return fields


def beat_word(header, last, hdr, hits):
    """cand_beat_t: header, last, hdr, hit_valid and eight hits, hit 7 on top."""
    hit_valid = (1 << len(hits)) - 1
    hit_fields = []
    for slot in reversed(range(BEAT_HITS)):
        if slot < len(hits):
            layer, idx, pos = hits[slot]
            hit_fields.append((pack([(layer, 3), (idx, 11), (pos, 54)]), 68))
        else:
            hit_fields.append((0, 68))
    return pack([(header, 1), (last, 1)] + hdr + [(hit_valid, 8)] + hit_fields)


def scan(ev):
    """Candidates of one event in sweep order, as beats, with the count and flags."""
    majority = max(1, ev["majority"])
    beats = []
    count = 0
    cap = False
    for row in range(NUM_ROWS):
        for col in range(NUM_COLS):
            lists = [ev["bins"].get((row, col, layer), []) for layer in range(NUM_LAYERS)]
            layers = sum(1 for stored in lists if stored)
            if layers < majority or ev["drop"]:
                continue
            if count == MAX_CANDS:
                cap = True
                continue
            counts = [len(stored) for stored in lists]
            hdr = header_fields(ev, count, col, row, counts)
            hits = [(layer, idx, ev["pos"][idx]) for layer in range(NUM_LAYERS) for idx in lists[layer]]
            for start in range(0, len(hits), BEAT_HITS):
                part = hits[start:start + BEAT_HITS]
                beats.append(beat_word(int(start == 0), int(start + BEAT_HITS >= len(hits)), hdr, part))
            count += 1
    flags = (int(ev["bin_full"]) << FLAG_BIN_FULL) | (int(cap) << FLAG_CAND_CAP)
    return beats, count, flags, cap


def new_event(rng, name, num_hits):
    return {"name": name, "bins": {}, "num_hits": num_hits,
            "pos": [rng.getrandbits(54) for _ in range(MAX_HITS)],
            "majority": 5, "bank": 0, "drop": 0, "bin_full": 0, "flags": 0, "tag": 0, "slot": 0,
            "needs": "-"}


def add_bin(ev, rng, row, col, layers, per_layer=(1, 2), same_bank=False):
    for layer in layers:
        count = rng.randint(*per_layer)
        if same_bank:
            stored = sorted(rng.sample(range(0, ev["num_hits"], NUM_BANKS), count))
        else:
            stored = sorted(rng.sample(range(ev["num_hits"]), count))
        ev["bins"][(row, col, layer)] = stored


def track_event(rng, name, cands, noise, per_layer=(1, 2)):
    ev = new_event(rng, name, 700)
    cells = rng.sample([(r, c) for r in range(NUM_ROWS) for c in range(NUM_COLS)], cands + noise)
    for row, col in cells[:cands]:
        layers = rng.sample(range(NUM_LAYERS), rng.choice([5, 5, 6]))
        add_bin(ev, rng, row, col, layers, per_layer)
    for row, col in cells[cands:]:
        layers = rng.sample(range(NUM_LAYERS), rng.randint(1, 4))
        add_bin(ev, rng, row, col, layers, (1, 1))
    return ev


def main():
    out_dir = Path(sys.argv[1]) if len(sys.argv) > 1 else Path(".")
    out_dir.mkdir(parents=True, exist_ok=True)
    rng = random.Random(7321)
    events = []

    # Typical events of about 100 candidates with noise, swept back to back within the budget
    for n in range(3):
        ev = track_event(rng, f"typical-{n}", 100, 300)
        if n > 0:
            ev["needs"] = "budget"
        events.append(ev)

    # More candidates than the cap
    ev = track_event(rng, "cap", 140, 50)
    ev["needs"] = "budget"
    events.append(ev)

    # Candidates of one beat each, taken back to back
    ev = track_event(rng, "one-beat", 100, 100, (1, 1))
    ev["needs"] = "budget,one_beat"
    events.append(ev)

    # Dropped by egress, then a normal event
    ev = track_event(rng, "drop", 40, 40)
    ev["drop"] = 1
    events.append(ev)
    events.append(track_event(rng, "after-drop", 30, 20))

    # Reset after part of the beats of an event, then a normal event
    ev = track_event(rng, "reset", 60, 40)
    ev["reset_after"] = 50
    events.append(ev)
    events.append(track_event(rng, "after-reset", 40, 40))

    # Full bins reported by the fill, four hits in every layer
    ev = new_event(rng, "full-bins", 700)
    ev["bin_full"] = 1
    for row, col in [(0, 0), (0, 31), (63, 31), (31, 7)]:
        add_bin(ev, rng, row, col, range(NUM_LAYERS), (4, 4))
    events.append(ev)

    # Every hit of a candidate in one hitstore bank
    ev = new_event(rng, "bank-conflict", 2048)
    for row, col in [(5, 5), (5, 6), (40, 2)]:
        add_bin(ev, rng, row, col, range(NUM_LAYERS), (3, 4), same_bank=True)
    events.append(ev)

    # Majority of zero in the other bank, and majority six
    ev = track_event(rng, "majority-0", 5, 20)
    ev["majority"] = 0
    ev["bank"] = 1
    events.append(ev)
    ev = track_event(rng, "majority-6", 60, 60)
    ev["majority"] = 6
    events.append(ev)

    # Empty event
    events.append(new_event(rng, "empty", 0))

    # Two-beat candidates at the end of the sweep, then an event that starts while the output is
    # held, so that the builder holds beats of both buffers
    ev = track_event(rng, "tail", 20, 40)
    for col in range(0, NUM_COLS, 2):
        add_bin(ev, rng, NUM_ROWS - 1, col, range(NUM_LAYERS), (2, 2))
    events.append(ev)
    ev = track_event(rng, "boundary", 40, 40)
    ev["hold_start"] = 1
    ev["needs"] = "boundary"
    events.append(ev)

    # Typical event under output backpressure
    ev = track_event(rng, "backpressure", 100, 100)
    ev["backpressure"] = 1
    events.append(ev)

    lines = [f"# Scan vectors, {NUM_COLS} columns"]
    hbuf = 0
    for number, ev in enumerate(events):
        ev["tag"] = (number * 3 + 11) & 0xFF
        ev["slot"] = number % 8
        ev["flags"] = rng.getrandbits(8) & ~(1 << FLAG_BIN_FULL) if number % 3 == 0 else 0
        beats, count, flags, cap = scan(ev)
        rec = pack([(ev["tag"], 8), (ev["flags"], 16), (0, 12), (ev["num_hits"] & 0xFFF, 12),
                    (ev["bank"], 1), (hbuf, 1)])
        start_rec = rec | ((ev["bin_full"] << FLAG_BIN_FULL) << 26)
        hit_words = sorted({idx for stored in ev["bins"].values() for idx in stored})
        lines.append(f"E {ev['name']} {hbuf} {ev.get('reset_after', -1)} {ev['bank']} {ev['majority']} {ev['drop']} "
                     f"{ev['bin_full']} {ev['slot']} {int(ev.get('backpressure', 0))} "
                     f"{int(ev.get('hold_start', 0))} "
                     f"{rec:x} {start_rec:x} {len(ev['bins'])} {len(hit_words)} {len(beats)} "
                     f"{count} {flags:x} {ev['needs']}")
        for (row, col, layer), stored in sorted(ev["bins"].items()):
            lines.append(f"B {row} {col} {layer} {bin_word(stored):x}")
        for idx in hit_words:
            lines.append(f"P {idx} {ev['pos'][idx]:x}")
        for beat in beats:
            lines.append(f"C {beat:x}")
        # Buffers count from 0 again after a reset
        hbuf = 0 if "reset_after" in ev else hbuf ^ 1
        print(f"gen_vectors: {ev['name']}: {len(ev['bins'])} bins, {count} candidates, "
              f"{len(beats)} beats, cap {int(cap)}, drop {ev['drop']}")
    lines.append("END")
    (out_dir / "scan_vectors.txt").write_text("\n".join(lines) + "\n")
    print(f"gen_vectors: {len(events)} events written to scan_vectors.txt")


if __name__ == "__main__":
    main()
