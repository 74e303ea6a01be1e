# Kalman worker numerics, seed and export

import math
import os

from . import formats as fmt

KR = 76451
KBA = 97341
G1 = 21845
G2 = 9830
D1 = 65536
D2 = 49152
PIC = 102944
KI = 83443
E1 = 43691
E2 = 39322

STATE_W = 27
CHI2_MAX = 65535
EXPORT_CHI2_MAX = 16383
VAR_MAX = (1 << 20) - 1
PRIOR_COT_VAR = 1 << 20

# The z column of U takes FINE_Z more fraction bits when every element of it fits in FINE_LIMIT bits
FINE_Z = 6
FINE_LIMIT = 36

# When S exceeds V by 2^WIDE_RATIO or more, the inverse is reduced by 2^-INV_SHRINK and every covariance
# element is directed, so that the subtracted product never exceeds the exact one
WIDE_RATIO = 15
INV_SHRINK = 15

# Covariance elements with a parent variance below this bound on their row or column, and the variances of
# the r-z block, are rounded in the direction that cannot lower a 2 x 2 minor
DIRECTED_BELOW = 1 << 8
RZ_BLOCK = (2, 3)

# Narrow operands: signed mantissas of MANT_W bits, and the largest r-z minor exponent
MANT_W = 18
MANT_MAX = (1 << (MANT_W - 1)) - 1
MINOR_MANT_W = fmt.KF_MINOR_MANT_W
MINOR_EXP_MAX = 36

# Covariance elements between the r-phi and the r-z parameters
CROSS = ((0, 2), (0, 3), (1, 2), (1, 3), (2, 4), (3, 4))

# Exponent offsets of the state update per parameter and residual
GAIN_SHIFT = [(0, 3), (1, 4), (-3, 0), (-2, 1), (3, 6)]

COV = fmt.COV_INDEX


def build_fit_d0():
    """FIT_D0 of the build under test, taken from OTF_FIT_D0 and 1 when it is not set."""
    return os.environ.get("OTF_FIT_D0", "1").strip() not in ("0", "")


# Build of the model when a call names none
FIT_D0 = build_fit_d0()
NP = 5 if FIT_D0 else 4


def num_params(fit_d0=None):
    if fit_d0 is None:
        fit_d0 = FIT_D0
    return 5 if fit_d0 else 4


def bitlen(x):
    return x.bit_length() if x >= 0 else (-x - 1).bit_length()


def rshr(x, n):
    return (x + (1 << (n - 1))) >> n


def shf(x, n):
    return x >> n if n >= 0 else x << -n


def place(x, n):
    if n >= 1:
        return rshr(x, n)
    if n == 0:
        return x
    return x << -n


def _recip_entry(index):
    start = (1 << 25) + (index << 18) + (1 << 6)
    end = start + (1 << 18)
    value = ((1 << 42) + start) // (2 * start)
    return value, value - ((1 << 42) + end) // (2 * end)


RECIP_ROM = [_recip_entry(index) for index in range(128)]


def _polar_factors():
    """FR and FZ, the scattering variance at cot(theta) bucket bc relative to eta = 0."""
    rphi = []
    z = []
    for bucket in range(16):
        cot = (bucket + 0.5) / 8.0
        sine = 1.0 / math.sqrt(1.0 + cot * cot)
        lg = (1.0 + 0.038 * math.log(0.015 / sine)) / (1.0 + 0.038 * math.log(0.015))
        rphi.append(int(math.floor(256.0 * lg * lg / sine + 0.5)))
        z.append(int(math.floor(256.0 * lg * lg / sine ** 3 + 0.5)))
    return rphi, z


FR, FZ = _polar_factors()

# Reciprocal of each q/pT bucket centre, round(2^15 / (b + 0.5))
QI = [((1 << 17) + 2 * bucket + 1) // (4 * bucket + 2) for bucket in range(16)]


def recip_seed(mantissa):
    """Interpolated seed of the reciprocal ROM, about 2^41 / mantissa for 2^25 <= mantissa < 2^26."""
    value, drop = RECIP_ROM[(mantissa >> 18) & 127]
    return value - rshr(drop * ((mantissa >> 7) & 2047), 11)


def mantissa(x, width=MANT_W):
    """Signed mantissa of width bits and its exponent, rounded half up and clamped at the top."""
    shift = max(0, bitlen(x) - (width - 1))
    if shift == 0:
        return x, 0
    return min((1 << (width - 1)) - 1, rshr(x, shift)), shift


def normalize(x, width):
    """Mantissa of x with at most width - 1 magnitude bits, truncated, and its exponent."""
    shift = max(0, bitlen(x) - (width - 1))
    return x >> shift, shift


def shift_up(x, n):
    """x / 2^n rounded toward plus infinity, or x * 2^-n for n <= 0."""
    return -((-x) >> n) if n >= 0 else x << -n


def shift_in(x, n):
    """x / 2^n rounded toward zero, or x * 2^-n for n <= 0."""
    return (shift_up(x, n) if x < 0 else x >> n) if n >= 0 else x << -n


def normalize_up(x, width):
    """Mantissa of x with at most width - 1 magnitude bits, rounded up, and its exponent."""
    shift = max(0, bitlen(x) - (width - 1))
    mant = shift_up(x, shift)
    if mant >= 1 << (width - 1):
        return mant >> 1, shift + 1
    return mant, shift


def normalize_out(x, width):
    """Mantissa of x with at most width - 1 magnitude bits, rounded away from zero, and its exponent."""
    shift = max(0, bitlen(x) - (width - 1))
    mant = shift_up(x, shift) if x >= 0 else x >> shift
    if mant >= 1 << (width - 1):
        return mant >> 1, shift + 1
    return mant, shift


def normalize_in(x, width):
    """Mantissa of x with at most width - 1 magnitude bits, rounded toward zero, and its exponent."""
    shift = max(0, bitlen(x) - (width - 1))
    return shift_in(x, shift), shift


def minor_code(mant, exp):
    return (exp << MINOR_MANT_W) | mant


def minor_fields(code):
    return code & ((1 << MINOR_MANT_W) - 1), code >> MINOR_MANT_W


class Sat:
    """Clamp that remembers whether a flagged clamp happened."""

    __slots__ = ("flag",)

    def __init__(self, flag=False):
        self.flag = flag

    def __call__(self, x, width, flagged=True, symmetric=False):
        high = (1 << (width - 1)) - 1
        low = -high if symmetric else -(1 << (width - 1))
        if x > high:
            if flagged:
                self.flag = True
            return high
        if x < low:
            if flagged:
                self.flag = True
            return low
        return x


class State:
    __slots__ = ("par", "cov", "chi2_rphi", "chi2_rz", "sat", "minor")

    def __init__(self, par=None, cov=None, chi2_rphi=0, chi2_rz=0, sat=0, minor=0):
        self.par = list(par) if par is not None else [0] * fmt.KF_PAR_MAX
        self.cov = list(cov) if cov is not None else [0] * fmt.KF_COV_MAX
        self.chi2_rphi = chi2_rphi
        self.chi2_rz = chi2_rz
        self.sat = sat
        self.minor = minor

    def pack(self):
        return fmt.pack_state(self.par, self.cov, self.chi2_rphi, self.chi2_rz, self.sat, self.minor)

    @classmethod
    def unpack(cls, word):
        par, cov, chi2_rphi, chi2_rz, sat, minor = fmt.unpack_state(word)
        return cls(par, cov, chi2_rphi, chi2_rz, sat, minor)

    def __eq__(self, other):
        return (self.par == other.par and self.cov == other.cov
                and self.chi2_rphi == other.chi2_rphi and self.chi2_rz == other.chi2_rz
                and self.sat == other.sat and self.minor == other.minor)

    def __repr__(self):
        return "State(par={}, cov={}, chi2=({}, {}), sat={}, minor={:#x})".format(
            self.par, self.cov, self.chi2_rphi, self.chi2_rz, self.sat, self.minor)


REQ = fmt.Packed("kf_req_t", [
    ("tag", 16), ("layer", 3), ("bank", 1), ("state", fmt.KF_STATE_W), ("hit", 54)])
RES = fmt.Packed("kf_res_t", [
    ("tag", 16), ("state", fmt.KF_STATE_W), ("dchi2_rphi", 16), ("dchi2_rz", 16)])


class Request:
    __slots__ = ("tag", "layer", "bank", "state", "hit")

    def __init__(self, tag=0, layer=0, bank=0, state=None, hit=0):
        self.tag = tag
        self.layer = layer
        self.bank = bank
        self.state = state if state is not None else State()
        self.hit = hit

    def pack(self):
        return REQ.pack(tag=self.tag, layer=self.layer, bank=self.bank,
                        state=self.state.pack(), hit=self.hit)

    @classmethod
    def unpack(cls, word):
        fields = REQ.unpack(word)
        return cls(fields["tag"], fields["layer"], fields["bank"],
                   State.unpack(fields["state"]), fields["hit"])


class Result:
    __slots__ = ("tag", "state", "dchi2_rphi", "dchi2_rz")

    def __init__(self, tag, state, dchi2_rphi, dchi2_rz):
        self.tag = tag
        self.state = state
        self.dchi2_rphi = dchi2_rphi
        self.dchi2_rz = dchi2_rz

    def pack(self):
        return RES.pack(tag=self.tag, state=self.state.pack(), dchi2_rphi=self.dchi2_rphi,
                        dchi2_rz=self.dchi2_rz)


def _radian_over(radius, clamp, flagged):
    """A for one radius: one radian in BA over the radius, LSB 2^-6 BA per mm."""
    if radius == 0:
        return 0
    size = bitlen(radius)
    return clamp(rshr(recip_seed(radius << (26 - size)) * KI, 3 + size), 18, flagged)


def predict(par, r, phi, z, rt, clamp, fit_d0=None, with_slope=False):
    """Prediction steps 1 to 15: H0, L and W, and the residuals rp and rz.

    With with_slope, steps 16 to 19 follow and H1 is returned after W.
    """
    five = num_params(fit_d0) == 5
    d0 = par[4] if five else 0
    qh = par[0] >> 9
    dr = r - rt

    kr = rshr(r * KR, 16)
    krt = rshr(rt * KR, 16)

    x = clamp(rshr(kr * qh, 15), 18, symmetric=True)
    xt = clamp(rshr(krt * qh, 15), 18, symmetric=True)

    x2 = rshr(x * x, 17)
    x4 = rshr(x2 * x2, 17)
    xt2 = rshr(xt * xt, 17)
    xt4 = rshr(xt2 * xt2, 17)

    g = rshr(x2 * G1 + x4 * G2, 17)
    d = rshr(x2 * D1 + x4 * D2, 17)
    gt = rshr(xt2 * G1 + xt4 * G2, 17)
    dt = rshr(xt2 * D1 + xt4 * D2, 17)

    eg = r * g - rt * gt
    ed = r * d - rt * dt

    corr = clamp(rshr(eg, 12), 18)
    length = clamp(rshr(dr * (1 << 17) + eg, 16), 18)
    deriv = clamp(rshr(dr * (1 << 17) + ed, 16), 18)

    h0 = clamp(rshr(-(deriv * KBA), 17), 18)

    bend = clamp(rshr((par[0] * dr) * (1 << 5) + par[0] * corr, 21), 27)

    # Lever of d0 from the reciprocal radii
    radian = _radian_over(r, clamp, five)
    radian_t = _radian_over(rt, clamp, five)
    m = rshr(12 * x2 + 5 * x4, 3)
    mt = rshr(12 * xt2 + 5 * xt4, 3)
    lever = clamp(rshr(radian * ((1 << 17) - m) - radian_t * ((1 << 17) - mt), 17), 18, five)

    rp = clamp(phi * (1 << 9) - par[1] + rshr(bend * KBA, 15) - rshr(d0 * lever, 15), 27)
    rz = clamp(z * (1 << 8) - par[3] - rshr(par[2] * length, 15), 27)
    if not with_slope:
        return h0, length, lever, rp, rz

    # Slope of z in q/pT
    rk = rshr(r * kr, 16)
    rtk = rshr(rt * krt, 16)
    gd = rshr(x * (E1 + rshr(x2 * E2, 17)), 17)
    gdt = rshr(xt * (E1 + rshr(xt2 * E2, 17)), 17)
    length_q = clamp(rshr(rk * gd - rtk * gdt, 16), 18)
    h1 = clamp(rshr(par[2] * length_q, 22), 18)
    return h0, length, lever, h1, rp, rz


def _cov(cov, i, j):
    return cov[COV[(i, j)]]


def cross_zero(cov, nump):
    """No covariance between the r-phi and the r-z parameters."""
    return all(_cov(cov, i, j) == 0 for i, j in CROSS if nump == 5 or 4 not in (i, j))


def prior_regime(cov, code, nump):
    """The r-z block still holds the seed prior: no cross covariance, and a carried minor or P(2, 3) of zero."""
    if not cross_zero(cov, nump):
        return False
    return minor_fields(code)[0] != 0 or _cov(cov, 2, 3) == 0


def parent_minor(cov, code, clamp):
    """Mantissa and exponent of the r-z minor D, from the state field or else from the words."""
    mant, exp = minor_fields(code)
    if mant != 0:
        if exp > MINOR_EXP_MAX:
            exp = MINOR_EXP_MAX
            clamp.flag = True
        return mant, exp
    p33, g33 = mantissa(_cov(cov, 3, 3))
    p23, g23 = mantissa(_cov(cov, 2, 3))
    value = max(0, ((_cov(cov, 2, 2) * p33) << g33) - ((_cov(cov, 2, 3) * p23) << g23))
    return normalize(value, MINOR_MANT_W + 1)


def conditioned_var(v1, h1, p00, u00, s00):
    """V1 plus the z variance of q/pT left after the phi row, LSB 2^-10 mm^2."""
    uq, gu = mantissa(u00)
    square, gs = normalize(u00 * uq, STATE_W)
    size = bitlen(s00) - 26
    y = recip_seed(shf(s00, size))
    taken = place(square * y, 37 + size - gs - gu)
    rest = max(0, p00 - taken)
    hq, gh = mantissa(h1 * h1)
    return v1 + place(rest * hq, 40 - gh)


def prior_block(cov, code, veff, length, q11, g11, n, h1, clamp):
    """P(2, 2), P(2, 3), P(3, 3) and the minor code of the child from the identities of the prior regime."""
    dm, de = parent_minor(cov, code, clamp)
    vq, gv = mantissa(veff)
    lever_minor = length * dm
    ld_mant, ld_shift = normalize_out(lever_minor, STATE_W)
    num22 = (dm << de) + ((_cov(cov, 2, 2) * vq) << gv)
    num23 = ((_cov(cov, 2, 3) * vq) << gv) - place(lever_minor, 14 - de)
    num33 = ((_cov(cov, 3, 3) * vq) << gv) + shift_up(length * ld_mant, 28 - de - ld_shift)
    base = n + 2 * h1 - 1 - g11
    out = []
    for num, diagonal in ((num22, True), (num23, False), (num33, True)):
        if diagonal:
            mant, shift = normalize_up(num, STATE_W)
            value = clamp(shift_up(mant * q11, base - shift), STATE_W)
        else:
            mant, shift = normalize_in(num, STATE_W)
            value = clamp(shift_in(mant * q11, base - shift), STATE_W)
        if diagonal and value < 1:
            value = 1
            clamp.flag = True
        out.append(value)
    mant, shift = normalize(dm * vq, STATE_W)
    prod = mant * q11
    scale = base - shift - de - gv
    exp = max(0, bitlen(prod) - MINOR_MANT_W - scale)
    mant = shf(prod, scale + exp)
    if exp >= 1 << fmt.KF_MINOR_EXP_W:
        exp = (1 << fmt.KF_MINOR_EXP_W) - 1
        mant = (1 << MINOR_MANT_W) - 1
        clamp.flag = True
    return out, minor_code(mant, exp)


def place_down(x, n):
    """place() rounded toward minus infinity, and whether the shift dropped nonzero bits."""
    if n >= 1:
        return x >> n, 1 if x & ((1 << n) - 1) else 0
    return shf(x, n), 0


def directed_element(parent, prods, shifts, diagonal, clamp):
    """Covariance element P - u_0 - u_1 rounded up on the diagonal and toward zero elsewhere.

    The terms are placed rounding down, which gives a sum at or above the exact one. A variance keeps it.
    A covariance takes that sum when it is at most 0, the sum with every dropped term rounded up instead
    when that is at least 0, and 0 otherwise, so its magnitude never exceeds the exact value of the terms.
    """
    terms = [place_down(prods[k], shifts[k]) for k in range(2)]
    value = parent - clamp(terms[0][0], 40) - clamp(terms[1][0], 40)
    if not diagonal and value > 0:
        value = max(0, value - terms[0][1] - terms[1][1])
    return clamp(value, STATE_W)


def update(req, bank, fit_d0=None):
    """One worker update; req is a Request or a packed kf_req_t, bank a configuration bank."""
    if isinstance(req, int):
        req = Request.unpack(req)
    nump = num_params(fit_d0)
    parent = req.state
    par = list(parent.par)
    cov = list(parent.cov)
    if nump == 4:
        par[4] = 0
        for i in range(5):
            cov[COV[(i, 4)]] = 0
    hit = fmt.GPOS.unpack(req.hit) if isinstance(req.hit, int) else req.hit
    r, phi, z = hit["r"], hit["phi"], hit["z"]
    layer = min(req.layer, 5)
    rt = bank.ref_radius
    clamp = Sat(bool(parent.sat))
    prior = prior_regime(cov, parent.minor, nump)

    # Measurement variance
    bucket = min(15, abs(par[0]) >> 20)
    polar = min(15, abs(par[2]) >> 20)
    ratio = rshr(min((1 << 17) - 1, abs(par[0]) >> 9) * QI[bucket], 12)
    ratio2 = rshr(ratio * ratio, 18)
    factor_rphi = rshr(ratio2 * FR[polar], 10)
    factor_z = rshr(ratio2 * FZ[polar], 10)
    v0 = min(VAR_MAX, bank.hit_var_rphi[layer] + rshr(bank.ms_rphi[layer][bucket] * factor_rphi, 8))
    v1 = min(VAR_MAX, bank.hit_var_z[layer] + rshr(bank.ms_z[layer][bucket] * factor_z, 8))

    # Prediction and Jacobian
    h0, length, lever, h1, rp, rz = predict(par, r, phi, z, rt, clamp, nump == 5, with_slope=True)
    if nump == 4:
        lever = 0

    # Innovation covariance, the z column with a finer LSB when all of it is small
    sums = [8 * h0 * _cov(cov, i, 0) + _cov(cov, i, 1) * (1 << 17) + lever * _cov(cov, i, 4)
            for i in range(nump)]
    sums_z = [64 * length * _cov(cov, i, 2) + h1 * _cov(cov, i, 0) + _cov(cov, i, 3) * (1 << 20)
              for i in range(nump)]
    fine = FINE_Z if all(bitlen(x + (1 << 21)) <= FINE_LIMIT for x in sums_z) else 0
    if fine:
        u = [(clamp(rshr(sums[i], 19), 27), sums_z[i] >> (22 - fine)) for i in range(nump)]
    else:
        u = [(clamp(rshr(sums[i], 19), 27), clamp(rshr(sums_z[i], 22), 27)) for i in range(nump)]
    u_d0 = u[4] if nump == 5 else (0, 0)

    s00 = rshr(8 * h0 * u[0][0] + u[1][0] * (1 << 17) + lever * u_d0[0] + v0 * (1 << 20), 15)
    s01 = rshr(8 * h0 * u[0][1] + u[1][1] * (1 << 17) + lever * u_d0[1], 15)
    s11 = rshr(64 * length * u[2][1] + h1 * u[0][1] + u[3][1] * (1 << 20) + v1 * (1 << (18 + fine)),
               18 - fine)
    if s00 < 1:
        s00 = 1
        clamp.flag = True
    if s11 < 1:
        s11 = 1
        clamp.flag = True

    # Inverse through the adjugate and one Newton step, with a narrow determinant
    e0 = (bitlen(s00) - 25) >> 1
    e1 = (bitlen(s11) - 25) >> 1
    a = shf(s00, 2 * e0)
    b = shf(s11, 2 * e1)
    c = clamp(shf(s01, e0 + e1), 27)
    bq = min(MANT_MAX, shift_up(b, 9))
    cq = max(-MANT_MAX, min(MANT_MAX, shift_in(c, 9)))
    det = a * bq - c * cq
    if det < 1:
        det = 1
        clamp.flag = True
    n = bitlen(det) + 9
    md = shf(det, n - 35)
    y = recip_seed(md)
    error = rshr((1 << 41) - md * y, 9)
    ya = rshr(a * y, 16)
    yb = rshr(b * y, 16)
    yc = clamp(rshr(-(c * y), 16), 27)
    wide = s00 >= v0 << (WIDE_RATIO + 5) or (not prior and s11 >= v1 << (WIDE_RATIO + 2 * fine))
    shrink = (1 << 32) - ((1 << (32 - INV_SHRINK)) if wide else 0)
    inv00 = clamp(rshr(yb * error + yb * shrink, 32), 27)
    inv11 = clamp(rshr(ya * error + ya * shrink, 32), 27)
    inv01 = clamp(rshr(yc * error + yc * shrink, 32), 27)
    sinv = ((inv00, inv01), (inv01, inv11))

    # Exponents of the residuals, which do not see the finer z column
    h = (e0, e1 - fine)

    # Narrow inverse for the gain
    q00, g00 = mantissa(inv00)
    q01, g01 = mantissa(inv01)
    q11, g11 = mantissa(inv11)
    sq = ((q00, q01), (q01, q11))
    sg = ((g00, g01), (g01, g11))

    # Gain from the narrow U and the narrow inverse, with an 18-bit mantissa for the state and a 27-bit one
    # for the covariance
    um = [[mantissa(u[i][k]) for k in range(2)] for i in range(nump)]
    kap = []
    shift = []
    gain = []
    gain_shift = []
    for i in range(nump):
        terms = [(um[i][0][0] * sq[0][k]) << (4 - e0 + sg[0][k] + um[i][0][1])
                 for k in range(2)]
        terms = [terms[k] + ((um[i][1][0] * sq[1][k]) << (4 - e1 + sg[1][k] + um[i][1][1]))
                 for k in range(2)]
        gain.append([mantissa(t, STATE_W)[0] for t in terms])
        gain_shift.append([mantissa(t, STATE_W)[1] for t in terms])
        kap.append([mantissa(t)[0] for t in terms])
        shift.append([mantissa(t)[1] for t in terms])

    # State update
    res = (rp, rz)
    new_par = [0] * fmt.KF_PAR_MAX
    for i in range(nump):
        terms = [clamp(place(kap[i][k] * res[k], GAIN_SHIFT[i][k] + n + h[k] - shift[i][k]), 40)
                 for k in range(2)]
        new_par[i] = clamp(par[i] + terms[0] + terms[1], STATE_W)

    # Covariance update on the upper triangle as the symmetric product of the narrow U, the r-z block from
    # the identities in the prior regime
    new_cov = [0] * fmt.KF_COV_MAX
    unused = Sat()
    scale = (e0, e1)
    for i in range(nump):
        for j in range(i, nump):
            rz_pair = i in RZ_BLOCK and j in RZ_BLOCK
            check = unused if prior and rz_pair else clamp
            prods = [gain[i][k] * um[j][k][0] for k in range(2)]
            shifts = [n + scale[k] - gain_shift[i][k] - um[j][k][1] - 1 for k in range(2)]
            if min(_cov(cov, i, i), _cov(cov, j, j)) < DIRECTED_BELOW or (rz_pair and i == j) or wide:
                value = directed_element(_cov(cov, i, j), prods, shifts, i == j, check)
            else:
                terms = [check(place(prods[k], shifts[k]), 40) for k in range(2)]
                value = check(_cov(cov, i, j) - terms[0] - terms[1], STATE_W)
            if i == j and value < 1:
                value = 1
                check.flag = True
            new_cov[COV[(i, j)]] = value
    minor = 0
    if prior:
        veff = conditioned_var(v1, h1, _cov(cov, 0, 0), u[0][0], s00)
        block, code = prior_block(cov, parent.minor, veff, length, q11, g11, n, h[1], clamp)
        new_cov[COV[(2, 2)]], new_cov[COV[(2, 3)]], new_cov[COV[(3, 3)]] = block
        if minor_fields(parent.minor)[0] == 0 and cross_zero(new_cov, nump):
            minor = code

    # Chi-square increments
    w = (clamp(place(rp, 9 + e0), 18, flagged=False), clamp(place(rz, 12 + h[1]), 18, flagged=False))
    increments = []
    for j in range(2):
        v = clamp(rshr(sinv[j][0] * w[0] + sinv[j][1] * w[1], 17), 27, flagged=False)
        e = place(w[j] * v, n - 30)
        increments.append(min(max(e, 0), CHI2_MAX))

    # Leave out r-z increments that only measure the seed prior
    if _cov(cov, 2, 2) >= PRIOR_COT_VAR:
        increments[1] = 0

    child = State(new_par, new_cov,
                  min(CHI2_MAX, parent.chi2_rphi + increments[0]),
                  min(CHI2_MAX, parent.chi2_rz + increments[1]),
                  1 if clamp.flag else 0, minor)
    return Result(req.tag, child, increments[0], increments[1])


def seed(col, row, bank, num_cols=fmt.NUM_COLS, num_rows=fmt.NUM_ROWS, fit_d0=None):
    """Seed state at the centre of bin (col, row)."""
    qh = int(round((1 << 25) / (3 * num_cols)))
    ph = int(round((1 << 29) / (36 * num_rows)))
    state = State()
    state.par[0] = (2 * col + 1 - num_cols) * qh
    state.par[1] = (2 * row + 1 - num_rows) * ph
    for p in range(num_params(fit_d0)):
        state.cov[COV[(p, p)]] = min(bank.seed_cov[p], (1 << 26) - 1)
    return state


class Export:
    __slots__ = ("qopt", "phi0", "cot_theta", "z0", "d0", "chi2_rphi", "chi2_rz", "sat",
                 "col", "row", "on_grid", "phit")


def export(state, bank, num_cols=fmt.NUM_COLS, num_rows=fmt.NUM_ROWS, fit_d0=None):
    """Track word fields, fitted bin and phiT of a final state."""
    five = num_params(fit_d0) == 5
    par = list(state.par)
    if not five:
        par[4] = 0
    clamp = Sat(bool(state.sat))
    _, _, _, rp, rz = predict(par, 0, 0, 0, bank.ref_radius, clamp, five)
    phi0f = -rp
    z0f = -rz

    out = Export()
    out.qopt = clamp(rshr(par[0], 9), 16)
    out.phi0 = clamp(rshr(phi0f * PIC, 26), 18)
    out.cot_theta = clamp(rshr(par[2], 9), 16)
    out.z0 = clamp(rshr(z0f, 8), 16)
    out.d0 = clamp(rshr(par[4], 8), 16) if five else 0
    out.chi2_rphi = min(state.chi2_rphi, EXPORT_CHI2_MAX)
    out.chi2_rz = min(state.chi2_rz, EXPORT_CHI2_MAX)
    out.sat = 1 if clamp.flag else 0

    column = (par[0] * (3 * num_cols // 2) + (1 << 24) * num_cols) >> 25
    row = (par[1] * 18 * num_rows + (1 << 28) * num_rows) >> 29
    out.on_grid = 0 <= column < num_cols and 0 <= row < num_rows
    out.col = column & (num_cols - 1)
    out.row = row & (num_rows - 1)
    out.phit = rshr(par[1], 9)
    return out
