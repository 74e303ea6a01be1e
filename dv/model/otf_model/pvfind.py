# Vertex finder

from collections import namedtuple

from . import formats as fmt
from .formats import Flag

BINS = 256
CENTRE = 128
SHIFT_MAX = 8
WINDOW_MAX = 7
BUCKETS = 16
WEIGHT_MAX = 255
BUCKET_SHIFT = 11
SUM_W = 12
SUM_MAX = fmt.mask(SUM_W)
ZSUM_W = 20
COUNT_W = 8
Z0_W = 16

RECIP_INDEX_W = 8
RECIP_TABLE = tuple(((1 << 27) + (513 + 2 * j)) // (2 * (513 + 2 * j)) for j in range(1 << RECIP_INDEX_W))

DEFAULT_WEIGHTS = (8, 64, 51, 37, 28, 23, 20, 17, 15, 13, 12, 11, 10, 9, 9, 8)
DEFAULT_SETTINGS = {"bin_shift": 7, "window": 3, "min_sum": 0x020, "weights": DEFAULT_WEIGHTS}

TRAILER_FIELDS = ("vtx_z0", "vtx_sum", "vtx_tracks")
NO_VERTEX_BIT = (1 << Flag.NO_VERTEX) << fmt.TRAILER_WORD.by_name["flags"][2]

Vertex = namedtuple("Vertex", "z0 total tracks found")
NO_VERTEX = Vertex(0, 0, 0, False)


def weights_of(words):
    """Sixteen weights from the four PV_WEIGHT words, bucket 4m + j in byte j of word m."""
    return tuple((words[bucket >> 2] >> (8 * (bucket & 3))) & 0xFF for bucket in range(BUCKETS))


def weight_words(weights):
    return tuple(sum((weights[4 * m + j] & 0xFF) << (8 * j) for j in range(4)) for m in range(4))


def bank_settings(bank):
    """Vertex settings of a configuration bank."""
    return {"bin_shift": bank.pv_bin_shift, "window": bank.pv_window, "min_sum": bank.pv_min_sum,
            "weights": weights_of(bank.pv_weight)}


def check_settings(settings):
    shift, window = settings["bin_shift"], settings["window"]
    weights = tuple(settings["weights"])
    if not 0 <= shift <= SHIFT_MAX:
        raise ValueError("bin_shift {} outside 0 to {}".format(shift, SHIFT_MAX))
    if not 1 <= window <= WINDOW_MAX:
        raise ValueError("window {} outside 1 to {}".format(window, WINDOW_MAX))
    if not 0 <= settings["min_sum"] <= SUM_MAX:
        raise ValueError("min_sum {} outside 0 to {}".format(settings["min_sum"], SUM_MAX))
    if len(weights) != BUCKETS or not all(0 <= w <= WEIGHT_MAX for w in weights):
        raise ValueError("weights must be {} values of 0 to {}".format(BUCKETS, WEIGHT_MAX))
    return shift, window, settings["min_sum"], weights


def bucket(qopt):
    return min(BUCKETS - 1, abs(qopt) >> BUCKET_SHIFT)


def place(z0, shift):
    """Bin and offset of a z0 code, or None outside the histogram."""
    low = z0 >> shift
    if not -CENTRE <= low < BINS - CENTRE:
        return None
    return low + CENTRE, z0 - (low << shift)


def divide(m, d):
    """M / D rounded to the nearest LSB through the reciprocal table and one Newton step."""
    e = d.bit_length() - 1
    dn = d << (14 - e)
    r0 = RECIP_TABLE[(dn >> 6) & fmt.mask(RECIP_INDEX_W)]
    t = dn * r0
    u = ((1 << 32) - t) >> 14
    r1 = (r0 * u) >> 17
    return (m * r1 + (1 << (16 + e))) >> (17 + e)


class Histogram:
    def __init__(self):
        self.clear()

    def clear(self):
        self.weight = [0] * BINS
        self.offset_sum = [0] * BINS
        self.count = [0] * BINS

    def add(self, word, shift, weights):
        track = fmt.TRACK_WORD.unpack(word)
        if track["is_trailer"]:
            raise ValueError("a trailer word is not a track")
        if track["flag_sat"]:
            return
        placed = place(track["z0"], shift)
        if placed is None:
            return
        index, offset = placed
        weight = weights[bucket(track["qopt"])]

        # Keep the old offset sum when the weight no longer fits
        if self.weight[index] + weight <= SUM_MAX:
            self.weight[index] += weight
            self.offset_sum[index] += weight * offset
        else:
            self.weight[index] = SUM_MAX
        self.count[index] += 1

    def search(self, shift, window, min_sum):
        # Find the first window with the largest saturated sum
        best = -1
        first = 0
        for index in range(BINS - window + 1):
            total = min(SUM_MAX, sum(self.weight[index:index + window]))
            if total > best:
                best, first = total, index
        if best == 0:
            return NO_VERTEX

        # Form the weighted mean from the low edge of the window
        d = m = tracks = 0
        for k in range(window):
            weight = self.weight[first + k]
            d += weight
            m += self.offset_sum[first + k] + ((k * weight) << shift)
            tracks += self.count[first + k]
        low = (first - CENTRE) << shift
        z0 = fmt.saturate(low + divide(m, d), Z0_W)
        return Vertex(z0, best, tracks, best >= min_sum)


def find(tracks, settings):
    """Vertex of one event's track words (ints) under the settings of its bank."""
    shift, window, min_sum, weights = check_settings(settings)
    histogram = Histogram()
    for word in tracks:
        histogram.add(word, shift, weights)
    return histogram.search(shift, window, min_sum)


def with_vertex(trailer, vertex):
    """Trailer word with the vertex fields and NO_VERTEX written from a Vertex."""
    word = trailer & ~NO_VERTEX_BIT
    for name in TRAILER_FIELDS:
        word &= ~fmt.TRAILER_WORD.field_mask(name)
    if not vertex.found:
        word |= NO_VERTEX_BIT
    values = fmt.TRAILER_WORD.pack(vtx_z0=vertex.z0, vtx_sum=vertex.total, vtx_tracks=vertex.tracks)
    return word | values



def is_dropped(trailer):
    return bool(fmt.TRAILER_WORD.get(trailer, "flags") >> Flag.DROPPED & 1)


def vertex_trailer(words, settings):
    """Trailer of one event as the unit sends it, from the event's words with the trailer last.

    A dropped trailer needs no settings and can be passed alone with settings None.
    """
    trailer = words[-1]
    if not trailer >> 127 & 1:
        raise ValueError("the last word of an event must be its trailer")
    if is_dropped(trailer):
        return with_vertex(trailer, NO_VERTEX)
    return with_vertex(trailer, find(words[:-1], settings))
