# Packed formats

NUM_LINKS = 12
NUM_LAYERS = 6
NUM_COLS = 32
NUM_ROWS = 64
NUM_WORKERS = 6
NUM_ENTRIES = 256
NUM_EVENTS_IN_FLIGHT = 4
NUM_SLOTS = 8
NUM_HS_BANKS = 16

MAX_HITS = 2048
MAX_CANDS = 128
BIN_HITS = 4
CAND_BEAT_HITS = 8
TAG_MASK = 0xFF

GEOM_BLOCKS = 16
GEOM_BLOCK_DEPTH = 256
NO_LAYER = 7

BEAT_HIT = 0
BEAT_MARKER = 1

KF_PAR_MAX = 5
KF_COV_MAX = 15
KF_PAR_W = 27
KF_COV_W = 27
CHI2_W = 16

# Covariance index of element (i, j) in the packed upper triangle
COV_INDEX = {}
_k = 0
for _i in range(KF_PAR_MAX):
    for _j in range(_i, KF_PAR_MAX):
        COV_INDEX[(_i, _j)] = _k
        COV_INDEX[(_j, _i)] = _k
        _k += 1


class Flag:
    LINK_FULL = 0
    HIT_CAP = 1
    MARKER_TIMEOUT = 2
    LINK_RESYNC = 3
    BAD_MARKER = 4
    TAG_MISMATCH = 5
    TAG_JUMP = 6
    WRONG_LAYER = 7
    BIN_FULL = 8
    CAND_CAP = 9
    DROPPED = 10
    BAD_HIT = 11
    TRAILER_LOST = 12
    NO_VERTEX = 13
    SB_LO_MISSING = 14
    SB_HI_MISSING = 15


def mask(width):
    return (1 << width) - 1


def to_signed(value, width):
    half = 1 << (width - 1)
    return ((value + half) & ((half << 1) - 1)) - half


def to_unsigned(value, width):
    return value & mask(width)


def saturate(value, width):
    high = (1 << (width - 1)) - 1
    low = -(1 << (width - 1))
    return min(max(value, low), high)


def saturate_unsigned(value, width):
    return min(max(value, 0), mask(width))


class Packed:
    """Packed struct with fields listed from the most significant down."""

    def __init__(self, name, fields):
        self.name = name
        self.fields = []
        self.width = sum(f[1] for f in fields)
        lsb = self.width
        for field in fields:
            fname, fwidth = field[0], field[1]
            signed = len(field) > 2 and field[2]
            lsb -= fwidth
            self.fields.append((fname, fwidth, lsb, signed))
        self.by_name = {f[0]: f for f in self.fields}

    def pack(self, **values):
        word = 0
        for fname, fwidth, lsb, _ in self.fields:
            value = values.get(fname, 0)
            word |= (value & mask(fwidth)) << lsb
        return word

    def unpack(self, word):
        out = {}
        for fname, fwidth, lsb, signed in self.fields:
            value = (word >> lsb) & mask(fwidth)
            out[fname] = to_signed(value, fwidth) if signed else value
        return out

    def get(self, word, fname):
        _, fwidth, lsb, signed = self.by_name[fname]
        value = (word >> lsb) & mask(fwidth)
        return to_signed(value, fwidth) if signed else value

    def field_mask(self, fname):
        _, fwidth, lsb, _ = self.by_name[fname]
        return mask(fwidth) << lsb


HIT_BEAT = Packed("hit_beat_t", [
    ("btype", 2), ("module_id", 12), ("u", 16, True), ("v", 16, True),
    ("bend", 8, True), ("rsvd", 10)])

MARKER_BEAT = Packed("marker_beat_t", [
    ("btype", 2), ("rsvd", 46), ("tag_n", 8), ("tag", 8)])

GPOS = Packed("gpos_t", [("r", 16), ("phi", 20, True), ("z", 18, True)])

HT_HIT = Packed("ht_hit_t", [
    ("idx", 11), ("phit", 21, True), ("step", 15, True), ("col_lo", 5),
    ("col_hi", 5), ("win_valid", 1)])

TRACK_WORD = Packed("track_word_t", [
    ("is_trailer", 1), ("cand", 7), ("flag_rsvd", 1), ("flag_refit", 1),
    ("flag_overlap", 1), ("flag_sat", 1), ("layer_mask", 6), ("chi2_rz", 14),
    ("chi2_rphi", 14), ("d0", 16, True), ("z0", 16, True),
    ("cot_theta", 16, True), ("phi0", 18, True), ("qopt", 16, True)])

TRAILER_WORD = Packed("trailer_word_t", [
    ("is_trailer", 1), ("tag", 8), ("track_count", 8), ("cand_count", 8),
    ("hit_count", 12), ("bank", 1), ("flags", 16), ("late_links", 12),
    ("vtx_z0", 16, True), ("vtx_sum", 12), ("vtx_tracks", 8), ("sb_removed", 8), ("rsvd", 18)])


def hit_beat(module_id, u, v, bend):
    return HIT_BEAT.pack(btype=BEAT_HIT, module_id=module_id, u=u, v=v, bend=bend)


def marker_beat(tag):
    tag &= TAG_MASK
    return MARKER_BEAT.pack(btype=BEAT_MARKER, tag=tag, tag_n=~tag & TAG_MASK)


def bin_word(indices):
    word = len(indices) << (BIN_HITS * 11)
    for slot, idx in enumerate(indices):
        word |= (idx & mask(11)) << (11 * slot)
    return word


# Kalman state, request and result
KF_MINOR_MANT_W = 18
KF_MINOR_EXP_W = 6
KF_MINOR_W = KF_MINOR_MANT_W + KF_MINOR_EXP_W
KF_STATE_W = KF_MINOR_W + KF_PAR_MAX * KF_PAR_W + KF_COV_MAX * KF_COV_W + 2 * CHI2_W + 1


def pack_state(par, cov, chi2_rphi, chi2_rz, sat, minor=0):
    word = minor & mask(KF_MINOR_W)
    for value in reversed(par):
        word = (word << KF_PAR_W) | (value & mask(KF_PAR_W))
    for value in reversed(cov):
        word = (word << KF_COV_W) | (value & mask(KF_COV_W))
    word = (word << CHI2_W) | (chi2_rphi & mask(CHI2_W))
    word = (word << CHI2_W) | (chi2_rz & mask(CHI2_W))
    word = (word << 1) | (sat & 1)
    return word


def unpack_state(word):
    sat = word & 1
    word >>= 1
    chi2_rz = word & mask(CHI2_W)
    word >>= CHI2_W
    chi2_rphi = word & mask(CHI2_W)
    word >>= CHI2_W
    cov = [0] * KF_COV_MAX
    for k in range(KF_COV_MAX):
        cov[k] = to_signed(word, KF_COV_W)
        word >>= KF_COV_W
    par = [0] * KF_PAR_MAX
    for k in range(KF_PAR_MAX):
        par[k] = to_signed(word, KF_PAR_W)
        word >>= KF_PAR_W
    minor = word & mask(KF_MINOR_W)
    return par, cov, chi2_rphi, chi2_rz, sat, minor
