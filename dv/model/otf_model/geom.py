# Geometry: local to global and Hough inputs

from . import formats as fmt

CORDIC_ITERATIONS = 20
CORDIC_W = 28
ANGLE_W = 24
CORDIC_ANGLES = [
    2097152, 1238021, 654136, 332050, 166669, 83416, 41718, 20860, 10430, 5215,
    2608, 1304, 652, 326, 163, 81, 41, 20, 10, 5]
CORDIC_GAIN_INV = 39797

# Largest |step|, one row, so that a Hough column marks at most two rows
STEP_LIMIT = (1 << 12) - 1

ENTRY = fmt.Packed("geom_entry", [
    ("spare", 11), ("v_flip", 1), ("quad", 2), ("bend_scale", 16, True), ("zc", 18, True),
    ("su", 16, True), ("cu", 16, True), ("yc", 24, True), ("xc", 24, True)])


def sat(value, width):
    return fmt.saturate(value, width)


def usat(value, width):
    return fmt.saturate_unsigned(value, width)


def wrap(value, width):
    return fmt.to_signed(value, width)


def decode_entry(entry):
    return ENTRY.unpack(entry)


def encode_entry(xc, yc, cu, su, zc, bend_scale, quad, v_flip=0, spare=0):
    return ENTRY.pack(xc=xc, yc=yc, cu=cu, su=su, zc=zc, bend_scale=bend_scale,
                      quad=quad, v_flip=v_flip, spare=spare)


def cordic(x, y, angle):
    limit = 1 << (CORDIC_W - 1)
    for i in range(CORDIC_ITERATIONS):
        if y >= 0:
            x, y, angle = x + (y >> i), y - (x >> i), angle + CORDIC_ANGLES[i]
        else:
            x, y, angle = x - (y >> i), y + (x >> i), angle - CORDIC_ANGLES[i]
        if not (-limit <= x < limit and -limit <= y < limit):
            x = wrap(x, CORDIC_W)
            y = wrap(y, CORDIC_W)
    return x, y, wrap(angle, ANGLE_W)


def position(u, v, fields, sector_phi):
    """Global r, phi and z of one hit as gpos_t fields."""
    x0 = 4 * fields["xc"] + ((u * fields["cu"] + (1 << 8)) >> 9)
    y0 = 4 * fields["yc"] + ((u * fields["su"] + (1 << 8)) >> 9)
    sign = -1 if fields["v_flip"] else 1
    z = sat(fields["zc"] + ((sign * v + 2) >> 2), 18)

    a0 = wrap(fields["quad"] * (1 << 22) - sector_phi * (1 << 4) + 8, ANGLE_W)
    # spec: x0 and y0 are taken into the 28-bit CORDIC registers by wrapping
    x, _, angle = cordic(wrap(x0, CORDIC_W), wrap(y0, CORDIC_W), a0)
    phi = wrap(angle >> 4, 20)
    xs = 0 if x < 0 else x >> 4
    r = usat((xs * CORDIC_GAIN_INV + (1 << 19)) >> 20, 16)
    return r, phi, z


def hough_inputs(r, phi, bend, fields, bank):
    step = ((r - bank.ref_radius) * bank.col_step_scale + (1 << 15)) >> 16
    step = min(max(step, -STEP_LIMIT), STEP_LIMIT)
    poff = (phi * bank.phi_row_scale + (1 << 29) + (1 << 11)) >> 12
    phit = sat(poff - 16 * step, 21)

    column = (bend * fields["bend_scale"] + (1 << 15)) >> 11
    low = column - bank.bend_tol
    high = column + bank.bend_tol
    win_valid = 1 if (high >= 0 and low <= 31) else 0
    col_lo = min(max(low, 0), 31)
    col_hi = min(max(high, 0), 31)
    return phit, step, col_lo, col_hi, win_valid


class Converted:
    __slots__ = ("r", "phi", "z", "phit", "step", "col_lo", "col_hi", "win_valid")

    def gpos(self):
        return fmt.GPOS.pack(r=self.r, phi=self.phi, z=self.z)

    def ht(self, idx):
        return fmt.HT_HIT.pack(idx=idx, phit=self.phit, step=self.step, col_lo=self.col_lo,
                               col_hi=self.col_hi, win_valid=self.win_valid)


def convert(hit, entry, bank):
    """Convert one hit (object or dict with u, v, bend) with its 128-bit table entry."""
    if isinstance(hit, dict):
        u, v, bend = hit["u"], hit["v"], hit["bend"]
    else:
        u, v, bend = hit.u, hit.v, hit.bend
    fields = decode_entry(entry)
    out = Converted()
    out.r, out.phi, out.z = position(u, v, fields, bank.sector_phi)
    out.phit, out.step, out.col_lo, out.col_hi, out.win_valid = hough_inputs(
        out.r, out.phi, bend, fields, bank)
    return out
