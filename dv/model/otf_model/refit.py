# Refit decision and hit ranking

import os

from . import formats as fmt
from .kfupd import D1, D2, G1, G2, KBA, KI, KR, bitlen, num_params, place, recip_seed, rshr, shf

CHI2_EXPORT_MAX = 16383
CONTRIBUTION_MAX = (1 << 24) - 1
RECIP_MAX = 131071
FULL_MASK = (1 << fmt.NUM_LAYERS) - 1

# Every refit decision of every chain is appended here when it holds a list
journal = None

# Tag, refits and refits discarded of every event, in order, when it holds a list
event_counts = None


def build_enabled():
    """HIT_DROP_REFIT of the build under test, from the environment (default 1)."""
    value = os.environ.get("HIT_DROP_REFIT", "1").strip()
    if value not in ("0", "1"):
        raise ValueError("HIT_DROP_REFIT must be 0 or 1, not {!r}".format(value))
    return value == "1"


sat = fmt.saturate


# Decision

def fails_cut(state, bank):
    """Either chi-square above its cut, compared as select compares the track word."""
    rphi = min(state.chi2_rphi, CHI2_EXPORT_MAX)
    rz = min(state.chi2_rz, CHI2_EXPORT_MAX)
    return rphi > bank.chi2_cut_rphi or rz > bank.chi2_cut_rz


def wanted(track, bank):
    """A six-layer track without the refit flag that fails a chi-square cut."""
    return track.layer_mask == FULL_MASK and not track.refit and fails_cut(track.state, bank)


def command(track, bank):
    """The command field pair (refit, drop_layer) that the stage gives for a track."""
    if wanted(track, bank):
        return 1, drop_layer(track.state, track.hit_pos, bank)
    return 0, 0


# Ranking

def radian_over(radius):
    """One radian in BA over the radius, from the interpolated reciprocal seed without a Newton step."""
    if radius == 0:
        return 0
    size = bitlen(radius)
    return sat(rshr(recip_seed(radius << (26 - size)) * KI, 3 + size), 18)


def predict(par, r, phi, z, rt, fit_d0=None):
    """Prediction of the final state at the hit: H0, L, the d0 lever W and the residuals rp and rz."""
    five = num_params(fit_d0) == 5
    d0 = par[4] if five else 0
    qh = par[0] >> 9
    dr = r - rt

    kr = rshr(r * KR, 16)
    krt = rshr(rt * KR, 16)
    x = sat(rshr(kr * qh, 15), 18)
    xt = sat(rshr(krt * qh, 15), 18)

    x2 = rshr(x * x, 17)
    x4 = rshr(x2 * x2, 17)
    xt2 = rshr(xt * xt, 17)
    xt4 = rshr(xt2 * xt2, 17)

    g = rshr(x2 * G1 + x4 * G2, 17)
    gp = rshr(x2 * D1 + x4 * D2, 17)
    gt = rshr(xt2 * G1 + xt4 * G2, 17)
    gpt = rshr(xt2 * D1 + xt4 * D2, 17)

    eg = r * g - rt * gt
    ed = r * gp - rt * gpt

    corr = sat(rshr(eg, 12), 18)
    length = sat(rshr(dr * (1 << 17) + eg, 16), 18)
    deriv = sat(rshr(dr * (1 << 17) + ed, 16), 18)
    h0 = sat(rshr(-(deriv * KBA), 17), 18)
    bend = sat(rshr((par[0] * dr) * (1 << 5) + par[0] * corr, 21), 27)

    # Lever of d0
    lever = 0
    if five:
        m = rshr(12 * x2 + 5 * x4, 3)
        mt = rshr(12 * xt2 + 5 * xt4, 3)
        lever = sat(rshr(radian_over(r) * ((1 << 17) - m) - radian_over(rt) * ((1 << 17) - mt), 17), 18)

    rp = sat(phi * (1 << 9) - par[1] + rshr(bend * KBA, 15) - rshr(d0 * lever, 15), 27)
    rz = sat(z * (1 << 8) - par[3] - rshr(par[2] * length, 15), 27)
    return h0, length, lever, rp, rz


def residual_variances(cov, h0, length, lever, v0, v1):
    """V - HPH' of both views, floored at V / 16 and at one LSB."""
    def element(i, j):
        return cov[fmt.COV_INDEX[(min(i, j), max(i, j))]]

    # Phi row (H0, 1, 0, 0, W); with NP = 4 the lever is zero
    u = [sat(rshr(8 * h0 * element(i, 0) + element(i, 1) * (1 << 17) + lever * element(i, 4), 19), 27)
         for i in (0, 1, 4)]
    w0 = sat(rshr(length * element(2, 2) + element(2, 3) * (1 << 14), 16), 27)
    w1 = sat(rshr(length * element(2, 3) + element(3, 3) * (1 << 14), 16), 27)
    t0 = rshr(8 * h0 * u[0] + u[1] * (1 << 17) + lever * u[2], 15)
    t1 = rshr(length * w0 + w1 * (1 << 14), 12)
    r0 = max(v0 * (1 << 5) - t0, v0 * 2, 1)
    r1 = max(v1 - t1, v1 >> 4, 1)
    return r0, r1


def recip(mv):
    """Entry mv - 256 of the reciprocal table, 2^25 / mv rounded."""
    return min(RECIP_MAX, ((1 << 26) + mv) // (2 * mv))


def contribution(res, variance, offset):
    """res^2 / variance in units of 2^-8 of a chi-square; offset is 44 for phi and 50 for z."""
    a = abs(res)
    e = bitlen(a)
    mr = shf(a, e - 12)
    n = bitlen(variance)
    mv = shf(variance, n - 9)
    prod = mr * mr * recip(mv)
    return min(CONTRIBUTION_MAX, place(prod, n + offset - 2 * e))


def layer_total(state, layer, pos, bank, fit_d0=None):
    """Sum of both views' contributions of one layer's hit."""
    par = state.par
    hit = fmt.GPOS.unpack(pos) if isinstance(pos, int) else pos
    bucket = min(15, abs(par[0]) >> 20)
    v0 = bank.hit_var_rphi[layer] + bank.ms_rphi[layer][bucket]
    v1 = bank.hit_var_z[layer] + bank.ms_z[layer][bucket]
    h0, length, lever, rp, rz = predict(par, hit["r"], hit["phi"], hit["z"], bank.ref_radius, fit_d0)
    r0, r1 = residual_variances(state.cov, h0, length, lever, v0, v1)
    return contribution(rp, r0, 44) + contribution(rz, r1, 50)


def totals(state, hit_pos, bank):
    """Totals of the six layers for a final state and the chosen hit positions."""
    return [layer_total(state, layer, hit_pos[layer], bank) for layer in range(fmt.NUM_LAYERS)]


def drop_layer(state, hit_pos, bank):
    """Layer of the largest total, the lowest layer among equal totals."""
    values = totals(state, hit_pos, bank)
    best = 0
    for layer in range(1, fmt.NUM_LAYERS):
        if values[layer] > values[best]:
            best = layer
    return best


class Decision:
    """One refit as the chain made it, for case checks."""

    def __init__(self, tag, first, drop, refitted):
        self.tag = tag
        self.first = first
        self.drop = drop
        self.refitted = refitted
        self.fails_cut = None
        self.accept = None
