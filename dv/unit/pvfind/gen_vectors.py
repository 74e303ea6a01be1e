#!/usr/bin/env python3
"""Vertex finder unit vectors: input words by section, and the output words of the bit-exact model."""

import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from otf_model import formats as fmt  # noqa: E402
from otf_model import pvfind as pv  # noqa: E402
from otf_model.formats import Flag  # noqa: E402

SEED = 20261221
RANDOM_EVENTS = 12
LARGE_EVENT_TRACKS = 128

KIND_TRACK = 0
KIND_DROPPED = 1
KIND_SENT = 2


def settings(shift, window, min_sum, weights):
    return {"bin_shift": shift, "window": window, "min_sum": min_sum, "weights": tuple(weights)}


def weight_hex(weights):
    """The sixteen weights as one 128-bit number, bucket k in bits 8k + 7 to 8k."""
    value = 0
    for k, w in enumerate(weights):
        value |= (w & 0xFF) << (8 * k)
    return format(value, "032x")


def track(rng, z0, qopt, sat=0, cand=0):
    return fmt.TRACK_WORD.pack(
        is_trailer=0, cand=cand, flag_rsvd=0, flag_refit=rng.getrandbits(1),
        flag_overlap=rng.getrandbits(1), flag_sat=sat, layer_mask=rng.getrandbits(6),
        chi2_rz=rng.getrandbits(14), chi2_rphi=rng.getrandbits(14), d0=rng.getrandbits(16),
        z0=z0, cot_theta=rng.getrandbits(16), phi0=rng.getrandbits(18), qopt=qopt)


def trailer(rng, tag, bank, tracks, dropped=False):
    flags = rng.getrandbits(10) & 0x2FF
    if dropped:
        flags |= 1 << Flag.DROPPED
    # Egress never sets NO_VERTEX, but a stray bit must still be overwritten
    if rng.random() < 0.1:
        flags |= 1 << Flag.NO_VERTEX
    return fmt.TRAILER_WORD.pack(
        is_trailer=1, tag=tag & 0xFF, track_count=tracks & 0xFF, cand_count=rng.randrange(129),
        hit_count=rng.getrandbits(12), bank=bank, flags=flags, late_links=rng.getrandbits(12))


def qopt_of_bucket(rng, k):
    """A q/pT code whose bucket is k, of either sign."""
    low = k << 11
    high = (k << 11) + 2047 if k < 15 else 32767
    magnitude = rng.randint(low, high)
    if rng.random() < 0.5 and magnitude > 0:
        return -magnitude
    return magnitude


class Vectors:
    def __init__(self, rng):
        self.rng = rng
        self.lines = []
        self.expected = []
        self.banks = None
        self.tag = 0
        self.counts = {"events": 0, "dropped": 0, "tracks": 0, "vertices": 0, "sections": 0}

    def section(self, banks, ready_percent, gap_percent):
        """Banks for the events that follow, loaded while the unit is idle, and the traffic pattern."""
        self.banks = banks
        self.counts["sections"] += 1
        fields = []
        for bank in banks:
            fields += [str(bank["bin_shift"]), str(bank["window"]), str(bank["min_sum"]),
                       weight_hex(bank["weights"])]
        self.lines.append("S {} {} {}".format(ready_percent, gap_percent, " ".join(fields)))

    def word(self, bank, word):
        self.lines.append("W {} {:032x}".format(bank, word))

    def event(self, bank, z_q, dropped=False):
        """One event of (z0, q/pT[, sat]) tracks, or a dropped trailer alone."""
        rng = self.rng
        words = []
        if not dropped:
            for cand, spec in enumerate(z_q):
                z0, qopt = spec[0], spec[1]
                sat = spec[2] if len(spec) > 2 else 0
                words.append(track(rng, z0, qopt, sat, cand & 0x7F))
        words.append(trailer(rng, self.tag, bank, len(words), dropped))
        self.tag += 1
        for w in words:
            self.word(bank, w)
        for w in words[:-1]:
            self.expected.append((w, KIND_TRACK, bank, 0))
        if dropped:
            out = pv.vertex_trailer(words, None)
            self.expected.append((out, KIND_DROPPED, bank, 0))
            self.counts["dropped"] += 1
        else:
            out = pv.vertex_trailer(words, self.banks[bank])
            found = not (fmt.TRAILER_WORD.get(out, "flags") >> Flag.NO_VERTEX & 1)
            self.expected.append((out, KIND_SENT, bank, int(found)))
            self.counts["events"] += 1
            self.counts["vertices"] += int(found)
        self.counts["tracks"] += len(words) - 1
        return out

    def reset(self, bank, count):
        """A few words of an event held in the unit by a stalled output, then a reset that loses them."""
        self.lines.append("H")
        for cand in range(count):
            self.word(bank, track(self.rng, self.rng.getrandbits(16) - 32768, self.rng.getrandbits(16) - 32768,
                                  0, cand))
        self.lines.append("R")

    def write(self, out_dir):
        with open(out_dir / "in.vec", "w", encoding="ascii") as handle:
            handle.write("\n".join(self.lines) + "\n")
        with open(out_dir / "out.vec", "w", encoding="ascii") as handle:
            for word, kind, bank, found in self.expected:
                handle.write("{:032x} {} {} {}\n".format(word, kind, bank, found))


def random_bank(rng, shift=None, window=None):
    return settings(rng.randint(0, 8) if shift is None else shift,
                    rng.randint(1, 7) if window is None else window,
                    rng.choice((0, 1, 0x20, rng.getrandbits(12))),
                    [rng.choice((0, 1, 255, rng.getrandbits(8), rng.randint(1, 64))) for _ in range(16)])


def cluster(rng, centre, spread, count):
    return [(max(-32768, min(32767, int(rng.gauss(centre, spread)))), qopt_of_bucket(rng, rng.randrange(16)))
            for _ in range(count)]


def random_event(vec, rng, bank):
    shift = vec.banks[bank]["bin_shift"]
    width = 1 << shift
    specs = []
    for _ in range(rng.randint(0, 3)):
        specs += cluster(rng, rng.randint(-160, 160) * width, rng.choice((0.3, 1.0, 3.0)) * width,
                         rng.randint(1, 12))
    specs += [(rng.getrandbits(16) - 32768, rng.getrandbits(16) - 32768) for _ in range(rng.randint(0, 10))]
    rng.shuffle(specs)
    specs = specs[:LARGE_EVENT_TRACKS]
    specs = [(z, q, int(rng.random() < 0.05)) for z, q in specs]
    vec.event(bank, specs)


def edges(vec, rng, bank):
    """Tracks on both edges of the histogram range and just outside it."""
    shift = vec.banks[bank]["bin_shift"]
    low = -128 << shift
    high = (128 << shift) - 1
    specs = []
    for z0 in (low, low - 1, high, high + 1, low + 1, high - 1):
        if -32768 <= z0 <= 32767:
            specs.append((z0, qopt_of_bucket(rng, rng.randrange(16))))
    vec.event(bank, specs)
    # Only the top edge, so the chosen window is the last one
    vec.event(bank, [(high, qopt_of_bucket(rng, 3)) for _ in range(3)])
    vec.event(bank, [(low, qopt_of_bucket(rng, 3)) for _ in range(3)])


def ties(vec, rng, bank):
    """Equal window sums at two places, the lower one must win."""
    shift = vec.banks[bank]["bin_shift"]
    width = 1 << shift
    q = qopt_of_bucket(rng, 2)
    for a, b in ((-40, 40), (10, 11), (-128, 127), (5, 5 + vec.banks[bank]["window"])):
        specs = [(a * width + rng.randrange(width), q), (b * width + rng.randrange(width), q)]
        rng.shuffle(specs)
        vec.event(bank, specs)


def saturation(vec, rng, bank):
    """Bins and windows past 4,095, with heavy tracks back to back in one bin."""
    shift = vec.banks[bank]["bin_shift"]
    width = 1 << shift
    heavy = [k for k in range(16) if vec.banks[bank]["weights"][k] >= 200]
    k = heavy[0] if heavy else 15
    z0 = 3 * width + width - 1
    vec.event(bank, [(z0, qopt_of_bucket(rng, k)) for _ in range(20)])
    vec.event(bank, [(rng.randint(-4, 4) * width + rng.randrange(width), qopt_of_bucket(rng, k))
                     for _ in range(60)])
    # The candidate cap, all in one bin
    vec.event(bank, [(7 * width, qopt_of_bucket(rng, rng.randrange(16))) for _ in range(LARGE_EVENT_TRACKS)])


def settings_sections(vec, rng):
    """Every bin shift and window width, both banks with different settings."""
    for shift in range(9):
        window = 1 + shift % 7
        other = settings((shift + 4) % 9, 8 - window, rng.getrandbits(12) & 0xFF,
                         [rng.randint(0, 255) for _ in range(16)])
        ready = (100, 70, 100, 40)[shift % 4]
        vec.section([random_bank(rng, shift, window), other], ready, (0, 20, 50)[shift % 3])
        for n in range(4):
            random_event(vec, rng, n % 2)
        edges(vec, rng, shift % 2)
        ties(vec, rng, (shift + 1) % 2)
        vec.event(shift % 2, [])
        vec.event(shift % 2, [], dropped=True)


def main():
    out_dir = Path(sys.argv[1] if len(sys.argv) > 1 else ".")
    out_dir.mkdir(parents=True, exist_ok=True)
    rng = random.Random(SEED)
    vec = Vectors(rng)

    # Default settings, no stalls, back to back
    print("gen_vectors: default settings at full rate", flush=True)
    default = settings(7, 3, 0x20, pv.DEFAULT_WEIGHTS)
    vec.section([default, settings(5, 5, 0x40, pv.DEFAULT_WEIGHTS[::-1])], 100, 0)
    for n in range(RANDOM_EVENTS):
        random_event(vec, rng, n % 2)
    vec.event(0, [])
    vec.event(1, [(100, 5000)] * 3)

    # Minimum sum edges: equal, one below and zero weights
    print("gen_vectors: minimum sum and zero weights", flush=True)
    flat = settings(4, 2, 40, [10] * 16)
    zero = settings(4, 2, 0, [0] * 16)
    vec.section([flat, zero], 100, 10)
    vec.event(0, [(64, 3000)] * 4)
    vec.event(0, [(64, 3000)] * 3 + [(500, 3000)])
    vec.event(1, [(64, 3000)] * 5)
    vec.event(0, [(64, 3000, 1)] * 6)
    vec.event(0, [(-32768, -32768), (32767, 32767)])

    print("gen_vectors: every bin shift and window width", flush=True)
    settings_sections(vec, rng)

    print("gen_vectors: saturation and runs of dropped trailers under stalls", flush=True)
    heavy = settings(2, 7, 0xFFF, [255] * 16)
    vec.section([heavy, random_bank(rng, 8, 4)], 30, 0)
    saturation(vec, rng, 0)
    saturation(vec, rng, 1)
    for _ in range(6):
        vec.event(rng.randrange(2), [], dropped=True)
    random_event(vec, rng, 1)
    for _ in range(3):
        vec.event(0, [], dropped=True)
    vec.event(1, [(32767, 1000)] * 5 + [(32766, 1000)] * 2)
    vec.event(1, [(-32768, 1000)] * 5)

    # Reset with part of an event inside, then an event that must start empty
    print("gen_vectors: reset in mid-event", flush=True)
    vec.section([default, heavy], 100, 0)
    vec.reset(0, 3)
    vec.event(0, [(0, 4000)] * 2)
    random_event(vec, rng, 1)

    print("gen_vectors: random traffic with random stalls", flush=True)
    vec.section([random_bank(rng), random_bank(rng)], 60, 30)
    for n in range(RANDOM_EVENTS):
        if rng.random() < 0.2:
            vec.event(rng.randrange(2), [], dropped=True)
        else:
            random_event(vec, rng, rng.randrange(2))

    vec.write(out_dir)
    print("gen_vectors: {sections} sections, {events} sent events with {vertices} vertices, {dropped} dropped, "
          "{tracks} tracks".format(**vec.counts), flush=True)


if __name__ == "__main__":
    main()
