# Kalman worker numerics, seed and export

from . import formats as fmt

NP = 4
KR = 76451
KBA = 97341
G1 = 21845
G2 = 9830
D1 = 65536
D2 = 49152
PIC = 205887

STATE_W = 27
CHI2_MAX = 65535
EXPORT_CHI2_MAX = 16383

# Exponent offsets of the state update per parameter and residual
GAIN_SHIFT = [(0, 3), (1, 4), (-3, 0), (-2, 1), (3, 6)]

COV = fmt.COV_INDEX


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
    q = (1 << 17) + (index << 10) + (1 << 9)
    y0 = ((1 << 36) + q) // (2 * q)
    q0 = (y0 * y0 + (1 << 18)) >> 19
    return y0, q0


RECIP_ROM = [_recip_entry(index) for index in range(128)]


class Sat:
    """Clamp helper that remembers whether a flagged clamp happened."""

    __slots__ = ("flag",)

    def __init__(self, flag=False):
        self.flag = flag

    def __call__(self, x, width, flagged=True):
        high = (1 << (width - 1)) - 1
        low = -(1 << (width - 1))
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
    __slots__ = ("par", "cov", "chi2_rphi", "chi2_rz", "sat")

    def __init__(self, par=None, cov=None, chi2_rphi=0, chi2_rz=0, sat=0):
        self.par = list(par) if par is not None else [0] * fmt.KF_PAR_MAX
        self.cov = list(cov) if cov is not None else [0] * fmt.KF_COV_MAX
        self.chi2_rphi = chi2_rphi
        self.chi2_rz = chi2_rz
        self.sat = sat

    def pack(self):
        return fmt.pack_state(self.par, self.cov, self.chi2_rphi, self.chi2_rz, self.sat)

    @classmethod
    def unpack(cls, word):
        par, cov, chi2_rphi, chi2_rz, sat = fmt.unpack_state(word)
        return cls(par, cov, chi2_rphi, chi2_rz, sat)

    def __eq__(self, other):
        return (self.par == other.par and self.cov == other.cov
                and self.chi2_rphi == other.chi2_rphi and self.chi2_rz == other.chi2_rz
                and self.sat == other.sat)

    def __repr__(self):
        return "State(par={}, cov={}, chi2=({}, {}), sat={})".format(
            self.par, self.cov, self.chi2_rphi, self.chi2_rz, self.sat)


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


def predict(par, r, phi, z, rt, clamp):
    """Prediction steps 1 to 11: the Jacobian terms H0 and L and the residuals."""
    qh = par[0] >> 9
    dr = r - rt

    kr = rshr(r * KR, 16)
    krt = rshr(rt * KR, 16)

    x = clamp(rshr(kr * qh, 15), 18)
    xt = clamp(rshr(krt * qh, 15), 18)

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

    rp = clamp(phi * (1 << 9) - par[1] + rshr(bend * KBA, 15), 27)
    rz = clamp(z * (1 << 8) - par[3] - rshr(par[2] * length, 15), 27)
    return h0, length, rp, rz


def _cov(cov, i, j):
    return cov[COV[(i, j)]]


def update(req, bank):
    """One worker update; req is a Request or a packed kf_req_t, bank a configuration bank."""
    if isinstance(req, int):
        req = Request.unpack(req)
    parent = req.state
    par = parent.par
    cov = parent.cov
    hit = fmt.GPOS.unpack(req.hit) if isinstance(req.hit, int) else req.hit
    r, phi, z = hit["r"], hit["phi"], hit["z"]
    layer = min(req.layer, 5)
    rt = bank.ref_radius
    clamp = Sat(bool(parent.sat))

    # Measurement variance
    bucket = min(15, abs(par[0]) >> 20)
    v0 = bank.hit_var_rphi[layer] + bank.ms_rphi[layer][bucket]
    v1 = bank.hit_var_z[layer] + bank.ms_z[layer][bucket]

    # Prediction and Jacobian
    h0, length, rp, rz = predict(par, r, phi, z, rt, clamp)

    # Innovation covariance
    u = []
    for i in range(NP):
        u0 = clamp(rshr(h0 * _cov(cov, i, 0) + _cov(cov, i, 1) * (1 << 14), 16), 27)
        u1 = clamp(rshr(length * _cov(cov, i, 2) + _cov(cov, i, 3) * (1 << 14), 16), 27)
        u.append((u0, u1))

    s00 = rshr(h0 * u[0][0] + u[1][0] * (1 << 14) + v0 * (1 << 17), 12)
    s01 = rshr(h0 * u[0][1] + u[1][1] * (1 << 14), 12)
    s11 = rshr(length * u[2][1] + u[3][1] * (1 << 14) + v1 * (1 << 12), 12)
    if s00 < 1:
        s00 = 1
        clamp.flag = True
    if s11 < 1:
        s11 = 1
        clamp.flag = True

    # Inverse
    e0 = (bitlen(s00) - 25) >> 1
    e1 = (bitlen(s11) - 25) >> 1
    a = shf(s00, 2 * e0)
    b = shf(s11, 2 * e1)
    c = clamp(shf(s01, e0 + e1), 27)
    det = a * b - c * c
    if det < 1:
        det = 1
        clamp.flag = True
    n = bitlen(det)
    md = shf(det, n - 26)
    y0, q0 = RECIP_ROM[(md >> 18) & 127]
    y1 = 2 * y0 - rshr((md >> 8) * q0, 16)
    t = rshr((1 << 44) - md * y1, 17)
    y2 = min(rshr(y1 * t, 18), (1 << 26) - 1)
    inv00 = rshr(b * y2, 26)
    inv11 = rshr(a * y2, 26)
    inv01 = rshr(-(c * y2), 26)
    sinv = ((inv00, inv01), (inv01, inv11))
    h = (e0, e1)

    # Gain mantissas and exponents
    kap = []
    shift = []
    for i in range(NP):
        row_kap = []
        row_shift = []
        for k in range(2):
            gain = (u[i][0] * sinv[0][k]) * (1 << (4 - e0)) + (u[i][1] * sinv[1][k]) * (1 << (4 - e1))
            f = max(0, bitlen(gain) - 26)
            row_kap.append(gain >> f)
            row_shift.append(f)
        kap.append(row_kap)
        shift.append(row_shift)

    # State update
    res = (rp, rz)
    new_par = [0] * fmt.KF_PAR_MAX
    for i in range(NP):
        terms = [clamp(place(kap[i][k] * res[k], GAIN_SHIFT[i][k] + n + h[k] - shift[i][k]), 40)
                 for k in range(2)]
        new_par[i] = clamp(par[i] + terms[0] + terms[1], STATE_W)

    # Covariance update on the upper triangle
    new_cov = [0] * fmt.KF_COV_MAX
    for i in range(NP):
        for j in range(i, NP):
            terms = [clamp(place(kap[i][k] * u[j][k], n + h[k] - shift[i][k] - 1), 40)
                     for k in range(2)]
            value = clamp(_cov(cov, i, j) - terms[0] - terms[1], STATE_W)
            if i == j and value < 1:
                value = 1
                clamp.flag = True
            new_cov[COV[(i, j)]] = value

    # Chi-square increments
    w = (clamp(place(rp, 9 + e0), 18, flagged=False), clamp(place(rz, 12 + e1), 18, flagged=False))
    increments = []
    for j in range(2):
        v = rshr(sinv[j][0] * w[0] + sinv[j][1] * w[1], 17)
        e = place(w[j] * v, n - 30)
        increments.append(min(max(e, 0), CHI2_MAX))

    child = State(new_par, new_cov,
                  min(CHI2_MAX, parent.chi2_rphi + increments[0]),
                  min(CHI2_MAX, parent.chi2_rz + increments[1]),
                  1 if clamp.flag else 0)
    return Result(req.tag, child, increments[0], increments[1])


def seed(col, row, bank, num_cols=fmt.NUM_COLS, num_rows=fmt.NUM_ROWS):
    """Seed state at the centre of bin (col, row)."""
    qh = int(round((1 << 25) / (3 * num_cols)))
    ph = int(round((1 << 29) / (36 * num_rows)))
    state = State()
    state.par[0] = (2 * col + 1 - num_cols) * qh
    state.par[1] = (2 * row + 1 - num_rows) * ph
    for p in range(NP):
        state.cov[COV[(p, p)]] = bank.seed_cov[p]
    return state


class Export:
    __slots__ = ("qopt", "phi0", "cot_theta", "z0", "d0", "chi2_rphi", "chi2_rz", "sat",
                 "col", "row", "on_grid", "phit")


def export(state, bank, num_cols=fmt.NUM_COLS, num_rows=fmt.NUM_ROWS):
    """Track word fields, fitted bin and phiT of a final state."""
    par = state.par
    clamp = Sat(bool(state.sat))
    _, _, rp, rz = predict(par, 0, 0, 0, bank.ref_radius, clamp)
    phi0f = -rp
    z0f = -rz

    out = Export()
    out.qopt = clamp(rshr(par[0], 9), 16)
    out.phi0 = clamp(rshr(phi0f * PIC, 27), 18)
    out.cot_theta = clamp(rshr(par[2], 9), 16)
    out.z0 = clamp(rshr(z0f, 8), 16)
    out.d0 = 0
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
