#!/usr/bin/env python3
"""Refit stage test vectors."""

import copy
import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from otf_model import formats as fmt  # noqa: E402
from otf_model import kfsched  # noqa: E402
from otf_model import kfupd as kf  # noqa: E402
from otf_model import refit as rf  # noqa: E402
from otf_model import regs  # noqa: E402
from otf_model.scan import Candidate  # noqa: E402

SEED = 20261221
NUM_REALISTIC = 600
NUM_RANDOM = 600
QUEUE_FILL = 24
PASS_WHILE_FULL = 12

BA = 2.0 * math.pi / (1 << 20)
K_CURV = 0.5 * 0.299792458e-3 * 3.8
RADII = (250.0, 350.0, 500.0, 680.0, 880.0, 1080.0)
SIGMA_U = (0.025, 0.025, 0.025, 0.030, 0.030, 0.030)
SIGMA_V = (0.40, 0.40, 0.40, 1.20, 1.20, 1.20)
LANES = 6
ENTRIES = 43
ALL_LAYERS = (1 << fmt.NUM_LAYERS) - 1

BANK_W = regs.bank_width()


def hexw(value, width):
    return format(value & fmt.mask(width), "0{}x".format((width + 3) // 4))


class Track:
    """A fitted track as track_t carries it."""

    def __init__(self, label, bank, state, hit_pos, layer_mask, hit_idx=None, dchi2=None):
        self.label = label
        self.slot = 0
        self.cand = 0
        self.col = 0
        self.row = 0
        self.bank = bank
        self.state = state
        self.layer_mask = layer_mask
        self.hit_idx = list(hit_idx) if hit_idx else [0] * fmt.NUM_LAYERS
        self.dchi2 = list(dchi2) if dchi2 else [0] * fmt.NUM_LAYERS
        self.hit_pos = [dict(h) for h in hit_pos]
        self.lane = 0
        self.entry = 0
        self.refit = 0

    def pack(self):
        fields = [(self.slot, 3), (self.cand, 7), (self.col, 5), (self.row, 6), (self.bank, 1),
                  (self.state.pack(), fmt.KF_STATE_W), (self.layer_mask, 6)]
        fields += [(v, 11) for v in reversed(self.hit_idx)]
        fields += [(v, 16) for v in reversed(self.dchi2)]
        fields += [(fmt.GPOS.pack(**h), fmt.GPOS.width) for h in reversed(self.hit_pos)]
        fields += [(self.lane, 3), (self.entry, 6), (self.refit, 1)]
        word = 0
        for value, width in fields:
            word = (word << width) | (value & fmt.mask(width))
        return word


TRACK_W = 3 + 7 + 5 + 6 + 1 + fmt.KF_STATE_W + 6 + 6 * 11 + 6 * 16 + 6 * 54 + 3 + 6 + 1


# Generator tracks, fitted through the scheduler and worker models
def helix_hits(rng, qopt, phi0, cot, z0, smear=True):
    curv = K_CURV * qopt
    hits = []
    for layer, radius in enumerate(RADII):
        r = radius + rng.uniform(-6.0, 6.0)
        arc = math.asin(curv * r) / curv if curv != 0 else r
        phi = phi0 - math.asin(curv * r)
        z = z0 + cot * arc
        if smear:
            phi += rng.normal(0.0, SIGMA_U[layer] / r)
            z += rng.normal(0.0, SIGMA_V[layer])
        hits.append(dict(r=int(round(r * 32)), phi=int(round(phi / BA)), z=int(round(z * 64))))
    return hits


def random_helix(rng, bank):
    inv_pt = rng.uniform(1.0 / 100.0, 1.0 / 3.2)
    qopt = inv_pt * rng.choice((-1.0, 1.0))
    phi0 = rng.uniform(-0.15, 0.15)
    cot = math.sinh(rng.uniform(-1.0, 1.0))
    z0 = rng.normal(0.0, 50.0)
    return qopt, phi0, cot, z0, bin_of(qopt, phi0, bank)


def bin_of(qopt, phi0, bank):
    phit = phi0 - math.asin(K_CURV * qopt * bank.ref_radius / 32.0)
    col = min(31, max(0, int(math.floor((qopt + 1.0 / 3.0) * 48.0))))
    row = min(63, max(0, int(math.floor(phit / BA * 1152.0 / (1 << 20) + 32.0))))
    return col, row


def fit_track(label, banks, bank_id, col, row, layer_hits):
    """layer_hits[l] is the list of hits offered on layer l, one fitted track comes back."""
    hits = []
    positions = {}
    idx = 0
    for layer, offered in enumerate(layer_hits):
        for hit in offered:
            hits.append((layer, idx, hit))
            positions[idx] = hit
            idx += 1
    cand = Candidate(0, col, row, [len(h) for h in layer_hits], bank_id, 0, hits)
    fitted = kfsched.fit(cand, banks[bank_id])
    pos = [positions[fitted.hit_idx[l]] if fitted.layer_mask >> l & 1 else dict(r=0, phi=0, z=0)
           for l in range(fmt.NUM_LAYERS)]
    track = Track(label, bank_id, fitted.state, pos, fitted.layer_mask, fitted.hit_idx, fitted.dchi2)
    track.col, track.row = col, row
    return track


def shifted(hit, dphi_mm, dz_mm):
    r = hit["r"] / 32.0
    return dict(r=hit["r"], phi=hit["phi"] + int(round(dphi_mm / r / BA)),
                z=hit["z"] + int(round(dz_mm * 64)))


def worst_increment(track):
    return max(range(fmt.NUM_LAYERS), key=lambda l: (track.dchi2[l], -l))


def make_banks(rng):
    default = regs.Bank()
    other = regs.Bank()
    other.ref_radius = 0x5000 + int(rng.integers(0, 0x400))
    other.chi2_cut_rphi = 0x0600
    other.chi2_cut_rz = 0x3FFF
    other.hit_var_rphi = [300] * fmt.NUM_LAYERS
    other.hit_var_z = [400] * fmt.NUM_LAYERS
    other.ms_rphi = [[0] * 16 for _ in range(fmt.NUM_LAYERS)]
    other.ms_z = [[0] * 16 for _ in range(fmt.NUM_LAYERS)]
    return [default, other]


# Directed cases
def loose_seed_noise(rng, banks):
    """Noise on layer 1 accepted under the loose seed, so the layer-2 increment is the largest."""
    for attempt in range(2000):
        qopt, phi0, cot, z0, (col, row) = random_helix(rng, banks[0])
        good = helix_hits(rng, qopt, phi0, cot, z0)
        offset = rng.uniform(0.4, 1.5) * rng.choice((-1.0, 1.0))
        layers = [[h] for h in good]
        layers[1] = [shifted(good[1], offset, 0.0)]
        track = fit_track("loose seed noise on layer 1", banks, 0, col, row, layers)
        refit, drop = rf.command(track, banks[0])
        if refit and worst_increment(track) == 2 and drop == 1:
            print("gen_vectors: loose-seed case after {} attempts, offset {:.2f} mm".format(
                attempt + 1, offset), flush=True)
            return track
    raise SystemExit("gen_vectors: no loose-seed case found")


def outer_noise(rng, banks):
    for _ in range(2000):
        qopt, phi0, cot, z0, (col, row) = random_helix(rng, banks[0])
        good = helix_hits(rng, qopt, phi0, cot, z0)
        layers = [[h] for h in good]
        layers[5] = [shifted(good[5], 0.5, 6.0)]
        track = fit_track("worst hit on layer 5", banks, 0, col, row, layers)
        refit, drop = rf.command(track, banks[0])
        if refit and drop == 5:
            return track
    raise SystemExit("gen_vectors: no outer-layer case found")


def straight_state(chi2_rphi, chi2_rz):
    state = kf.State()
    state.cov[fmt.COV_INDEX[(0, 0)]] = 1 << 10
    state.cov[fmt.COV_INDEX[(1, 1)]] = 1 << 14
    state.cov[fmt.COV_INDEX[(2, 2)]] = 1 << 12
    state.cov[fmt.COV_INDEX[(3, 3)]] = 1 << 16
    state.chi2_rphi = chi2_rphi
    state.chi2_rz = chi2_rz
    return state


def tie_tracks(banks):
    """Straight tracks on bank 1, whose layers share one variance, with equal residuals."""
    tracks = []
    patterns = (
        ("tie of layers 2 and 4", {2: 600, 4: 600}),
        ("tie of layers 0, 3 and 5", {0: -900, 3: 900, 5: -900}),
        ("all residuals zero", {}),
    )
    for label, offsets in patterns:
        hits = []
        for layer in range(fmt.NUM_LAYERS):
            hits.append(dict(r=int(700 * 32), phi=offsets.get(layer, 0), z=0))
        tracks.append(Track(label, 1, straight_state(5000, 100), hits, ALL_LAYERS))
    return tracks


def cut_edges(rng, banks):
    """Chi-squares at and around the cuts, with the export clamp at 16383."""
    qopt, phi0, cot, z0, (col, row) = random_helix(rng, banks[0])
    base = fit_track("cut edge base", banks, 0, col, row, [[h] for h in helix_hits(rng, qopt, phi0,
                                                                                      cot, z0)])
    tracks = []
    cut_rphi, cut_rz = banks[0].chi2_cut_rphi, banks[0].chi2_cut_rz
    for label, chi2_rphi, chi2_rz in (("chi2_rphi equal to its cut", cut_rphi, 0),
                                      ("chi2_rphi one above its cut", cut_rphi + 1, 0),
                                      ("chi2_rz equal to its cut", 0, cut_rz),
                                      ("chi2_rz one above its cut", 0, cut_rz + 1),
                                      ("both chi-squares at the ceiling", 65535, 65535)):
        track = Track(label, 0, kf.State.unpack(base.state.pack()), base.hit_pos, ALL_LAYERS,
                      base.hit_idx, base.dchi2)
        track.state.chi2_rphi = chi2_rphi
        track.state.chi2_rz = chi2_rz
        tracks.append(track)
    return tracks


def directed(rng, banks):
    tracks = [loose_seed_noise(rng, banks), outer_noise(rng, banks)]
    tracks += tie_tracks(banks)

    qopt, phi0, cot, z0, (col, row) = random_helix(rng, banks[0])
    passing = fit_track("passing six-layer track", banks, 0, col, row,
                        [[h] for h in helix_hits(rng, qopt, phi0, cot, z0)])
    tracks.append(passing)

    failing = loose_seed_noise(rng, banks)
    five = Track("five-layer failing track", 0, failing.state, failing.hit_pos,
                 ALL_LAYERS & ~(1 << 4), failing.hit_idx, failing.dchi2)
    five.hit_pos[4] = dict(r=0, phi=0, z=0)
    tracks.append(five)
    again = Track("refitted track failing again", 0, failing.state, failing.hit_pos, ALL_LAYERS,
                  failing.hit_idx, failing.dchi2)
    again.refit = 1
    tracks.append(again)
    tracks += cut_edges(rng, banks)

    # A cut of 16383 keeps every chi-square after the export clamp
    track = Track("chi-square above 16383 with the cut at 16383", 1, straight_state(100, 40000),
                  tie_tracks(banks)[0].hit_pos, ALL_LAYERS)
    tracks.append(track)
    return tracks


def realistic(rng, banks, count):
    """Generator tracks, some with a noise hit on a random layer, on both banks."""
    tracks = []
    for t in range(count):
        bank_id = 1 if t % 4 == 3 else 0
        qopt, phi0, cot, z0, (col, row) = random_helix(rng, banks[bank_id])
        good = helix_hits(rng, qopt, phi0, cot, z0)
        layers = [[h] for h in good]
        displaced = None
        if rng.random() < 0.6:
            displaced = int(rng.integers(0, fmt.NUM_LAYERS))
            layers[displaced] = [shifted(good[displaced], rng.normal(0.0, 0.6),
                                         rng.normal(0.0, 3.0))]
        if rng.random() < 0.2:
            layer = int(rng.integers(0, fmt.NUM_LAYERS))
            layers[layer].append(shifted(good[layer], rng.normal(0.0, 2.0), 0.0))
            displaced = None
        if rng.random() < 0.1:
            layers[int(rng.integers(0, fmt.NUM_LAYERS))] = []
            displaced = None
        track = fit_track("realistic", banks, bank_id, col, row, layers)
        track.displaced = displaced
        tracks.append(track)
    return tracks


def random_tracks(rng, count):
    """Random bit patterns in the state and the hits, to reach every clamp."""
    tracks = []
    for _ in range(count):
        state = kf.State()
        shift = int(rng.integers(0, 12))
        state.par = [fmt.to_signed(int(rng.integers(0, 1 << 27)), 27) >> shift for _ in range(5)]
        state.cov = [fmt.to_signed(int(rng.integers(0, 1 << 27)), 27) >> int(rng.integers(0, 16))
                     for _ in range(15)]
        state.chi2_rphi = int(rng.integers(0, 1 << 16))
        state.chi2_rz = int(rng.integers(0, 1 << 16))
        state.sat = int(rng.integers(0, 2))
        hits = [dict(r=int(rng.integers(0, 1 << 16)), phi=int(rng.integers(-(1 << 19), 1 << 19)),
                     z=int(rng.integers(-(1 << 17), 1 << 17))) for _ in range(fmt.NUM_LAYERS)]
        mask = ALL_LAYERS if rng.random() < 0.8 else int(rng.integers(0, 64))
        track = Track("random", int(rng.integers(0, 2)), state, hits, mask)
        track.refit = int(rng.random() < 0.1)
        tracks.append(track)
    return tracks


def main():
    out_dir = Path(sys.argv[1] if len(sys.argv) > 1 else ".")
    out_dir.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(SEED)
    banks = make_banks(rng)
    print("gen_vectors: FIT_D0 = {}".format(int(kf.FIT_D0)), flush=True)

    print("gen_vectors: directed cases", flush=True)
    cases = directed(rng, banks)
    print("gen_vectors: realistic tracks", flush=True)
    traffic = realistic(rng, banks, NUM_REALISTIC)
    print("gen_vectors: random states", flush=True)
    traffic += random_tracks(rng, NUM_RANDOM)

    # Traffic: directed cases one by one, a reset with tracks in flight, then streams
    ops = []
    tracks = []

    def send(track, gap=0):
        number = len(tracks)
        track.lane = number % LANES
        track.entry = (number // LANES) % ENTRIES
        track.slot = number % 8
        track.cand = number % 128
        tracks.append(track)
        ops.append("T {} {}".format(gap, len(tracks) - 1))

    for track in cases:
        send(track, gap=3)
    ops.append("W 0 0")

    # Failing tracks back to back until the queue is full, then passing tracks that must go through
    failing = [t for t in traffic if rf.command(t, banks[t.bank])[0] == 1][:QUEUE_FILL]
    passing = [t for t in traffic if rf.command(t, banks[t.bank])[0] == 0][:PASS_WHILE_FULL]
    if len(failing) < QUEUE_FILL or len(passing) < PASS_WHILE_FULL:
        raise SystemExit("gen_vectors: too few failing or passing tracks for the queue case")
    print("gen_vectors: queue case with {} failing and {} passing tracks".format(
        len(failing), len(passing)), flush=True)
    for track in failing:
        track = copy.copy(track)
        track.label = "queue fill"
        track.displaced = None
        send(track)
    for track in passing:
        track = copy.copy(track)
        track.label = "passing while full"
        track.displaced = None
        send(track)
        ops[-1] = "P" + ops[-1][1:]
    ops.append("W 0 0")
    for track in traffic[:20]:
        send(track)
    ops.append("R 5 0")
    for track in traffic[20:120]:
        send(track, gap=int(rng.integers(0, 3)) if rng.random() < 0.2 else 0)
    ops.append("S 200 0")
    for track in traffic[120:]:
        send(track, gap=int(rng.integers(0, 2)) if rng.random() < 0.1 else 0)
    ops.append("W 0 0")

    refits = 0
    differ = 0
    displaced = [0, 0, 0]
    with open(out_dir / "build.vec", "w", encoding="ascii") as handle:
        handle.write("{}\n".format(int(kf.FIT_D0)))
    with open(out_dir / "banks.vec", "w", encoding="ascii") as handle:
        for bank in banks:
            handle.write(hexw(regs.pack_bank(bank), BANK_W) + "\n")
    with open(out_dir / "tracks.vec", "w", encoding="ascii") as handle:
        for track in tracks:
            handle.write(hexw(track.pack(), TRACK_W) + "\n")
    # Expect every command from the refit model
    with open(out_dir / "expect.vec", "w", encoding="ascii") as handle:
        for track in tracks:
            refit, drop = rf.command(track, banks[track.bank])
            refits += refit
            if refit and track.label == "realistic" and drop != worst_increment(track):
                differ += 1
            if refit and getattr(track, "displaced", None) is not None:
                displaced[0] += 1
                displaced[1] += int(drop == track.displaced)
                displaced[2] += int(worst_increment(track) == track.displaced)
            handle.write("{} {}\n".format(refit, drop))
    # Tell the testbench when to hold off the output and when to reset
    with open(out_dir / "ops.vec", "w", encoding="ascii") as handle:
        handle.write("\n".join(ops) + "\n")
    with open(out_dir / "labels.txt", "w", encoding="ascii") as handle:
        for number, track in enumerate(tracks):
            handle.write("{} {}\n".format(number, track.label))

    print("gen_vectors: {} tracks, {} directed, {} refits expected, {} realistic refits where the "
          "largest increment names another layer".format(len(tracks), len(cases), refits, differ),
          flush=True)
    print("gen_vectors: {} refitted tracks with one displaced hit, the ranking names it in {}, the "
          "largest increment in {}".format(*displaced), flush=True)


if __name__ == "__main__":
    main()
