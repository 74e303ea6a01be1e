# Kalman scheduler: layer order, expansion and best four

from . import formats as fmt
from . import kfupd

KEPT = 4
DCHI2_MAX = 65535


class Record:
    __slots__ = ("state", "chosen", "dchi2")

    def __init__(self, state, chosen=None, dchi2=None):
        self.state = state
        self.chosen = list(chosen) if chosen is not None else [None] * fmt.NUM_LAYERS
        self.dchi2 = list(dchi2) if dchi2 is not None else [0] * fmt.NUM_LAYERS

    def total(self):
        return self.state.chi2_rphi + self.state.chi2_rz


class Track:
    """Fitted track as track_t carries it."""

    def __init__(self, candidate, record, hit_lists):
        self.slot = candidate.slot
        self.cand = candidate.cand
        self.col = candidate.col
        self.row = candidate.row
        self.bank = candidate.bank
        self.state = record.state
        self.layer_mask = 0
        self.hit_idx = [0] * fmt.NUM_LAYERS
        self.dchi2 = [0] * fmt.NUM_LAYERS
        self.hit_pos = [0] * fmt.NUM_LAYERS
        self.order = layer_order(hit_lists)
        self.refit = 0
        for layer in range(fmt.NUM_LAYERS):
            if hit_lists[layer]:
                self.layer_mask |= 1 << layer
                k = record.chosen[layer]
                self.hit_idx[layer], self.hit_pos[layer] = hit_lists[layer][k]
                self.dchi2[layer] = record.dchi2[layer]

    def layers(self):
        return bin(self.layer_mask).count("1")


def hit_lists(candidate):
    lists = [[] for _ in range(fmt.NUM_LAYERS)]
    for layer, idx, pos in candidate.hits:
        if layer < fmt.NUM_LAYERS and len(lists[layer]) < fmt.BIN_HITS:
            lists[layer].append((idx, pos))
    return lists


def layer_order(lists):
    layers = [layer for layer in range(fmt.NUM_LAYERS) if lists[layer]]
    return sorted(layers, key=lambda layer: (len(lists[layer]), layer))


def fit(candidate, bank, requests=None, num_cols=fmt.NUM_COLS):
    """Fit one candidate; bank is the configuration bank of its header. Returns a Track."""
    lists = hit_lists(candidate)
    kept = [Record(kfupd.seed(candidate.col, candidate.row, bank, num_cols))]
    for layer in layer_order(lists):
        children = []
        for parent in kept:
            for number, (idx, pos) in enumerate(lists[layer]):
                request = kfupd.Request(tag=len(children), layer=layer, bank=candidate.bank,
                                        state=parent.state, hit=pos)
                if requests is not None:
                    requests.append(request)
                result = kfupd.update(request, bank)
                child = Record(result.state, parent.chosen, parent.dchi2)
                child.chosen[layer] = number
                child.dchi2[layer] = min(result.dchi2_rphi + result.dchi2_rz, DCHI2_MAX)
                children.append(child)
        # Python's sort is stable, so equal totals keep issue order
        children.sort(key=Record.total)
        kept = children[:KEPT]
    return Track(candidate, kept[0], lists)


def refit(candidate, bank, track, drop, requests=None, num_cols=fmt.NUM_COLS):
    """Refit a track from its bin seed without layer drop, on the hits of its first fit."""
    # Keep the chosen hit of every other layer, so each step has exactly one child
    lists = [[] for _ in range(fmt.NUM_LAYERS)]
    for layer in range(fmt.NUM_LAYERS):
        if layer != drop and track.layer_mask >> layer & 1:
            lists[layer] = [(track.hit_idx[layer], track.hit_pos[layer])]
    record = Record(kfupd.seed(candidate.col, candidate.row, bank, num_cols))
    for layer in track.order:
        if layer == drop:
            continue
        request = kfupd.Request(tag=0, layer=layer, bank=candidate.bank, state=record.state,
                                hit=track.hit_pos[layer])
        if requests is not None:
            requests.append(request)
        result = kfupd.update(request, bank)
        record = Record(result.state, record.chosen, record.dchi2)
        record.chosen[layer] = 0
        record.dchi2[layer] = min(result.dchi2_rphi + result.dchi2_rz, DCHI2_MAX)
    refitted = Track(candidate, record, lists)
    refitted.order = [layer for layer in track.order if layer != drop]
    refitted.refit = 1
    return refitted
