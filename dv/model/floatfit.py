# Float64 Kalman fit of one candidate

import math
from dataclasses import dataclass

import numpy as np

# Helix and format constants
K_CURV = 0.5 * 0.299792458e-3 * 3.8
BA = 2.0 * math.pi / (1 << 20)
K_BA = K_CURV / BA
NUM_COLS = 32
NUM_ROWS = 64
NUM_LAYERS = 6
BIN_HITS = 4
QH = 349525
PH = 233017
SEED_COV = 1 << 24
COV_EXP = (-18, -3, -13, -5)

# Register defaults of the geometry and Kalman sections
REF_RADIUS = 0x5140
PHI_ROW_SCALE = 0x4800
COL_STEP_SCALE = 0x474B
BEND_TOL = 2
HIT_VAR_RPHI = (557, 284, 139, 108, 65, 43)
HIT_VAR_Z = (164, 164, 164, 1475, 1475, 1475)
LAYER_RADII = (250.0, 350.0, 500.0, 680.0, 880.0, 1080.0)
MATERIAL_X0 = (0.015, 0.015, 0.015, 0.020, 0.020, 0.020)
CORDIC_ANGLES = (2097152, 1238021, 654136, 332050, 166669, 83416, 41718, 20860, 10430, 5215,
                 2608, 1304, 652, 326, 163, 81, 41, 20, 10, 5)
CORDIC_GAIN = 39797


def _ms_tables():
    """Scattering variance per layer and q/pT bucket, from the material of the inner layers."""
    rphi = [[0] * 16 for _ in range(NUM_LAYERS)]
    z = [[0] * 16 for _ in range(NUM_LAYERS)]
    for layer in range(NUM_LAYERS):
        for bucket in range(16):
            q = (bucket + 0.5) / 32.0
            var_rphi = 0.0
            var_z = 0.0
            for inner in range(layer):
                x = MATERIAL_X0[inner]
                theta = 0.0136 * q * math.sqrt(x) * (1.0 + 0.038 * math.log(x))
                lever = LAYER_RADII[layer] - LAYER_RADII[inner]
                var_rphi += (theta * lever) ** 2 / LAYER_RADII[layer] ** 2
                var_z += (theta * lever) ** 2
            rphi[layer][bucket] = min(65535, round(2.0 * var_rphi / BA ** 2))
            z[layer][bucket] = min(65535, round(1024.0 * var_z))
    return rphi, z


MS_RPHI, MS_Z = _ms_tables()


# Integer conversion of one hit, as the geometry unit does it


def _signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def _sat(value, width):
    return max(-(1 << (width - 1)), min((1 << (width - 1)) - 1, value))


def _wrap(value, width):
    return _signed(value, width)


@dataclass
class HitPoint:
    layer: int
    r: int
    phi: int
    z: int
    phit: int
    step: int
    col_lo: int
    col_hi: int
    win_valid: bool


def convert_hit(entry, layer, u, v, bend, sector_phi_code):
    xc = _signed(entry, 24)
    yc = _signed(entry >> 24, 24)
    cu = _signed(entry >> 48, 16)
    su = _signed(entry >> 64, 16)
    zc = _signed(entry >> 80, 18)
    bend_scale = _signed(entry >> 98, 16)
    quad = (entry >> 114) & 3
    v_flip = (entry >> 116) & 1

    x = _wrap(4 * xc + ((u * cu + (1 << 8)) >> 9), 28)
    y = _wrap(4 * yc + ((u * su + (1 << 8)) >> 9), 28)
    z = _sat(zc + (((-v if v_flip else v) + 2) >> 2), 18)

    # Vectoring CORDIC
    angle = _wrap(quad * (1 << 22) - sector_phi_code * 16 + 8, 24)
    for i, step_angle in enumerate(CORDIC_ANGLES):
        if y >= 0:
            x, y, angle = x + (y >> i), y - (x >> i), _wrap(angle + step_angle, 24)
        else:
            x, y, angle = x - (y >> i), y + (x >> i), _wrap(angle - step_angle, 24)
        x = _wrap(x, 28)
        y = _wrap(y, 28)
    phi = _wrap(angle >> 4, 20)
    xs = 0 if x < 0 else x >> 4
    r = max(0, min(0xFFFF, (xs * CORDIC_GAIN + (1 << 19)) >> 20))

    # Hough inputs and bend window
    step = _sat(((r - REF_RADIUS) * COL_STEP_SCALE + (1 << 15)) >> 16, 15)
    poff = (phi * PHI_ROW_SCALE + (1 << 29) + (1 << 11)) >> 12
    phit = _sat(poff - 16 * step, 21)
    column = (bend * bend_scale + (1 << 15)) >> 11
    low = column - BEND_TOL
    high = column + BEND_TOL
    win_valid = high >= 0 and low <= NUM_COLS - 1
    col_lo = min(max(low, 0), NUM_COLS - 1)
    col_hi = min(max(high, 0), NUM_COLS - 1)
    return HitPoint(layer, r, phi, z, phit, step, col_lo, col_hi, win_valid)


def marks(hit, col, row):
    """True when the hit marks bin (col, row) of its layer."""
    if not hit.win_valid or not hit.col_lo <= col <= hit.col_hi:
        return False
    left = hit.phit + col * hit.step
    right = left + hit.step
    return row in (min(left, right) >> 12, max(left, right) >> 12)


def bin_hits(hits, col, row):
    """Per layer, the first four hits in lane order that mark the bin."""
    out = [[] for _ in range(NUM_LAYERS)]
    for hit in hits:
        if len(out[hit.layer]) < BIN_HITS and marks(hit, col, row):
            out[hit.layer].append(hit)
    return out


def layer_order(counts):
    return sorted((l for l in range(NUM_LAYERS) if counts[l]), key=lambda l: (counts[l], l))


def fitted_bin(qopt, phit_ba):
    col = math.floor(qopt * 1.5 * NUM_COLS + 0.5 * NUM_COLS)
    row = math.floor(phit_ba * 18 * NUM_ROWS / (1 << 20) + 0.5 * NUM_ROWS)
    return col, row


# Filter in float64, units c/GeV, BA, 1 and mm


@dataclass
class FitResult:
    par: np.ndarray
    cov: np.ndarray
    chi2_rphi: float
    chi2_rz: float

    def export(self):
        """Track parameters at r = 0 as in the track word, phi0 in rad."""
        qopt, phit, cot, zt = self.par
        length = _arc(0.0, qopt)
        return {
            "qopt": qopt,
            "phi0": (phit - K_BA * length * qopt) * BA,
            "cot_theta": cot,
            "z0": zt + length * cot,
        }


def seed(col, row):
    par = np.array([(2 * col + 1 - NUM_COLS) * QH * 2.0 ** -25,
                    (2 * row + 1 - NUM_ROWS) * PH * 2.0 ** -9, 0.0, 0.0])
    cov = np.diag([SEED_COV * 2.0 ** (2 * c) for c in COV_EXP])
    return par, cov


def _series(x):
    x2 = x * x
    return x2 / 6.0 + 3.0 * x2 * x2 / 40.0, x2 / 2.0 + 3.0 * x2 * x2 / 8.0


def _arc(radius, qopt):
    rt = REF_RADIUS / 32.0
    g, _ = _series(K_CURV * radius * qopt)
    gt, _ = _series(K_CURV * rt * qopt)
    return radius * (1.0 + g) - rt * (1.0 + gt)


def predict(par, radius):
    qopt, phit, cot, zt = par
    rt = REF_RADIUS / 32.0
    g, gp = _series(K_CURV * radius * qopt)
    gt, gpt = _series(K_CURV * rt * qopt)
    length = radius * (1.0 + g) - rt * (1.0 + gt)
    deriv = radius * (1.0 + gp) - rt * (1.0 + gpt)
    h = np.array([[-K_BA * deriv, 1.0, 0.0, 0.0], [0.0, 0.0, length, 1.0]])
    return phit - K_BA * length * qopt, zt + length * cot, h


def update(par, cov, hit):
    radius = hit.r / 32.0
    phi_pred, z_pred, h = predict(par, radius)
    bucket = min(15, int(abs(par[0]) * 32.0))
    v = np.diag([(HIT_VAR_RPHI[hit.layer] + MS_RPHI[hit.layer][bucket]) / 2.0,
                 (HIT_VAR_Z[hit.layer] + MS_Z[hit.layer][bucket]) / 1024.0])
    res = np.array([hit.phi - phi_pred, hit.z / 64.0 - z_pred])
    s = h @ cov @ h.T + v
    s_inv = np.linalg.inv(s)
    pht = cov @ h.T
    gain = pht @ s_inv
    par = par + gain @ res
    cov = cov - gain @ pht.T
    weighted = res @ s_inv
    return par, cov, weighted[0] * res[0], weighted[1] * res[1]


def fit(col, row, hits, order):
    """Fit one hit per layer in the given layer order from the seed of bin (col, row)."""
    par, cov = seed(col, row)
    chi2_rphi = 0.0
    chi2_rz = 0.0
    by_layer = {hit.layer: hit for hit in hits}
    for layer in order:
        par, cov, d_rphi, d_rz = update(par, cov, by_layer[layer])
        chi2_rphi += d_rphi
        chi2_rz += d_rz
    return FitResult(par, cov, chi2_rphi, chi2_rz)


def fit_candidate(col, row, lists):
    """Best-four expansion over the bin's hit lists, the best record's fit and its hits."""
    counts = [len(items) for items in lists]
    par, cov = seed(col, row)
    kept = [(0.0, par, cov, 0.0, 0.0, [])]
    for layer in layer_order(counts):
        children = []
        for _, par, cov, chi2_rphi, chi2_rz, chosen in kept:
            for k, hit in enumerate(lists[layer]):
                child, child_cov, d_rphi, d_rz = update(par, cov, hit)
                total = chi2_rphi + d_rphi + chi2_rz + d_rz
                children.append((total, child, child_cov, chi2_rphi + d_rphi, chi2_rz + d_rz,
                                 chosen + [(layer, k)]))
        children.sort(key=lambda item: item[0])
        kept = children[:4]
    _, par, cov, chi2_rphi, chi2_rz, chosen = kept[0]
    return FitResult(par, cov, chi2_rphi, chi2_rz), chosen
