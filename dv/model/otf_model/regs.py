# Register map and configuration banks

from . import formats as fmt
from . import kfupd

ID_VALUE = 0x4F544612

ID = 0x000
CTRL = 0x004
STATUS = 0x008
BUILD = 0x00C

BUILD_VALUE = (fmt.NUM_WORKERS << 16) | (fmt.NUM_COLS << 8) | int(kfupd.FIT_D0)

STATUS_ENABLED = 1 << 0
STATUS_COMMIT_PENDING = 1 << 1
STATUS_ACTIVE_BANK_BIT = 2
STATUS_DP_IDLE = 1 << 3
STATUS_DP_IN_RESET = 1 << 4
STATUS_LATE_LINKS_LSB = 16
STATUS_CHECK_MASK = 0x0FFF001F
STATUS_LATE_LINKS_BIT = 16

# Completion edges of the reads that show DP_IDLE at 0, counted from the first edge that samples rst_n high.
# The first samples STATUS at the edge before the data path leaves reset, so it sees the reset in effect.
DP_CLEAR_READ_FIRST = 2
DP_CLEAR_READ_LAST = 69

CTRL_ENABLE = 1 << 0
CTRL_COMMIT = 1 << 1
CTRL_CLEAR_COUNTERS = 1 << 2

COUNTERS = {
    "EVENTS_IN": 0x100, "EVENTS_OUT": 0x104, "EVENTS_DROPPED": 0x108,
    "WRONG_LAYER": 0x10C, "HIT_CAP": 0x110, "MARKER_TIMEOUT": 0x114,
    "TAG_MISMATCH": 0x118, "TAG_JUMP": 0x11C, "BIN_FULL": 0x120,
    "CAND_CAP": 0x124, "TRAILER_LOST": 0x128, "SAT_TRACKS": 0x12C,
    "BAD_HIT": 0x130, "STALE_MARKER": 0x134, "REFITS": 0x138, "REFIT_REJECTED": 0x13C,
    "VERTICES": 0x1B0, "SB_REMOVED": 0x1B4, "SB_MISSING": 0x1B8, "SB_RX_BAD": 0x1BC,
    "SB_RX_LOST": 0x1C0,
}
LINK_FULL_BASE = 0x140
BAD_MARKER_BASE = 0x180

LINK_ENABLE = 0x200
MARKER_TIMEOUT = 0x204
SECTOR_PHI = 0x208
REF_RADIUS = 0x20C
PHI_ROW_SCALE = 0x210
COL_STEP_SCALE = 0x214
BEND_TOL = 0x218
MAJORITY = 0x21C
CHI2_CUT_RPHI = 0x220
CHI2_CUT_RZ = 0x224
QOPT_CUT = 0x228
OVERLAP_BAND = 0x22C
SEED_COV_BASE = 0x240
HIT_VAR_RPHI_BASE = 0x260
HIT_VAR_Z_BASE = 0x280
PV_BIN_SHIFT = 0x2A0
PV_WINDOW = 0x2A4
PV_MIN_SUM = 0x2A8
PV_WEIGHT_BASE = 0x2B0
SB_CTRL = 0x2C0
SB_TIMEOUT = 0x2C4
SB_TOL_QOPT = 0x2C8
SB_TOL_PHI0 = 0x2CC
SB_TOL_COT = 0x2D0
SB_TOL_Z0 = 0x2D4
BLOCK_LAYER_BASE = 0x300
GEO_ADDR = 0x380
GEO_DATA_BASE = 0x384
GEO_CMD = 0x394
MS_RPHI_BASE = 0x400
MS_Z_BASE = 0x600

GEO_CMD_WRITE = 1
GEO_CMD_READ = 2

SB_CTRL_LO_EN = 1 << 0
SB_CTRL_HI_EN = 1 << 1

# Shadow registers: address -> (bank field, width, reset value)
SHADOWS = {
    LINK_ENABLE: ("link_enable", 12, 0xFFF),
    MARKER_TIMEOUT: ("marker_timeout", 16, 0x200),
    SECTOR_PHI: ("sector_phi", 20, 0x00000),
    REF_RADIUS: ("ref_radius", 16, 0x5140),
    PHI_ROW_SCALE: ("phi_row_scale", 16, 0x4800),
    COL_STEP_SCALE: ("col_step_scale", 16, 0x474B),
    BEND_TOL: ("bend_tol", 3, 2),
    MAJORITY: ("majority", 3, 5),
    CHI2_CUT_RPHI: ("chi2_cut_rphi", 14, 0x0547),
    CHI2_CUT_RZ: ("chi2_cut_rz", 14, 0x05E1),
    QOPT_CUT: ("qopt_cut", 16, 0x5555),
    OVERLAP_BAND: ("overlap_band", 20, 0x00B61),
    PV_BIN_SHIFT: ("pv_bin_shift", 4, 6),
    PV_WINDOW: ("pv_window", 3, 3),
    PV_MIN_SUM: ("pv_min_sum", 12, 0x020),
    SB_CTRL: ("sb_enable", 2, 0),
    SB_TIMEOUT: ("sb_timeout", 8, 0x80),
    SB_TOL_QOPT: ("sb_tol_qopt", 16, 0x0200),
    SB_TOL_PHI0: ("sb_tol_phi0", 18, 0x00100),
    SB_TOL_COT: ("sb_tol_cot", 14, 0x0040),
    SB_TOL_Z0: ("sb_tol_z0", 14, 0x0040),
}

SEED_COV_DEFAULT = 1 << 24
HIT_VAR_RPHI_DEFAULT = (557, 284, 139, 108, 65, 43)
HIT_VAR_Z_DEFAULT = (164, 164, 164, 1475, 1475, 1475)
MS_RPHI_DEFAULT = (
    (0,) * 16,
    (2, 20, 54, 107, 176, 263, 368, 489, 629, 785, 959, 1151, 1360, 1586, 1829, 2091),
    (9, 82, 227, 444, 734, 1096, 1531, 2039, 2618, 3271, 3996, 4793, 5663, 6605, 7620, 8707),
    (19, 169, 470, 921, 1523, 2275, 3177, 4230, 5433, 6786, 8290, 9945, 11749, 13704, 15810,
     18066),
    (30, 272, 754, 1479, 2444, 3651, 5100, 6790, 8721, 10894, 13308, 15963, 18860, 21998, 25378,
     28999),
    (42, 377, 1046, 2051, 3390, 5064, 7073, 9416, 12095, 15108, 18456, 22139, 26157, 30509, 35197,
     40219),
)
PV_WEIGHT_DEFAULT = (0x20202010, 0x1114171C, 0x0B0C0D0F, 0x0809090A)
MS_Z_DEFAULT = (
    (0,) * 16,
    (0, 0, 0, 0, 0, 1, 1, 1, 1, 2, 2, 3, 3, 4, 4, 5),
    (0, 0, 1, 2, 3, 5, 7, 9, 12, 15, 18, 22, 26, 30, 35, 40),
    (0, 1, 4, 8, 13, 19, 27, 36, 46, 58, 70, 85, 100, 116, 134, 154),
    (0, 4, 11, 21, 35, 52, 73, 97, 124, 155, 189, 227, 268, 313, 361, 413),
    (1, 8, 22, 44, 73, 109, 152, 202, 259, 324, 396, 475, 561, 654, 755, 862),
)

for _p in range(fmt.KF_PAR_MAX):
    SHADOWS[SEED_COV_BASE + 4 * _p] = (("seed_cov", _p), 27, SEED_COV_DEFAULT)
for _m in range(4):
    SHADOWS[PV_WEIGHT_BASE + 4 * _m] = (("pv_weight", _m), 32, PV_WEIGHT_DEFAULT[_m])
for _l in range(fmt.NUM_LAYERS):
    SHADOWS[HIT_VAR_RPHI_BASE + 4 * _l] = (("hit_var_rphi", _l), 16, HIT_VAR_RPHI_DEFAULT[_l])
    SHADOWS[HIT_VAR_Z_BASE + 4 * _l] = (("hit_var_z", _l), 16, HIT_VAR_Z_DEFAULT[_l])
    for _b in range(16):
        SHADOWS[MS_RPHI_BASE + 4 * (16 * _l + _b)] = (("ms_rphi", _l, _b), 16,
                                                     MS_RPHI_DEFAULT[_l][_b])
        SHADOWS[MS_Z_BASE + 4 * (16 * _l + _b)] = (("ms_z", _l, _b), 16, MS_Z_DEFAULT[_l][_b])


# Accepted ranges of the clamped shadows: address -> (lowest, highest)
ACCEPTED = {REF_RADIUS: (8000, 34560), PV_BIN_SHIFT: (0, 8), PV_WINDOW: (1, 7), SB_TIMEOUT: (1, 0xFF)}
for _l in range(fmt.NUM_LAYERS):
    ACCEPTED[HIT_VAR_RPHI_BASE + 4 * _l] = (5, 0xFFFF)
    ACCEPTED[HIT_VAR_Z_BASE + 4 * _l] = (1, 0xFFFF)


def shadow_value(addr, data):
    """Value that a full write of data leaves in a shadow: the field, clamped to its accepted range."""
    value = data & fmt.mask(SHADOWS[addr][1])
    if addr in ACCEPTED:
        low, high = ACCEPTED[addr]
        value = min(max(value, low), high)
    return value


def default_shadows():
    return {addr: spec[2] for addr, spec in SHADOWS.items()}


def is_shadow(addr):
    return addr in SHADOWS


class Bank:
    """One configuration bank as the data path sees it."""

    def __init__(self, shadows=None):
        values = default_shadows()
        if shadows:
            for addr, value in shadows.items():
                if addr in SHADOWS:
                    values[addr] = value & fmt.mask(SHADOWS[addr][1])
        self.values = values
        self.seed_cov = [0] * fmt.KF_PAR_MAX
        self.hit_var_rphi = [0] * fmt.NUM_LAYERS
        self.hit_var_z = [0] * fmt.NUM_LAYERS
        self.ms_rphi = [[0] * 16 for _ in range(fmt.NUM_LAYERS)]
        self.ms_z = [[0] * 16 for _ in range(fmt.NUM_LAYERS)]
        self.pv_weight = [0] * 4
        for addr, (field, _, _) in SHADOWS.items():
            value = values[addr]
            if isinstance(field, str):
                setattr(self, field, value)
            elif len(field) == 2:
                getattr(self, field[0])[field[1]] = value
            else:
                getattr(self, field[0])[field[1]][field[2]] = value

    def copy(self):
        return Bank(self.values)


# Fields of bank_cfg_t, most significant first, for testbenches that load a whole bank
BANK_FIELDS = (
    ("link_enable", 12, None), ("marker_timeout", 16, None), ("sector_phi", 20, None),
    ("ref_radius", 16, None), ("phi_row_scale", 16, None), ("col_step_scale", 16, None),
    ("bend_tol", 3, None), ("majority", 3, None), ("chi2_cut_rphi", 14, None),
    ("chi2_cut_rz", 14, None), ("qopt_cut", 16, None), ("overlap_band", 20, None),
    ("seed_cov", 27, (5,)), ("hit_var_rphi", 16, (6,)), ("hit_var_z", 16, (6,)),
    ("ms_rphi", 16, (6, 16)), ("ms_z", 16, (6, 16)), ("pv_bin_shift", 4, None), ("pv_window", 3, None),
    ("pv_min_sum", 12, None), ("pv_weight", 32, (4,)), ("sb_enable", 2, None), ("sb_timeout", 8, None),
    ("sb_tol_qopt", 16, None), ("sb_tol_phi0", 18, None), ("sb_tol_cot", 14, None), ("sb_tol_z0", 14, None),
)


def bank_width():
    """Bits of bank_cfg_t."""
    total = 0
    for _, width, dims in BANK_FIELDS:
        count = 1
        for dim in dims or ():
            count *= dim
        total += width * count
    return total


def pack_bank(bank):
    """A bank as one bank_cfg_t word."""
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
