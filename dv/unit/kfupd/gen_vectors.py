#!/usr/bin/env python3
# Kalman worker unit vectors

import copy
import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import floatfit  # noqa: E402
from otf_model import formats as fmt  # noqa: E402
from otf_model import kfupd as kf  # noqa: E402
from otf_model import regs  # noqa: E402

SEED = 20261220
NUM_TRACKS = 1000
NUM_RANDOM_PSD = 1500
NUM_RANDOM_RAW = 600
NUM_SEEDS = 300
D0_SIGMA = 0.3

BA = 2.0 * math.pi / (1 << 20)
K_CURV = 0.5 * 0.299792458e-3 * 3.8
K_BA = K_CURV / BA
RADII = (250.0, 350.0, 500.0, 680.0, 880.0, 1080.0)
LAYERS = (0, 1, 2, 3, 4, 5)
OUTER_FIRST = (5, 0, 1, 2, 3, 4)

SIGMA_U = (0.025, 0.025, 0.025, 0.030, 0.030, 0.030)
SIGMA_V = (0.40, 0.40, 0.40, 1.20, 1.20, 1.20)
PAR_LSB = (-25, -9, -23, -14, -18)
COV_EXP = (-18, -3, -13, -5, -14)
NAMES = ("q/pT", "phiT", "cot", "zT", "d0")
PRIOR_COT_VAR = 1.0 / 64.0

# Ends of the register ranges that the worker supports: REF_RADIUS over the layers' radial span, the
# variance of a 10 um r-phi resolution at 1,080 mm (2 (0.01 / 1080 / BA)^2 = 4.78, rounded up) and the
# largest seed variance
REF_RADIUS_MIN = 250 * 32
REF_RADIUS_MAX = 1080 * 32
RPHI_VAR_MIN = 5
SEED_COV_MAX = (1 << 26) - 1
RANGE_TRACKS = 8

# Largest z0 difference of the outer-first directed track from the float fit, in units of the float RMS
# resolution of z0 on generator tracks
Z0_RMS = 0.564
STEEP_Z0_LIMIT = 0.1

def hexw(value, width):
    return format(value & fmt.mask(width), "0{}x".format((width + 3) // 4))


# Float reference of the specification: series helix, registers, buckets and factor tables


def float_state(state, nump):
    x = np.array([state.par[i] * 2.0 ** PAR_LSB[i] for i in range(nump)])
    cov = np.zeros((nump, nump))
    for i in range(nump):
        for j in range(nump):
            cov[i, j] = state.cov[fmt.COV_INDEX[(i, j)]] * 2.0 ** (COV_EXP[i] + COV_EXP[j])
    return x, cov


def float_update(x, cov, chi2, hit, layer, bank):
    nump = len(x)
    r = hit["r"] / 32.0
    rt = bank.ref_radius / 32.0
    bucket = min(15, int(abs(x[0]) * 32.0))
    polar = min(15, int(abs(x[2]) * 8.0))
    ratio2 = (abs(x[0]) * 32.0 / (bucket + 0.5)) ** 2
    v0 = bank.hit_var_rphi[layer] + bank.ms_rphi[layer][bucket] * ratio2 * kf.FR[polar] / 256.0
    v1 = bank.hit_var_z[layer] + bank.ms_z[layer][bucket] * ratio2 * kf.FZ[polar] / 256.0

    def series(u):
        return u * u / 6.0 + 3.0 * u ** 4 / 40.0

    def slope(u):
        return u * u / 2.0 + 3.0 * u ** 4 / 8.0

    def lever(u):
        return 1.0 - 1.5 * u * u - 0.625 * u ** 4

    def series_slope(u):
        return u / 3.0 + 0.3 * u ** 3

    xr, xt = K_CURV * r * x[0], K_CURV * rt * x[0]
    length = (r - rt) + r * series(xr) - rt * series(xt)
    deriv = (r - rt) + r * slope(xr) - rt * slope(xt)
    h = np.zeros((2, nump))
    h[0, 0], h[0, 1], h[1, 2], h[1, 3] = -K_BA * deriv, 1.0, length, 1.0
    h[1, 0] = x[2] * K_CURV * (r * r * series_slope(xr) - rt * rt * series_slope(xt))
    phi_pred = x[1] - K_BA * x[0] * length
    if nump == 5:
        h[0, 4] = (lever(xr) / r - lever(xt) / rt) / BA
        phi_pred += h[0, 4] * x[4]
    res = np.array([hit["phi"] - phi_pred, hit["z"] / 64.0 - (x[3] + x[2] * length)])
    s = h @ cov @ h.T + np.diag([v0 / 2.0, v1 / 1024.0])
    sinv = np.linalg.inv(s)
    gain = cov @ h.T @ sinv
    w = sinv @ res
    part_rz = res[1] * w[1] if cov[2, 2] < PRIOR_COT_VAR else 0.0
    return x + gain @ res, cov - gain @ h @ cov, (chi2[0] + res[0] * w[0], chi2[1] + part_rz)


class Vectors:
    """Requests of one build and the model's results."""

    def __init__(self, banks, fit_d0):
        self.banks = banks
        self.fit_d0 = fit_d0
        self.nump = 5 if fit_d0 else 4
        self.requests = []
        self.results = []
        self.phases = []
        self.tag = 0

    def use_bank1(self, bank):
        """Give bank 1 new values for the requests that follow."""
        self.phases.append((len(self.requests), bank))
        self.banks = [self.banks[0], bank]

    def add(self, state, hit, layer, bank, gap=0):
        req = kf.Request(self.tag & 0xFFFF, layer, bank, state, fmt.GPOS.pack(**hit))
        req = kf.Request.unpack(req.pack())
        self.tag += 1
        result = kf.update(req, self.banks[bank], self.fit_d0)
        self.requests.append((gap, req))
        self.results.append(result)
        return result


def track_hits(rng, qopt, phi0, cot, z0, d0, radii=RADII, smear=True):
    hits = []
    for layer, radius in enumerate(radii):
        r = radius + (rng.uniform(-6.0, 6.0) if smear else 0.0)
        angle, _, _, arc, _, _ = floatfit.helix(r, qopt, d0)
        phi = phi0 - angle + (rng.normal(0.0, SIGMA_U[layer] / r) if smear else 0.0)
        z = z0 + cot * arc + (rng.normal(0.0, SIGMA_V[layer]) if smear else 0.0)
        hits.append(dict(r=int(round(r * 32)), phi=int(round(phi / BA)), z=int(round(z * 64))))
    return hits


def seed_bin(qopt, phi0, d0, bank):
    phit = phi0 - floatfit.helix(bank.ref_radius / 32.0, qopt, d0)[0]
    col = min(31, max(0, int(math.floor((qopt + 1.0 / 3.0) * 48.0))))
    row = min(63, max(0, int(math.floor(phit / BA * 1152.0 / (1 << 20) + 32.0))))
    return col, row


def fit_track(vec, rng, bank_id, qopt, phi0, cot, z0, d0, gaps=False, errors=None, order=LAYERS,
              cot_var=None, finals=None, any_bank=False):
    """Seed a candidate from its bin, fit six layers through the model and the float reference.

    The layers are taken in the given order, and cot_var replaces the seed variance of cot(theta).
    With finals, the last integer state and float vector are appended to it. Errors are taken on bank 0,
    or on either bank with any_bank.
    """
    bank = vec.banks[bank_id]
    col, row = seed_bin(qopt, phi0, d0, bank)
    state = kf.seed(col, row, bank, fit_d0=vec.fit_d0)
    if cot_var is not None:
        state.cov[fmt.COV_INDEX[(2, 2)]] = cot_var
    x, cov = float_state(state, vec.nump)
    chi2 = (0.0, 0.0)
    hits = track_hits(rng, qopt, phi0, cot, z0, d0)
    for layer in order:
        gap = int(rng.integers(0, 3)) if gaps else 0
        state = vec.add(state, hits[layer], layer, bank_id, gap).state
        x, cov, chi2 = float_update(x, cov, chi2, hits[layer], layer, bank)
    if errors is not None and (bank_id == 0 or any_bank) and not state.sat \
            and max(state.chi2_rphi, state.chi2_rz) < kf.CHI2_MAX:
        xi, _ = float_state(state, vec.nump)
        err = list(np.abs(xi - x) / np.sqrt(np.diag(cov)))
        for j, value in enumerate((state.chi2_rphi, state.chi2_rz)):
            err.append(abs(value / 64.0 - chi2[j]) / max(1.0, chi2[j]))
        errors.append(err)
    if finals is not None:
        finals.append((state, x))
    return state


def z0_of(par, ref_radius):
    """z0 in mm of a float state vector at REF_RADIUS."""
    d0 = par[4] if len(par) > 4 else 0.0
    return par[3] - par[2] * floatfit.helix(ref_radius / 32.0, par[0], d0)[3]


def realistic(vec, rng, count):
    """Generator-like candidates, one in five on bank 1."""
    errors = []
    sat_count = 0
    for t in range(count):
        bank_id = 1 if t % 5 == 4 else 0
        inv_pt = rng.uniform(1.0 / 100.0, 1.0 / 3.0)
        qopt = inv_pt * rng.choice((-1.0, 1.0))
        phi0 = rng.uniform(-0.17, 0.17)
        cot = math.sinh(rng.uniform(-1.0, 1.0))
        z0 = rng.normal(0.0, 50.0)
        d0 = rng.normal(0.0, D0_SIGMA) if vec.fit_d0 else 0.0
        order = OUTER_FIRST if t % 10 == 3 else LAYERS
        state = fit_track(vec, rng, bank_id, qopt, phi0, cot, z0, d0, gaps=t % 7 == 0, errors=errors,
                          order=order)
        sat_count += state.sat
    return errors, sat_count


def directed(vec, rng):
    """Steep and 3 GeV tracks, the first r-z update from the seed, and saturating updates."""
    bank = vec.banks[0]
    errors = []
    first = len(vec.requests)

    # Steep tracks near |eta| = 1, both signs and both charges
    for eta in (0.98, 1.0, -1.0, 1.02):
        for qopt in (0.2, -0.05):
            fit_track(vec, rng, 0, qopt, 0.05, math.sinh(eta), rng.normal(0.0, 50.0),
                      0.2 if vec.fit_d0 else 0.0, errors=errors)

    # 3 GeV tracks, central and steep
    for qopt, eta in ((1.0 / 3.0, 0.0), (-1.0 / 3.0, 0.3), (0.333, -0.95), (-0.333, 1.0)):
        fit_track(vec, rng, 0, qopt, -0.08, math.sinh(eta), 10.0, -0.15 if vec.fit_d0 else 0.0,
                  errors=errors)

    # First r-z update from the seed prior, on every layer and with a steep track
    for layer, radius in enumerate(RADII):
        state = kf.seed(int(rng.integers(0, 32)), int(rng.integers(0, 64)), bank, fit_d0=vec.fit_d0)
        z = radius * math.sinh(1.0) + 100.0
        vec.add(state, dict(r=int(radius * 32), phi=int(rng.integers(-20000, 20000)), z=int(z * 64)),
                layer, 0)

    # Second r-z update from the seed prior, with the two hits on both sides of REF_RADIUS
    for inner, outer, bank_id in ((1, 4, 0), (4, 1, 0), (0, 5, 0), (2, 3, 1)):
        state = kf.seed(int(rng.integers(0, 32)), int(rng.integers(0, 64)), vec.banks[bank_id],
                        fit_d0=vec.fit_d0)
        for layer in (inner, outer):
            radius = RADII[layer]
            z = 30.0 + radius * math.sinh(0.9)
            state = vec.add(state, dict(r=int(radius * 32), phi=int(rng.integers(-20000, 20000)),
                                        z=int(z * 64)), layer, bank_id).state

    # A 3 GeV track at eta = 1 with its outermost hit first, where H1 is largest
    finals = []
    fit_track(vec, rng, 0, 1.0 / 3.0, 0.02, math.sinh(1.0), 50.0, 0.0, errors=errors, order=OUTER_FIRST,
              finals=finals)
    state, x = finals[0]
    xi, _ = float_state(state, vec.nump)
    steep_z0 = abs(z0_of(xi, bank.ref_radius) - z0_of(x, bank.ref_radius)) / Z0_RMS

    # Seed variances of cot(theta) on both sides of 2^20 and far below, which the regime does not depend on
    for cot_var in (1, (1 << 20) - 1, 1 << 20):
        fit_track(vec, rng, 0, -0.1, -0.04, math.sinh(0.6), -20.0, 0.0, cot_var=cot_var)
    for _ in range(20):
        fit_track(vec, rng, 0, rng.uniform(-1.0 / 3.0, 1.0 / 3.0), rng.uniform(-0.17, 0.17),
                  math.sinh(rng.uniform(-1.0, 1.0)), rng.normal(0.0, 50.0),
                  rng.normal(0.0, D0_SIGMA) if vec.fit_d0 else 0.0, errors=errors, cot_var=(1 << 20) - 1)

    # Widest lever, from a hit at the largest radius to one at the beam line
    state = kf.seed(10, 50, bank, fit_d0=vec.fit_d0)
    for radius in ((1 << 16) - 1, 0):
        state = vec.add(state, dict(r=radius, phi=300, z=-64 * 40), 5, 0).state

    # Prior regime that ends after one update on the random bank, when the first child loses its minor
    state = kf.seed(7, 12, vec.banks[1], fit_d0=vec.fit_d0)
    child = vec.add(state, dict(r=int(RADII[2] * 32), phi=-800, z=64 * 300), 2, 1).state
    state = kf.State(child.par, child.cov, child.chi2_rphi, child.chi2_rz, child.sat)
    vec.add(state, dict(r=int(RADII[5] * 32), phi=-900, z=64 * 700), 5, 1)

    # Residual beyond the range of rp
    state = kf.seed(16, 32, bank, fit_d0=vec.fit_d0)
    vec.add(state, dict(r=int(RADII[3] * 32), phi=(1 << 19) - 1, z=0), 3, 0)

    # q/pT at both ends of its range, so x saturates on the outer layer
    for qopt in ((1 << 26) - 1, -(1 << 26)):
        state = kf.seed(16, 32, bank, fit_d0=vec.fit_d0)
        state.par[0] = qopt
        vec.add(state, dict(r=int(RADII[5] * 32), phi=0, z=0), 5, 0)

    # cot(theta) variance on both sides of the bound of the r-z increment
    for variance in (kf.PRIOR_COT_VAR - 1, kf.PRIOR_COT_VAR):
        state = kf.seed(16, 32, bank, fit_d0=vec.fit_d0)
        state.cov[fmt.COV_INDEX[(2, 2)]] = variance
        state.cov[fmt.COV_INDEX[(3, 3)]] = 1 << 14
        vec.add(state, dict(r=int(RADII[4] * 32), phi=0, z=64 * 200), 4, 0)

    # Radius below 81.5 mm, where A saturates and flags only the five-parameter build
    state = kf.seed(16, 32, bank, fit_d0=vec.fit_d0)
    vec.add(state, dict(r=50 * 32, phi=100, z=64), 0, 0)
    vec.add(state, dict(r=0, phi=0, z=0), 0, 0)

    # d0 at the end of its range on a small radius, beyond the range of rp
    state = kf.seed(20, 40, bank, fit_d0=vec.fit_d0)
    state.par[4] = -(1 << 26)
    vec.add(state, dict(r=90 * 32, phi=0, z=0), 0, 0)
    return len(vec.requests) - first, errors, steep_z0


# Updates of the model's stress runs that the previous arithmetic flagged or left with a broken invariant,
# from parents without sat that keep the invariants. Each bank gives REF_RADIUS, HIT_VAR_RPHI, HIT_VAR_Z,
# SEED_COV and whether the scattering tables are at their maximum. Each update gives the layer, r, phi, z
# and the packed parent state in hexadecimal.
STRESS_UPDATES = [
    ((8000, [5, 5, 5, 5, 5, 5], [1, 1, 1, 1, 1, 1], 16777216, False), [
        (0, 8385, -10205, -13841,
         "f5c71c3f155564800000000000020000000000000000000100000000000000000000000000100000"
         "0000000000000000000000000000200000000000000"),
        (0, 8385, -9802, 5268,
         "f6aaaa7f155564800000000000020000000000000000000100000000000000000000000000100000"
         "0000000000000000000000000000200000000000000"),
        (0, 8385, -9802, 5268,
         "f6aaaa7f40000c800000000000020000000000000000000100000000000000000000000000100000"
         "0000000000000000000000000000200000000000000"),
        (4, 28552, -408, 37177,
         "71c72015555480000000000002000000000000000000010000000000000000000000000010000000"
         "00000000000000000000000000200000000000000"),
        (0, 8007, 556, 10382,
         "1fffc01c13948f8548c2d0089a88020680c7be308ffffe8a00000860000257fffff4000000a058d7"
         "4dffffeb4000010809a66cff15396000001bffffff7ff70440011e5c00820000"),
        (2, 16388, 170, 21305,
         "1ffffd80143fb78537f2a0090bee020fa3801231e00000020000003fffffe8000000000000200022"
         "e9ffffffc00000000000fbfff82ba00000040000007fffe7d000106400b505e6"),
        (0, 8001, 4573, 984,
         "4e38e7fc000048000000000000200000000000000000001000000000000000000000000001000000"
         "000000000000000000000000000200000000000000"),
        (0, 8001, 4573, 984,
         "4e38e7feaaaac8000000000000200000000000000000001000000000000000000000000001000000"
         "000000000000000000000000000200000000000000"),
        (0, 8384, 21008, -13103,
         "140000bf6aaab4800000000000020000000000000000000100000000000000000000000000100000"
         "0000000000000000000000000000200000000000000"),
    ]),
    ((8000, [89, 46, 22, 12, 7, 5], [1, 1, 1, 1, 1, 1], 16777216, False), [
        (3, 21772, -315, -21125,
         "ff8e38ffeaaaac800000000000020000000000000000000100000000000000000000000000100000"
         "0000000000000000000000000000200000000000000"),
        (3, 21772, -315, -21125,
         "71c72015555480000000000002000000000000000000010000000000000000000000000010000000"
         "00000000000000000000000000200000000000000"),
        (2, 16388, -133, -15295,
         "4abbf3a290fbb4d88001efec0159c3820114f000003f0000003ffffe380000000000002008ef0200"
         "00017fffffb8005822ff3ddf1ffffff40000047ff99d20013284011405e0"),
    ]),
    ((8000, [5, 5, 5, 5, 5, 5], [1, 65535, 1, 65535, 1, 65535], 16777216, False), [
        (4, 28550, -1012, 46257,
         "376c18c19b068b9c7fd6e999fc97c683954a700000240024141fffff0fff6c438012e7f00dbcbc00"
         "0000ffffffe0006feefe44badffffff4000003fff337b003751801ee0000"),
        (0, 8387, -2628, 13311,
         "fdc71c7fc00004800000000000020000000000000000000100000000000000000000000000100000"
         "0000000000000000000000000000200000000000000"),
        (0, 8387, -2628, 13311,
         "fdc71c7feaaaac800000000000020000000000000000000100000000000000000000000000100000"
         "0000000000000000000000000000200000000000000"),
    ]),
    ((8000, [5, 5, 5, 5, 5, 5], [1, 1, 1, 1, 1, 1], 16777216, True), [
        (3, 21765, -2321, -42580,
         "1fffb2afe1d303f83e428fd73a980003a447d7ec7000000a00331b7fffff9bfee457003c56602306"
         "fbfffffc000001481dae51fcbbdfdfffff6800003182b74760d3a44200cc0000"),
    ]),
    ((8000, [557, 284, 139, 108, 65, 43], [1, 1, 1, 1, 1, 1], 16777216, False), [
        (1, 11205, -93, 10468,
         "daec0fb8a903068e9ff5cd21f84399c1c062380000160000007fffff6c0000000000004005168c00"
         "000000000000004f87ff2b06bffffff8000001fffd7ae001e19a009e3f54"),
        (1, 11590, -2, 10774,
         "daec0fb8a903068e9ff5cd21f84399c1c062380000160000007fffff6c0000000000004005168c00"
         "000000000000004f87ff2b06bffffff8000001fffd7ae001e19a009e3f54"),
        (1, 11205, -93, 10468,
         "9b880fc00e8305f0dff5b9c9f845298183c7500000030000005fffff5000000000000040039f7a00"
         "00003ffffff800418bff3e625ffffffc0000027ffe995001cd0000a05920"),
    ]),
    ((8000, [5, 5, 5, 5, 5, 5], [1, 1, 1, 1, 1, 1], 67108863, False), [
        (0, 8001, 4286, -11361,
         "40000226aaa85ffffff80000007fffffe00000000000003ffffff000000000000000000003ffffff"
         "0000000000000000000000000007fffffe00000000"),
        (0, 8387, -3259, -9992,
         "fce38e3fc00005ffffff80000007fffffe00000000000003ffffff000000000000000000003fffff"
         "f0000000000000000000000000007fffffe00000000"),
        (0, 8387, -3259, -9992,
         "fce38e3feaaaadffffff80000007fffffe00000000000003ffffff000000000000000000003fffff"
         "f0000000000000000000000000007fffffe00000000"),
    ]),
    ((8000, [43, 43, 43, 43, 43, 43], [8, 48, 1, 1, 1, 1], 16777216, False), [
        (3, 22145, 7056, 38741,
         "2e2781daea306acb2905a858bfbb7fbc1311a180000000000011fffffbbfffffd8000009000b47c0"
         "000000000000000055afeed97e0000000000002ffff38600412aa005c0456"),
    ]),
    ((16000, [5, 5, 5, 5, 5, 5], [1, 1, 1, 1, 1, 1], 16777216, False), [
        (0, 8009, -493, 1114,
         "1fff9ef40518f900c0d89f967ab021d14547ed7827ffffd8000001bffffef00000090000021ff06f"
         "620000000000000000c9a8fd23c02000002000000680004f6008416e009c0000"),
    ]),
    ((16000, [43, 43, 43, 43, 43, 43], [8, 48, 1, 1, 1, 1], 16777216, False), [
        (5, 34561, -5061, 41925,
         "1ffe75d4262e3284e6cd4f9cf26dfd18dc806c2d400000060000007ffffff3ffffff0000002ffee0"
         "6800000000000008000810ffcbfae0000000000000000109e0006d16024dfffe"),
    ]),
    ((24000, [43, 43, 43, 43, 43, 43], [8, 48, 1, 1, 1, 1], 16777216, False), [
        (2, 16000, 10565, -16801,
         "946bcc750d7b3e342091868c06d5f946e0517ffffc040000a5fffff7d800015b800016f06c4769ff"
         "ffae3ffffac00e6414f7381d20000614000063fedeef502e02a400200000"),
        (2, 16001, -2062, -23818,
         "1fff5f77bbd767fa7b557fd3805e03f9aa86fb26cffffa260000cd9ffff3bc0001b880001db06625"
         "f9ffffaa3ffffa600d0534f7812da0000720000077fef6e9b02af27e003c0000"),
        (2, 16001, -2062, -23818,
         "cae7bbda367a7baf0fd4389603bee9c6fb3b7ffffc770000cd7ffff8940001b880001db0662ca5ff"
         "ffb37ffffaf80ce781f780d5c00005a000005efef832602ad64000900000"),
    ]),
]


def stress_updates(vec):
    """The flagged and failing updates of the stress runs, on bank 1."""
    original = vec.banks[1]
    first = len(vec.requests)
    for (radius, var_rphi, var_z, seed_cov, ms_max), updates in STRESS_UPDATES:
        bank = range_bank(regs.Bank(), radius, var_z, var_rphi, seed_cov)
        if ms_max:
            bank.ms_rphi = [[(1 << 16) - 1] * 16 for _ in range(6)]
            bank.ms_z = [[(1 << 16) - 1] * 16 for _ in range(6)]
        vec.use_bank1(bank)
        for layer, r, phi, z, parent in updates:
            vec.add(kf.State.unpack(int(parent, 16)), dict(r=r, phi=phi, z=z), layer, 1)
    vec.use_bank1(original)
    return len(vec.requests) - first


def range_bank(base, ref_radius=None, var_z=None, var_rphi=None, seed_cov=None):
    """A copy of a bank with some Kalman registers replaced."""
    bank = copy.deepcopy(base)
    if ref_radius is not None:
        bank.ref_radius = ref_radius
    if var_z is not None:
        bank.hit_var_z = list(var_z)
    if var_rphi is not None:
        bank.hit_var_rphi = list(var_rphi)
    if seed_cov is not None:
        bank.seed_cov = [seed_cov] * 5
    return bank


def range_ends(vec, rng):
    """Candidates on bank 1 at the ends of the register ranges that the worker supports."""
    default = regs.Bank()
    original = vec.banks[1]
    first = len(vec.requests)
    low_z = [1] * 6
    low_rphi = [RPHI_VAR_MIN] * 6
    settings = []
    for radius in (REF_RADIUS_MIN, REF_RADIUS_MAX):
        settings.append(range_bank(default, radius, low_z, low_rphi))
        settings.append(range_bank(default, radius))
        settings.append(range_bank(default, radius, seed_cov=SEED_COV_MAX))
    for var_z0 in (8, 48):
        settings.append(range_bank(default, var_z=[var_z0] + default.hit_var_z[1:]))
        settings.append(range_bank(default, var_z=[var_z0] + default.hit_var_z[1:], var_rphi=low_rphi))
    for bank in settings:
        vec.use_bank1(bank)
        for _ in range(RANGE_TRACKS):
            inv_pt = rng.uniform(1.0 / 100.0, 1.0 / 3.0)
            fit_track(vec, rng, 1, inv_pt * rng.choice((-1.0, 1.0)), rng.uniform(-0.17, 0.17),
                      math.sinh(rng.uniform(-1.0, 1.0)), rng.normal(0.0, 50.0),
                      rng.normal(0.0, D0_SIGMA) if vec.fit_d0 else 0.0)
        # A steep track near |eta| = 1, a 3 GeV track, and one with its outermost hit first
        fit_track(vec, rng, 1, 0.12, 0.05, math.sinh(0.99), rng.normal(0.0, 50.0),
                  0.2 if vec.fit_d0 else 0.0)
        fit_track(vec, rng, 1, -1.0 / 3.0, -0.06, math.sinh(0.4), 15.0, -0.1 if vec.fit_d0 else 0.0)
        fit_track(vec, rng, 1, 1.0 / 3.0, 0.02, math.sinh(-1.0), -30.0, 0.0, order=OUTER_FIRST)
        # The first r-z update from the seed on the innermost layer
        for z in (0.0, 100.0, -200.0):
            state = kf.seed(16, 32, bank, fit_d0=vec.fit_d0)
            vec.add(state, dict(r=int(RADII[0] * 32) + int(rng.integers(0, 400)), phi=0, z=int(z * 64)), 0, 1)
        # A saturating update, a residual beyond the range of rp
        state = kf.seed(16, 32, bank, fit_d0=vec.fit_d0)
        vec.add(state, dict(r=int(RADII[3] * 32), phi=(1 << 19) - 1, z=0), 3, 1)
    vec.use_bank1(original)
    return len(vec.requests) - first, len(settings)


def negative_minors(vec):
    """Results without sat whose parent had positive variances and nonnegative minors, and that have not."""
    def clean(cov):
        var = [cov[fmt.COV_INDEX[(i, i)]] for i in range(vec.nump)]
        if min(var) < 1:
            return False
        return all(var[i] * var[j] >= cov[fmt.COV_INDEX[(i, j)]] ** 2
                   for i in range(vec.nump) for j in range(i + 1, vec.nump))
    count = 0
    for (_, req), result in zip(vec.requests, vec.results):
        if not req.state.sat and clean(req.state.cov) and not result.state.sat and not clean(result.state.cov):
            count += 1
    return count


# Sets of rows 2 to 4 of the r-z minor table in doc/design_review.rst, drawn from their own generator so
# that the sets above keep their draws
RZ_MINOR_SEED = 20261221
COT_SEED_COV = 0xFFFFF
COT_TRACKS = 150
COT_DIRECTED_SEED_COV = (1, 0xFFFFF, 0x100000)
SWEEP_VAR_Z = (1, 8, 48)
SWEEP_R = range(8000, 8417, 8)
SWEEP_Z = (0, 6400, -12800)
ACCURACY_PAR = 0.1
ACCURACY_CHI2 = 0.05
ACCURACY_TARGET = 0.99
ACCURACY_COMPARED = 0.95


def seed_cov_cot(vec, rng):
    """Realistic candidates on bank 1 with the defaults except SEED_COV[2], and seeds on both sides of 2^20."""
    default = regs.Bank()
    bank = copy.deepcopy(default)
    bank.seed_cov[2] = COT_SEED_COV
    vec.use_bank1(bank)
    first = len(vec.requests)
    errors = []
    for t in range(COT_TRACKS):
        inv_pt = rng.uniform(1.0 / 100.0, 1.0 / 3.0)
        qopt = inv_pt * rng.choice((-1.0, 1.0))
        phi0 = rng.uniform(-0.17, 0.17)
        cot = math.sinh(rng.uniform(-1.0, 1.0))
        z0 = rng.normal(0.0, 50.0)
        d0 = rng.normal(0.0, D0_SIGMA) if vec.fit_d0 else 0.0
        order = OUTER_FIRST if t % 10 == 3 else LAYERS
        fit_track(vec, rng, 1, qopt, phi0, cot, z0, d0, gaps=t % 7 == 0, errors=errors, order=order,
                  any_bank=True)

    # Take the seeds from the bank, in both layer orders
    for seed_cov in COT_DIRECTED_SEED_COV:
        bank = copy.deepcopy(default)
        bank.seed_cov[2] = seed_cov
        vec.use_bank1(bank)
        for order in (LAYERS, OUTER_FIRST):
            fit_track(vec, rng, 1, 0.15, 0.03, math.sinh(0.8), 25.0, 0.1 if vec.fit_d0 else 0.0, order=order)
    return len(vec.requests) - first, errors


def word_minor_excess(state):
    """|P(2, 2) P(3, 3) - P(2, 3)^2 - D'| over what two LSBs of rounding in each word and 2^-16 of D' allow.

    The exact words of a seed's child have the minor D', so only these roundings may separate the two.
    """
    p22 = state.cov[fmt.COV_INDEX[(2, 2)]]
    p23 = state.cov[fmt.COV_INDEX[(2, 3)]]
    p33 = state.cov[fmt.COV_INDEX[(3, 3)]]
    mant, exp = kf.minor_fields(state.minor)
    carried = mant * 2 ** exp
    allowed = 2 * (p22 + p33 + 2 * abs(p23)) + carried / 65536.0
    return abs(p22 * p33 - p23 * p23 - carried) / allowed


def first_rz_sweep(vec):
    """First r-z update on layer 0 from the seed of bin (16, 32), over r and z, for small HIT_VAR_Z[0]."""
    default = regs.Bank()
    first = len(vec.requests)
    worst = 0.0
    for var_z0 in SWEEP_VAR_Z:
        bank = range_bank(default, var_z=[var_z0] + default.hit_var_z[1:])
        vec.use_bank1(bank)
        for radius in SWEEP_R:
            for z in SWEEP_Z:
                state = kf.seed(16, 32, bank, fit_d0=vec.fit_d0)
                result = vec.add(state, dict(r=radius, phi=0, z=z), 0, 1)
                if not result.state.sat:
                    worst = max(worst, word_minor_excess(result.state))
    return len(vec.requests) - first, worst


def accuracy_share(errors, nump):
    """Share of tracks within the accuracy rule, 10% of sigma in every parameter and 5% in each chi-square."""
    if not errors:
        return 0.0
    limits = np.array([ACCURACY_PAR] * nump + [ACCURACY_CHI2] * 2)
    return float(np.mean(np.all(np.array(errors) <= limits, axis=1)))


def check_accuracy(name, title, errors, fitted, nump, failures):
    """Print the share of a bank's compared tracks within the rule, and fail below the target or coverage."""
    share = accuracy_share(errors, nump)
    print("gen_vectors: {} build, {}: {} of {} tracks compared with float64, {:.2%} within the accuracy rule "
          "(target {:.0%})".format(name, title, len(errors), fitted, share, ACCURACY_TARGET), flush=True)
    if errors:
        labels = list(NAMES[:nump]) + ["chi2 r-phi", "chi2 r-z"]
        print("gen_vectors: {} build, {}, worst: {}".format(name, title, ", ".join(
            "{} {:.4f}".format(label, v) for label, v in zip(labels, np.array(errors).max(axis=0)))), flush=True)
    if len(errors) < ACCURACY_COMPARED * fitted:
        failures.append("{} build, {}: only {} of {} tracks without sat or a full chi-square".format(
            name, title, len(errors), fitted))
    if not share >= ACCURACY_TARGET:
        failures.append("{} build, {}: {:.2%} of the tracks within the accuracy rule".format(name, title, share))


def random_psd_state(rng, nump):
    """A state with a positive definite covariance spread over the formats."""
    state = kf.State()
    for i in range(nump):
        state.par[i] = int(rng.integers(-(1 << 26), 1 << 26) >> int(rng.integers(0, 8)))
    factor = rng.normal(size=(nump, nump))
    cov = factor @ factor.T + np.diag(rng.uniform(0.01, 1.0, nump))
    scale = 2.0 ** rng.uniform(2.0, 12.9, nump)
    for i in range(nump):
        for j in range(i, nump):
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


def random_states(vec, rng):
    for k in range(NUM_RANDOM_PSD):
        state = random_psd_state(rng, vec.nump)
        if k % 3 == 0:
            hit = random_hit(rng)
        else:
            hit = dict(r=int(RADII[k % 6] * 32), phi=int(rng.integers(-40000, 40000)),
                       z=int(rng.integers(-70000, 70000)))
        vec.add(state, hit, int(rng.integers(0, 8)), int(rng.integers(0, 2)),
                gap=int(rng.integers(0, 4)) if k % 5 == 0 else 0)
    for _ in range(NUM_RANDOM_RAW):
        vec.add(raw_state(rng), random_hit(rng), int(rng.integers(0, 8)), int(rng.integers(0, 2)))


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


def export_line(state, bank, fit_d0):
    out = kf.export(state, bank, 32, 64, fit_d0)
    fields = (out.qopt, 16), (out.phi0, 18), (out.cot_theta, 16), (out.z0, 16), (out.d0, 16), \
        (out.chi2_rphi, 14), (out.chi2_rz, 14), (out.sat, 1), (out.col, 5), (out.row, 6), \
        (int(out.on_grid), 1), (out.phit, 20)
    return " ".join(hexw(v, w) for v, w in fields)


def write_build(out_dir, suffix, vec, rng):
    """Write the request, result, seed and export vectors of one build."""
    with open(out_dir / "req{}.vec".format(suffix), "w", encoding="ascii") as handle:
        for gap, req in vec.requests:
            handle.write("{} {}\n".format(gap, hexw(req.pack(), kf.REQ.width)))
    with open(out_dir / "res{}.vec".format(suffix), "w", encoding="ascii") as handle:
        for result in vec.results:
            handle.write(hexw(result.pack(), kf.RES.width) + "\n")
    with open(out_dir / "phase{}.vec".format(suffix), "w", encoding="ascii") as handle:
        for at, bank in vec.phases:
            handle.write("{} {}\n".format(at, hexw(regs.pack_bank(bank), regs.bank_width())))
    with open(out_dir / "seed{}.vec".format(suffix), "w", encoding="ascii") as handle:
        for _ in range(NUM_SEEDS):
            col, row, bank = int(rng.integers(0, 32)), int(rng.integers(0, 64)), int(rng.integers(0, 2))
            state = kf.seed(col, row, vec.banks[bank], fit_d0=vec.fit_d0)
            handle.write("{:x} {:x} {:x} {}\n".format(col, row, bank, hexw(state.pack(), fmt.KF_STATE_W)))
    with open(out_dir / "export{}.vec".format(suffix), "w", encoding="ascii") as handle:
        for k, result in enumerate(vec.results):
            bank = k & 1
            handle.write("{:x} {} {}\n".format(bank, hexw(result.state.pack(), fmt.KF_STATE_W),
                                               export_line(result.state, vec.banks[bank], vec.fit_d0)))


def report(name, vec, realistic_count, directed_count, errors, sat_tracks):
    sat_results = sum(1 for r in vec.results if r.state.sat)
    print("gen_vectors: {} build, {} requests ({} realistic, {} directed), {} results with sat set, "
          "{} realistic tracks with sat set".format(name, len(vec.requests), realistic_count,
                                                    directed_count, sat_results, sat_tracks))
    errors = np.array(errors)
    labels = ["{} {{:.4f}}".format(NAMES[i]) for i in range(vec.nump)] + ["chi2 r-phi {:.4f}", "chi2 r-z {:.4f}"]
    print("gen_vectors: {} build, {} tracks on the default bank compared with float64".format(name, len(errors)))
    for title, values in (("worst", errors.max(axis=0)), ("99th percentile", np.percentile(errors, 99, axis=0))):
        print("gen_vectors: {} |integer - float64| / sigma, chi-squares relative: {}".format(
            title, ", ".join(label.format(v) for label, v in zip(labels, values))))


def main():
    out_dir = Path(sys.argv[1] if len(sys.argv) > 1 else ".")
    out_dir.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(SEED)
    banks = make_banks(rng)
    with open(out_dir / "banks.vec", "w", encoding="ascii") as handle:
        for bank in banks:
            handle.write(hexw(regs.pack_bank(bank), regs.bank_width()) + "\n")

    failures = []
    rz_minor_failures = []
    for fit_d0, suffix, name in ((False, "", "four-parameter"), (True, "_d0", "five-parameter")):
        vec = Vectors(banks, fit_d0)
        print("gen_vectors: {} build, realistic tracks".format(name), flush=True)
        errors, sat_tracks = realistic(vec, rng, NUM_TRACKS)
        realistic_count = len(vec.requests)
        print("gen_vectors: {} build, directed updates".format(name), flush=True)
        directed_count, directed_errors, steep_z0 = directed(vec, rng)
        print("gen_vectors: {} build, register range ends".format(name), flush=True)
        range_count, range_banks = range_ends(vec, rng)
        stress_count = stress_updates(vec)
        print("gen_vectors: {} build, random states".format(name), flush=True)
        random_states(vec, rng)
        print("gen_vectors: {} build, SEED_COV[2] of {:#x} and the first r-z update sweep".format(
            name, COT_SEED_COV), flush=True)
        rz_minor_rng = np.random.default_rng(RZ_MINOR_SEED)
        original = vec.banks[1]
        cot_count, cot_errors = seed_cov_cot(vec, rz_minor_rng)
        print("gen_vectors: {} build, {} updates on SEED_COV[2] = {:#x}".format(name, cot_count, COT_SEED_COV),
              flush=True)
        sweep_count, sweep_excess = first_rz_sweep(vec)
        vec.use_bank1(original)
        print("gen_vectors: {} build, seeds and exports".format(name), flush=True)
        write_build(out_dir, suffix, vec, rng)
        report(name, vec, realistic_count, directed_count, errors + directed_errors, sat_tracks)
        range_sat = sum(1 for r in vec.results[realistic_count + directed_count:][:range_count] if r.state.sat)
        stress_first = realistic_count + directed_count + range_count
        stress_sat = sum(1 for r in vec.results[stress_first:stress_first + stress_count] if r.state.sat)
        negative = negative_minors(vec)
        print("gen_vectors: {} build, {} updates on {} banks at the register range ends ({} with sat set), "
              "{} results with a negative minor or variance from a clean parent without sat".format(
                  name, range_count, range_banks, range_sat, negative), flush=True)
        print("gen_vectors: {} build, {} updates from the stress runs ({} with sat set)".format(
            name, stress_count, stress_sat), flush=True)
        if negative:
            failures.append(name)

        # Check the realistic candidates of both banks against the accuracy target, and the words against D'
        check_accuracy(name, "default bank", errors, NUM_TRACKS - NUM_TRACKS // 5, vec.nump, rz_minor_failures)
        check_accuracy(name, "SEED_COV[2] = {:#x}".format(COT_SEED_COV), cot_errors, COT_TRACKS, vec.nump,
                       rz_minor_failures)
        print("gen_vectors: {} build, {} first r-z updates with HIT_VAR_Z[0] of {}, word minor off D' by at "
              "most {:.3f} of its rounding bound".format(name, sweep_count, ", ".join(str(v) for v in SWEEP_VAR_Z),
                                                        sweep_excess), flush=True)
        if not sweep_excess <= 1.0:
            rz_minor_failures.append("{} build, word minor beyond its rounding bound from D'".format(name))

        # Check the outer-first 3 GeV track against the float fit
        print("gen_vectors: {} build, 3 GeV track at eta = 1 in layer order 5, 0 to 4, z0 off by {:.4f} "
              "of the RMS (limit {})".format(name, steep_z0, STEEP_Z0_LIMIT), flush=True)
        if not steep_z0 <= STEEP_Z0_LIMIT:
            failures.append(name)
    for reason in rz_minor_failures:
        print("gen_vectors: FAILED: {}".format(reason), flush=True)
    if failures:
        raise SystemExit("gen_vectors: outer-first track beyond the limit or a negative minor in the {} build".format(
            " and ".join(failures)))

    if rz_minor_failures:
        raise SystemExit("gen_vectors: {} failed checks of the r-z minor sets".format(len(rz_minor_failures)))


if __name__ == "__main__":
    main()
