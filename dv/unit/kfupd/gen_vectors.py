#!/usr/bin/env python3
"""Requests and expected results for the Kalman worker testbench.

Expected values come from the bit-exact model of the Kalman specification. The script also fits the
realistic tracks in float64 and reports the worst difference of the integer fit from it.
"""

import math
import random
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from otf_model import formats as fmt  # noqa: E402
from otf_model import kfupd as kf  # noqa: E402
from otf_model import regs  # noqa: E402

SEED = 20261220
NUM_TRACKS = 1000
NUM_RANDOM_PSD = 1500
NUM_RANDOM_RAW = 600
NUM_SEEDS = 300

BA = 2.0 * math.pi / (1 << 20)
K_CURV = 0.5 * 0.299792458e-3 * 3.8
RADII = (250.0, 350.0, 500.0, 680.0, 880.0, 1080.0)
SIGMA_U = (0.025, 0.025, 0.025, 0.030, 0.030, 0.030)
SIGMA_V = (0.40, 0.40, 0.40, 1.20, 1.20, 1.20)
PAR_LSB = (-25, -9, -23, -14, -18)
COV_EXP = (-18, -3, -13, -5, -14)
NP = kf.NP

# Fields of bank_cfg_t, most significant first
BANK_FIELDS = (
    ("link_enable", 12, None), ("marker_timeout", 16, None), ("sector_phi", 20, None),
    ("ref_radius", 16, None), ("phi_row_scale", 16, None), ("col_step_scale", 16, None),
    ("bend_tol", 3, None), ("majority", 3, None), ("chi2_cut_rphi", 14, None),
    ("chi2_cut_rz", 14, None), ("qopt_cut", 16, None), ("overlap_band", 20, None),
    ("seed_cov", 27, (5,)), ("hit_var_rphi", 16, (6,)), ("hit_var_z", 16, (6,)),
    ("ms_rphi", 16, (6, 16)), ("ms_z", 16, (6, 16)),
)


def pack_bank(bank):
    word = 0
    for name, width, dims in BANK_FIELDS:
        value = getattr(bank, name)
        if dims is None:
            items = [value]
        elif len(dims) == 1:
            items = list(reversed(value))
        else:
            items = [v for row in reversed(value) for v in reversed(row)]
        for item in items:
            word = (word << width) | (item & fmt.mask(width))
    return word


def hexw(value, width):
    return format(value & fmt.mask(width), "0{}x".format((width + 3) // 4))


# Float64 filter with the same prediction, Jacobian and variances
def float_state(state):
    x = np.array([state.par[i] * 2.0 ** PAR_LSB[i] for i in range(NP)])
    cov = np.zeros((NP, NP))
    for i in range(NP):
        for j in range(NP):
            cov[i, j] = state.cov[fmt.COV_INDEX[(i, j)]] * 2.0 ** (COV_EXP[i] + COV_EXP[j])
    return x, cov


def float_update(x, cov, chi2, r, rt, phi, z, v0, v1):
    g = lambda u: u * u / 6.0 + 3.0 * u ** 4 / 40.0
    gp = lambda u: u * u / 2.0 + 3.0 * u ** 4 / 8.0
    kba = K_CURV / BA
    xr, xt = K_CURV * r * x[0], K_CURV * rt * x[0]
    length = (r - rt) + r * g(xr) - rt * g(xt)
    deriv = (r - rt) + r * gp(xr) - rt * gp(xt)
    h = np.zeros((2, NP))
    h[0, 0], h[0, 1], h[1, 2], h[1, 3] = -kba * deriv, 1.0, length, 1.0
    res = np.array([phi - (x[1] - kba * x[0] * length), z - (x[3] + x[2] * length)])
    s = h @ cov @ h.T + np.diag([v0, v1])
    sinv = np.linalg.inv(s)
    gain = cov @ h.T @ sinv
    w = sinv @ res
    return x + gain @ res, cov - gain @ h @ cov, (chi2[0] + res[0] * w[0], chi2[1] + res[1] * w[1])


class Vectors:
    def __init__(self, banks):
        self.banks = banks
        self.requests = []
        self.results = []
        self.tag = 0

    def add(self, state, hit, layer, bank, gap=0):
        req = kf.Request(self.tag & 0xFFFF, layer, bank, state, fmt.GPOS.pack(**hit))
        req = kf.Request.unpack(req.pack())
        self.tag += 1
        result = kf.update(req, self.banks[bank])
        self.requests.append((gap, req))
        self.results.append(result)
        return result


def track_hits(rng, qopt, phi0, cot, z0):
    curv = K_CURV * qopt
    hits = []
    for layer, radius in enumerate(RADII):
        r = radius + rng.uniform(-6.0, 6.0)
        arc = math.asin(curv * r) / curv if curv != 0 else r
        phi = phi0 - math.asin(curv * r) + rng.normal(0.0, SIGMA_U[layer] / r)
        z = z0 + cot * arc + rng.normal(0.0, SIGMA_V[layer])
        hits.append(dict(r=int(round(r * 32)), phi=int(round(phi / BA)), z=int(round(z * 64))))
    return hits


def realistic(vec, rng, count):
    """Seeded candidates fitted layer by layer, chained through the model."""
    errors = []
    sat_count = 0
    for t in range(count):
        bank_id = 1 if t % 5 == 4 else 0
        bank = vec.banks[bank_id]
        inv_pt = rng.uniform(1.0 / 100.0, 1.0 / 3.0)
        qopt = inv_pt * rng.choice((-1.0, 1.0))
        phi0 = rng.uniform(-0.17, 0.17)
        cot = math.sinh(rng.uniform(-1.0, 1.0))
        z0 = rng.normal(0.0, 50.0)
        phit = phi0 - math.asin(K_CURV * qopt * bank.ref_radius / 32.0)
        col = min(31, max(0, int(math.floor((qopt + 1.0 / 3.0) * 48.0))))
        row = min(63, max(0, int(math.floor(phit / BA * 1152.0 / (1 << 20) + 32.0))))
        state = kf.seed(col, row, bank)
        x, cov = float_state(state)
        chi2 = (0.0, 0.0)
        for layer, hit in enumerate(track_hits(rng, qopt, phi0, cot, z0)):
            bucket = min(15, abs(state.par[0]) >> 20)
            v0 = bank.hit_var_rphi[layer] + bank.ms_rphi[layer][bucket]
            v1 = bank.hit_var_z[layer] + bank.ms_z[layer][bucket]
            state = vec.add(state, hit, layer, bank_id, gap=rng.integers(0, 3) if t % 7 == 0 else 0).state
            x, cov, chi2 = float_update(x, cov, chi2, hit["r"] / 32.0, bank.ref_radius / 32.0,
                                        hit["phi"], hit["z"] / 64.0, v0 / 2.0, v1 / 1024.0)
        if state.sat:
            sat_count += 1
        if bank_id != 0 or state.sat or max(state.chi2_rphi, state.chi2_rz) == kf.CHI2_MAX:
            continue
        xi, _ = float_state(state)
        err = list(np.abs(xi - x) / np.sqrt(np.diag(cov)))
        for j, value in enumerate((state.chi2_rphi, state.chi2_rz)):
            err.append(abs(value / 64.0 - chi2[j]) / max(1.0, chi2[j]))
        errors.append(err)
    return np.array(errors), sat_count


def random_psd_state(rng):
    """A state with a positive definite covariance spread over the formats."""
    state = kf.State()
    for i in range(NP):
        state.par[i] = int(rng.integers(-(1 << 26), 1 << 26) >> int(rng.integers(0, 8)))
    factor = rng.normal(size=(NP, NP))
    cov = factor @ factor.T + np.diag(rng.uniform(0.01, 1.0, NP))
    scale = 2.0 ** rng.uniform(2.0, 12.9, NP)
    for i in range(NP):
        for j in range(i, NP):
            value = cov[i, j] * scale[i] * scale[j] / math.sqrt(cov[i, i] * cov[j, j]) * 0.999
            state.cov[fmt.COV_INDEX[(i, j)]] = int(value)
    state.chi2_rphi = int(rng.integers(0, 1 << 16))
    state.chi2_rz = int(rng.integers(0, 1 << 16))
    state.sat = int(rng.integers(0, 8) == 0)
    return state


def random_hit(rng):
    return dict(r=int(rng.integers(0, 1 << 16)), phi=int(rng.integers(-(1 << 19), 1 << 19)),
                z=int(rng.integers(-(1 << 17), 1 << 17)))


def raw_state(rng):
    state = kf.State()
    state.par = [fmt.to_signed(int(rng.integers(0, 1 << 27)), 27) for _ in range(5)]
    state.cov = [fmt.to_signed(int(rng.integers(0, 1 << 27)), 27) for _ in range(15)]
    state.chi2_rphi = int(rng.integers(0, 1 << 16))
    state.chi2_rz = int(rng.integers(0, 1 << 16))
    state.sat = int(rng.integers(0, 2))
    return state


def make_banks(rng):
    default = regs.Bank()
    other = regs.Bank()
    other.ref_radius = 0x5000 + int(rng.integers(0, 0x400))
    other.seed_cov = [int(rng.integers(1 << 20, 1 << 25)) for _ in range(5)]
    other.hit_var_rphi = [int(rng.integers(1, 1 << 16)) for _ in range(6)]
    other.hit_var_z = [int(rng.integers(1, 1 << 16)) for _ in range(6)]
    other.ms_rphi = [[int(rng.integers(0, 1 << 16)) for _ in range(16)] for _ in range(6)]
    other.ms_z = [[int(rng.integers(0, 1 << 16)) for _ in range(16)] for _ in range(6)]
    return [default, other]


def export_line(state, bank, num_cols, num_rows):
    out = kf.export(state, bank, num_cols, num_rows)
    fields = (out.qopt, 16), (out.phi0, 18), (out.cot_theta, 16), (out.z0, 16), (out.d0, 16), \
        (out.chi2_rphi, 14), (out.chi2_rz, 14), (out.sat, 1), (out.col, 5), (out.row, 6), \
        (int(out.on_grid), 1), (out.phit, 20)
    return " ".join(hexw(v, w) for v, w in fields)


def main():
    out_dir = Path(sys.argv[1] if len(sys.argv) > 1 else ".")
    out_dir.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(SEED)
    banks = make_banks(rng)
    vec = Vectors(banks)

    print("gen_vectors: realistic tracks", flush=True)
    errors, sat_tracks = realistic(vec, rng, NUM_TRACKS)
    worst = errors.max(axis=0)
    p99 = np.percentile(errors, 99, axis=0)
    realistic_count = len(vec.requests)

    print("gen_vectors: random states with positive definite covariance", flush=True)
    for k in range(NUM_RANDOM_PSD):
        state = random_psd_state(rng)
        if k % 3 == 0:
            hit = random_hit(rng)
        else:
            hit = dict(r=int(RADII[k % 6] * 32), phi=int(rng.integers(-40000, 40000)),
                       z=int(rng.integers(-70000, 70000)))
        vec.add(state, hit, int(rng.integers(0, 8)), int(rng.integers(0, 2)),
                gap=int(rng.integers(0, 4)) if k % 5 == 0 else 0)

    print("gen_vectors: raw random states", flush=True)
    for _ in range(NUM_RANDOM_RAW):
        vec.add(raw_state(rng), random_hit(rng), int(rng.integers(0, 8)), int(rng.integers(0, 2)))

    sat_results = sum(1 for r in vec.results if r.state.sat)
    with open(out_dir / "banks.vec", "w", encoding="ascii") as handle:
        for bank in banks:
            handle.write(hexw(pack_bank(bank), 3565) + "\n")
    with open(out_dir / "req.vec", "w", encoding="ascii") as handle:
        for gap, req in vec.requests:
            handle.write("{} {}\n".format(gap, hexw(req.pack(), kf.REQ.width)))
    with open(out_dir / "res.vec", "w", encoding="ascii") as handle:
        for result in vec.results:
            handle.write(hexw(result.pack(), kf.RES.width) + "\n")

    print("gen_vectors: seeds and exports", flush=True)
    with open(out_dir / "seed.vec", "w", encoding="ascii") as handle:
        for _ in range(NUM_SEEDS):
            col, row, bank = int(rng.integers(0, 32)), int(rng.integers(0, 64)), int(rng.integers(0, 2))
            state = kf.seed(col, row, banks[bank])
            handle.write("{:x} {:x} {:x} {}\n".format(col, row, bank,
                                                       hexw(state.pack(), fmt.KF_STATE_W)))
    with open(out_dir / "export.vec", "w", encoding="ascii") as handle:
        states = [r.state for r in vec.results]
        for k, state in enumerate(states):
            bank = k & 1
            handle.write("{:x} {} {}\n".format(bank, hexw(state.pack(), fmt.KF_STATE_W),
                                               export_line(state, banks[bank], 32, 64)))

    print("gen_vectors: {} requests ({} from {} realistic tracks), {} results with sat set".format(
        len(vec.requests), realistic_count, NUM_TRACKS, sat_results))
    print("gen_vectors: realistic tracks with sat set: {}".format(sat_tracks))
    print("gen_vectors: {} tracks on the default bank compared with float64".format(len(errors)))
    for name, values in (("worst", worst), ("99th percentile", p99)):
        print("gen_vectors: {} |integer - float64| / sigma: q/pT {:.4f} phiT {:.4f} cot {:.4f} "
              "zT {:.4f}, relative chi-square r-phi {:.4f} r-z {:.4f}".format(name, *values))


if __name__ == "__main__":
    main()
