#!/usr/bin/env python3
"""Kalman scheduler test vectors."""

import random
import sys
from pathlib import Path

NUM_LAYERS = 6
BIN_HITS = 4
BEAT_HITS = 8
NUM_SLOTS = 8
MASK32 = 0xFFFFFFFF
MASK27 = (1 << 27) - 1
CHI2_MAX = 0xFFFF
SEED_COV = ((0x1000000, 0x0800000, 0x0400000, 0x0200000, 0x0100000),
            (0x1234567, 0x0765432, 0x0333333, 0x0222222, 0x0111111))
FIT_D0 = 0
NUM_COLS = 32
NUM_ROWS = 64
DIAGONAL = (0, 5, 9, 12, 14)

# Header form of each candidate, drawn apart from the contents
FORM_RNG = random.Random(7)

# Phases of the test
PHASE_DIRECTED = 0
PHASE_RANDOM = 1
PHASE_LOAD = 2
PHASE_STRESS = 3
PHASE_LANE = 4


def pack(fields):
    """Pack (value, width) pairs, first pair most significant."""
    word = 0
    for value, width in fields:
        word = (word << width) | (value & ((1 << width) - 1))
    return word


def mix(x, value):
    x = ((x ^ (value & MASK32)) * 0x9E3779B1) & MASK32
    return x ^ (x >> 15)


class State:
    def __init__(self):
        self.par = [0] * 5
        self.cov = [0] * 15
        self.chi2_rphi = 0
        self.chi2_rz = 0
        self.sat = 0
        self.minor = 0

    def copy(self):
        other = State()
        other.par = list(self.par)
        other.cov = list(self.cov)
        other.chi2_rphi = self.chi2_rphi
        other.chi2_rz = self.chi2_rz
        other.sat = self.sat
        other.minor = self.minor
        return other

    def fields(self):
        out = [(self.minor, 24)]
        out += [(self.par[i], 27) for i in reversed(range(5))]
        out += [(self.cov[i], 27) for i in reversed(range(15))]
        out += [(self.chi2_rphi, 16), (self.chi2_rz, 16), (self.sat, 1)]
        return out


def seed(col, row, bank):
    """Seed at the centre of the bin, as the Kalman specification gives it."""
    state = State()
    state.par[0] = ((2 * col + 1 - NUM_COLS) * 349525) & MASK27
    state.par[1] = ((2 * row + 1 - NUM_ROWS) * 233017) & MASK27
    for p in range(5 if FIT_D0 else 4):
        state.cov[DIAGONAL[p]] = SEED_COV[bank][p]
    return state


def worker(parent, layer, hit):
    """Stub worker: child state and the two increments from the parent and the hit."""
    r, phi, z = hit
    x = 0x12345678
    for value in (layer, r, phi, z, parent.par[2], parent.par[0], parent.par[1], parent.chi2_rphi,
                  parent.chi2_rz):
        x = mix(x, value)
    d_rphi = x & 0xF
    d_rz = (x >> 4) & 0x7
    if ((x >> 8) & 0x3F) == 0:
        d_rphi, d_rz = 0xFFF0, 0x0400
    child = parent.copy()
    child.par[2] = (x >> 5) & MASK27
    child.par[3] = (parent.par[3] + phi) & MASK27
    child.chi2_rphi = min(parent.chi2_rphi + d_rphi, CHI2_MAX)
    child.chi2_rz = min(parent.chi2_rz + d_rz, CHI2_MAX)
    child.sat = parent.sat | int(((x >> 14) & 0xFF) == 0)
    return child, d_rphi, d_rz


def track_word(cand, state, choices, refit):
    """Packed track_t with the lane and entry left at zero, because they depend on timing."""
    mask = sum(1 << l for l in choices)
    fields = [(cand["slot"], 3), (cand["cand"], 7), (cand["col"], 5), (cand["row"], 6), (cand["bank"], 1)]
    fields += state.fields()
    fields.append((mask, NUM_LAYERS))
    fields += [(choices[l]["idx"] if l in choices else 0, 11) for l in reversed(range(NUM_LAYERS))]
    fields += [(choices[l]["dchi2"] if l in choices else 0, 16) for l in reversed(range(NUM_LAYERS))]
    for l in reversed(range(NUM_LAYERS)):
        r, phi, z = choices[l]["pos"] if l in choices else (0, 0, 0)
        fields += [(r, 16), (phi, 20), (z, 18)]
    fields += [(0, 3), (0, 6), (refit, 1)]
    return pack(fields)


def refit_hash(state, cand_id):
    """Hash of a track that the refit stub uses for its decision and its odd drop layers."""
    x = 0x5EED1234
    for value in (state.chi2_rphi, state.chi2_rz, cand_id):
        x = mix(x, value)
    return x


def drop_layer(state, choices, cand_id):
    """Layer the refit stub drops: the largest increment, lowest layer on a tie, or now and then any number."""
    x = refit_hash(state, cand_id)
    if ((x >> 8) & 7) == 0 or not choices:
        return (x >> 12) & 7
    return max(sorted(choices), key=lambda l: (choices[l]["dchi2"], -l))


# Expected tracks
# The layer-by-layer expansion is modelled from the scheduler specification, with the same stub worker and
# seed as the testbench.
def expand(cand):
    """First track and refitted track of one candidate, following the filtering and refit rules."""
    lists = [[] for _ in range(NUM_LAYERS)]
    for beat in cand["beats"]:
        for hit in beat:
            if hit is not None:
                lists[hit["layer"]].append(hit)
    order = sorted((l for l in range(NUM_LAYERS) if lists[l]), key=lambda l: (len(lists[l]), l))
    kept = [(seed(cand["col"], cand["row"], cand["bank"]), {})]
    updates = 0
    for layer in order:
        children = []
        for parent, choices in kept:
            for hit in lists[layer]:
                state, d_rphi, d_rz = worker(parent, layer, hit["pos"])
                updates += 1
                record = dict(choices)
                record[layer] = {"idx": hit["idx"], "pos": hit["pos"], "dchi2": min(d_rphi + d_rz, CHI2_MAX)}
                children.append((state, record))
        children.sort(key=lambda child: child[0].chi2_rphi + child[0].chi2_rz)
        kept = children[:4]
    state, choices = kept[0]
    first = track_word(cand, state, choices, 0)

    # Refit from the seed with the chosen hits, in the same order without the dropped layer
    drop = drop_layer(state, choices, cand["cand"])
    state = seed(cand["col"], cand["row"], cand["bank"])
    again = {}
    for layer in order:
        if layer == drop:
            continue
        hit = choices[layer]
        state, d_rphi, d_rz = worker(state, layer, hit["pos"])
        again[layer] = {"idx": hit["idx"], "pos": hit["pos"], "dchi2": min(d_rphi + d_rz, CHI2_MAX)}
    return first, track_word(cand, state, again, 1), updates


def beat_words(cand):
    """Beats of a candidate: a header with the first hit beat when joined, otherwise an empty header."""
    counts = cand["header_counts"]
    hdr = pack([(cand["slot"], 3), (cand["cand"], 7), (cand["col"], 5), (cand["row"], 6)]
               + [(counts[l], 3) for l in reversed(range(NUM_LAYERS))] + [(cand["bank"], 1)])
    beats = list(cand["beats"])
    if not cand["joined"]:
        beats.insert(0, [None] * BEAT_HITS)
    words = []
    for index, beat in enumerate(beats):
        valid = sum(1 << i for i, hit in enumerate(beat) if hit is not None)
        hits = []
        for i in reversed(range(BEAT_HITS)):
            hit = beat[i]
            if hit is None:
                hits.append((0, 68))
            else:
                r, phi, z = hit["pos"]
                hits.append((pack([(hit["layer"], 3), (hit["idx"], 11), (r, 16), (phi, 20), (z, 18)]), 68))
        header = int(index == 0)
        last = int(index == len(beats) - 1)
        words.append(pack([(header, 1), (last, 1), (hdr if header else 0, 40), (valid, 8)] + hits))
    return words


def make_candidate(rng, slot, cand_id, counts, holes, joined=None):
    hits = []
    for layer in range(NUM_LAYERS):
        for _ in range(counts[layer]):
            pos = (rng.randrange(1 << 16), rng.randrange(1 << 20), rng.randrange(1 << 18))
            hits.append({"layer": layer, "idx": rng.randrange(1 << 11), "pos": pos})
    beats = []
    current = []
    spare = 3 * BEAT_HITS - len(hits)
    for hit in hits:
        while holes and spare > 0 and rng.random() < 0.25 and len(current) < BEAT_HITS - 1:
            current.append(None)
            spare -= 1
        current.append(hit)
        if len(current) == BEAT_HITS:
            beats.append(current)
            current = []
    if current or not beats:
        beats.append(current + [None] * (BEAT_HITS - len(current)))
    if joined is None:
        joined = FORM_RNG.random() < 0.5
    return {"slot": slot, "cand": cand_id, "col": rng.randrange(32), "row": rng.randrange(64),
            "bank": rng.randrange(2), "beats": beats, "header_counts": list(counts), "joined": joined}


def generator_counts(rng):
    """Hit counts of a bin at the default majority of five layers."""
    while True:
        counts = [rng.choices((0, 1, 2, 3, 4), weights=(8, 62, 24, 5, 1))[0] for _ in range(NUM_LAYERS)]
        if sum(1 for c in counts if c) >= 5:
            return counts


def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    rng = random.Random(20261220)
    events = []

    # Directed cases
    directed = [
        [2, 1, 1, 0, 2, 1],
        [4, 4, 4, 4, 0, 0],
        [0, 0, 0, 1, 0, 0],
        [4, 4, 4, 4, 4, 4],
        [1, 1, 1, 1, 2, 2],
        [3, 0, 3, 2, 1, 4],
    ]
    cands = [make_candidate(rng, 0, i, counts, holes=(i % 2 == 1), joined=(i % 3 != 0))
             for i, counts in enumerate(directed)]
    cands[4]["header_counts"] = [4, 0, 4, 0, 4, 0]
    events.append((PHASE_DIRECTED, cands))

    # Random candidates with holes, several events
    for _ in range(10):
        number = rng.randrange(10, 60)
        cands = []
        for cand_id in range(number):
            counts = [rng.choice((0, 1, 1, 2, 3, 4)) for _ in range(NUM_LAYERS)]
            if not any(counts):
                counts[rng.randrange(NUM_LAYERS)] = 1
            cands.append(make_candidate(rng, 0, cand_id, counts, holes=True))
        events.append((PHASE_RANDOM, cands))

    # Full load at the generator's candidate mix
    for _ in range(12):
        cands = [make_candidate(rng, 0, cand_id, generator_counts(rng), holes=False) for cand_id in range(100)]
        events.append((PHASE_LOAD, cands))

    # Heavy candidates that fill the table
    for _ in range(6):
        cands = []
        for cand_id in range(100):
            counts = [rng.choice((1, 2, 2, 3)) for _ in range(NUM_LAYERS)]
            cands.append(make_candidate(rng, 0, cand_id, counts, holes=False))
        events.append((PHASE_STRESS, cands))

    # One-beat candidates that fill the table, then a burst of them while only one lane has free entries
    for number in (128, 128, 16):
        cands = [make_candidate(rng, 0, cand_id, [1] * NUM_LAYERS, holes=False, joined=True)
                 for cand_id in range(number)]
        events.append((PHASE_LANE, cands))

    phases = ((PHASE_DIRECTED, "directed"), (PHASE_RANDOM, "random"), (PHASE_LOAD, "load"),
              (PHASE_STRESS, "stress"), (PHASE_LANE, "one lane"))
    total_updates = {phase: 0 for phase, _ in phases}
    total_cands = {phase: 0 for phase, _ in phases}
    with open(out / "cands.vec", "w") as beats_file, open(out / "expect.vec", "w") as expect_file:
        beats_file.write("# phase event hex beat\n")
        expect_file.write("# event cand hex track, hex refitted track\n")
        for event, (phase, cands) in enumerate(events):
            for cand in cands:
                cand["slot"] = event % NUM_SLOTS
                for word in beat_words(cand):
                    beats_file.write(f"{phase} {event} {word:x}\n")
                track, refit, updates = expand(cand)
                expect_file.write(f"{event} {cand['cand']} {track:x} {refit:x}\n")
                total_updates[phase] += updates
                total_cands[phase] += 1
    for phase, name in phases:
        print(f"gen_vectors: {name}: {total_cands[phase]} candidates, {total_updates[phase]} updates")
    print(f"gen_vectors: {len(events)} events written to {out}")


if __name__ == "__main__":
    main()
