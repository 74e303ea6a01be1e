# Scan: majority test and candidate build

from . import formats as fmt


class Candidate:
    __slots__ = ("cand", "col", "row", "counts", "bank", "slot", "hits")

    def __init__(self, cand, col, row, counts, bank, slot, hits):
        self.cand = cand
        self.col = col
        self.row = row
        self.counts = counts
        self.bank = bank
        self.slot = slot
        self.hits = hits


def majority_threshold(majority):
    return max(majority, 1)


def sweep(array, majority, bank=0, slot=0, positions=None):
    """Candidates in sweep order and the cap flag; positions maps hit index to gpos_t."""
    threshold = majority_threshold(majority)
    candidates = []
    capped = False
    for row in range(fmt.NUM_ROWS):
        for column in range(array.num_cols):
            layers = array.bins[row][column]
            if sum(1 for hits in layers if hits) < threshold:
                continue
            if len(candidates) == fmt.MAX_CANDS:
                capped = True
                continue
            hits = []
            for layer in range(fmt.NUM_LAYERS):
                for idx in layers[layer]:
                    pos = positions[idx] if positions is not None else 0
                    hits.append((layer, idx, pos))
            counts = [len(hits_of_layer) for hits_of_layer in layers]
            candidates.append(Candidate(len(candidates), column, row, counts, bank, slot, hits))
    return candidates, capped


def cand_hdr(candidate):
    counts = 0
    for layer in reversed(range(fmt.NUM_LAYERS)):
        counts = (counts << 3) | candidate.counts[layer]
    return CAND_HDR.pack(slot=candidate.slot, cand=candidate.cand, col=candidate.col,
                         row=candidate.row, counts=counts, bank=candidate.bank)


CAND_HDR = fmt.Packed("cand_hdr_t", [
    ("slot", 3), ("cand", 7), ("col", 5), ("row", 6), ("counts", 18), ("bank", 1)])

CAND_HIT = fmt.Packed("cand_hit_t", [("layer", 3), ("idx", 11), ("pos", 54)])

CAND_BEAT = fmt.Packed("cand_beat_t", [
    ("header", 1), ("last", 1), ("hdr", CAND_HDR.width), ("hit_valid", 8),
    ("hits", 8 * CAND_HIT.width)])


def beats(candidate):
    """Candidate beats as packed cand_beat_t integers: ceil(n/8) beats, at least one, the first one the header."""
    hdr = cand_hdr(candidate)
    hits = candidate.hits
    count = max(1, (len(hits) + fmt.CAND_BEAT_HITS - 1) // fmt.CAND_BEAT_HITS)
    out = []
    for number in range(count):
        chunk = hits[number * fmt.CAND_BEAT_HITS:(number + 1) * fmt.CAND_BEAT_HITS]
        valid = 0
        packed = 0
        for position, (layer, idx, pos) in enumerate(chunk):
            valid |= 1 << position
            packed |= CAND_HIT.pack(layer=layer, idx=idx, pos=pos) << (CAND_HIT.width * position)
        out.append(CAND_BEAT.pack(header=1 if number == 0 else 0, last=1 if number == count - 1 else 0,
                                  hdr=hdr, hit_valid=valid, hits=packed))
    return out
