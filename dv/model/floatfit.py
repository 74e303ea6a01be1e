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
COV_EXP = (-18, -3, -13, -5, -14)

# An r-z increment counts once cot(theta) is known better than this, because before that it only
# measures the track against the seed prior
PRIOR_COT_VAR = 1.0 / 64.0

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


# Filter in float64, units c/GeV, BA, 1, mm and mm
#
# The filter follows the generator's physics rather than the integer worker: the exact helix with
# impact parameter, its exact Jacobian, and scattering from the material of the inner layers at
# the parent's q/pT and cot(theta).


def _asin_ratio(x):
    """asin(x) / x and its derivative."""
    if abs(x) < 1e-4:
        x2 = x * x
        return 1.0 + x2 / 6.0 + 3.0 * x2 * x2 / 40.0, x / 3.0 + 3.0 * x2 * x / 10.0
    x = max(-1.0 + 1e-12, min(1.0 - 1e-12, x))
    ratio = math.asin(x) / x
    return ratio, (1.0 / math.sqrt(1.0 - x * x) - ratio) / x


def helix(radius, qopt, d0=0.0):
    """Azimuth turned and transverse arc length from the point of closest approach to radius.

    Returns (angle, angle_q, angle_d0, arc, arc_q, arc_d0), the angle in rad with
    phi(radius) = phi0 - angle, and the derivatives by q/pT and d0.
    """
    u = K_CURV * qopt
    scale = 1.0 - 2.0 * u * d0
    numerator = u * (radius * radius + d0 * d0) - d0
    sine = numerator / (radius * scale)
    sine = max(-1.0 + 1e-12, min(1.0 - 1e-12, sine))
    slope = 1.0 / math.sqrt(1.0 - sine * sine)
    sine_u = (radius * radius - d0 * d0) / (radius * scale * scale)
    sine_d = (2.0 * u * numerator - scale * scale) / (radius * scale * scale)

    chord2 = max(0.0, (radius * radius - d0 * d0) / scale)
    chord = math.sqrt(chord2)
    chord_u = chord * d0 / scale
    chord_d = ((u * (radius * radius - d0 * d0) - d0 * scale) / (scale * scale) / chord
               if chord > 0.0 else 0.0)
    ratio, ratio_slope = _asin_ratio(u * chord)
    arc = chord * ratio
    arc_u = chord_u * ratio + chord * ratio_slope * (chord + u * chord_u)
    arc_d = chord_d * (ratio + chord * ratio_slope * u)
    return (math.asin(sine), K_CURV * slope * sine_u, slope * sine_d,
            arc, K_CURV * arc_u, arc_d)


def reference_radius():
    return REF_RADIUS / 32.0


def predict(par, radius, rt=None):
    """Predicted phi (BA) and z (mm) at radius, and the Jacobian H over the fitted parameters."""
    rt = reference_radius() if rt is None else rt
    qopt, phit, cot, zt = par[:4]
    d0 = par[4] if len(par) > 4 else 0.0
    at = helix(radius, qopt, d0)
    ref = helix(rt, qopt, d0)
    length = at[3] - ref[3]
    h = np.zeros((2, len(par)))
    h[0, 0] = (ref[1] - at[1]) / BA
    h[0, 1] = 1.0
    h[1, 0] = cot * (at[4] - ref[4])
    h[1, 2] = length
    h[1, 3] = 1.0
    if len(par) > 4:
        h[0, 4] = (ref[2] - at[2]) / BA
        h[1, 4] = cot * (at[5] - ref[5])
    return phit + (ref[0] - at[0]) / BA, zt + cot * length, h


def scattering(layer, qopt, cot):
    """Variance that the material inside layer adds to its hit, in BA^2 and mm^2.

    The generator scatters a track of momentum pT / sin(theta) through a path of x / sin(theta)
    radiation lengths, and a polar kick moves cot(theta) by (1 + cot^2) times the angle.
    """
    stretch = 1.0 + cot * cot
    path = math.sqrt(stretch)
    var_phi = 0.0
    var_z = 0.0
    for inner in range(layer):
        x = MATERIAL_X0[inner] * path
        theta = 0.0136 * abs(qopt) / path * math.sqrt(x) * (1.0 + 0.038 * math.log(x))
        lever = LAYER_RADII[layer] - LAYER_RADII[inner]
        var_phi += stretch * (theta * lever / LAYER_RADII[layer]) ** 2
        var_z += stretch * stretch * (theta * lever) ** 2
    return var_phi / (BA * BA), var_z


@dataclass
class FitResult:
    par: np.ndarray
    cov: np.ndarray
    chi2_rphi: float
    chi2_rz: float

    def export(self):
        """Track parameters at the point of closest approach as in the track word, phi0 in rad."""
        qopt, phit, cot, zt = self.par[:4]
        d0 = self.par[4] if len(self.par) > 4 else 0.0
        ref = helix(reference_radius(), qopt, d0)
        return {
            "qopt": qopt,
            "phi0": phit * BA + ref[0],
            "cot_theta": cot,
            "z0": zt - cot * ref[3],
            "d0": d0,
        }


def state_at_reference(qopt, phi0, cot, z0, d0=0.0, fit_d0=True):
    """State vector at rT of a helix given at its point of closest approach."""
    ref = helix(reference_radius(), qopt, d0)
    par = [qopt, (phi0 - ref[0]) / BA, cot, z0 + cot * ref[3]]
    if fit_d0:
        par.append(d0)
    return np.array(par)


def seed(col, row, fit_d0=True):
    size = 5 if fit_d0 else 4
    par = np.zeros(size)
    par[0] = (2 * col + 1 - NUM_COLS) * QH * 2.0 ** -25
    par[1] = (2 * row + 1 - NUM_ROWS) * PH * 2.0 ** -9
    cov = np.diag([SEED_COV * 2.0 ** (2 * c) for c in COV_EXP[:size]])
    return par, cov


def update(par, cov, hit):
    radius = hit.r / 32.0
    phi_pred, z_pred, h = predict(par, radius)
    ms_phi, ms_z = scattering(hit.layer, par[0], par[2])
    v = np.diag([HIT_VAR_RPHI[hit.layer] / 2.0 + ms_phi, HIT_VAR_Z[hit.layer] / 1024.0 + ms_z])
    res = np.array([hit.phi - phi_pred, hit.z / 64.0 - z_pred])
    s = h @ cov @ h.T + v
    s_inv = np.linalg.inv(s)
    pht = cov @ h.T
    gain = pht @ s_inv
    weighted = res @ s_inv
    part_rz = weighted[1] * res[1] if cov[2, 2] < PRIOR_COT_VAR else 0.0
    par = par + gain @ res
    cov = cov - gain @ pht.T
    return par, cov, weighted[0] * res[0], part_rz


def fit(col, row, hits, order, fit_d0=True):
    """Fit one hit per layer in the given layer order from the seed of bin (col, row)."""
    par, cov = seed(col, row, fit_d0)
    chi2_rphi = 0.0
    chi2_rz = 0.0
    by_layer = {hit.layer: hit for hit in hits}
    for layer in order:
        par, cov, d_rphi, d_rz = update(par, cov, by_layer[layer])
        chi2_rphi += d_rphi
        chi2_rz += d_rz
    return FitResult(par, cov, chi2_rphi, chi2_rz)


def fit_candidate(col, row, lists, fit_d0=True, every_kept=False):
    """Best-four expansion over the bin's hit lists, the best record's fit and its hits.

    With every_kept, the fits and hits of all kept records are returned, best first.
    """
    counts = [len(items) for items in lists]
    par, cov = seed(col, row, fit_d0)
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
    records = [(FitResult(par, cov, chi2_rphi, chi2_rz), chosen)
               for _, par, cov, chi2_rphi, chi2_rz, chosen in kept]
    return records if every_kept else records[0]
