# Select: cuts, bin consistency and overlap flag

from . import formats as fmt
from . import kfupd

EDGE_PHI = 29127


def overlap(phit, band):
    magnitude = abs(phit) & fmt.mask(20)
    return max(EDGE_PHI - band, 0) <= magnitude <= EDGE_PHI + band


class Retirement:
    __slots__ = ("slot", "cand", "accept", "word", "sat")

    def __init__(self, slot, cand, accept, word, sat):
        self.slot = slot
        self.cand = cand
        self.accept = accept
        self.word = word
        self.sat = sat


def select(track, bank, num_cols=fmt.NUM_COLS):
    """Retirement of one fitted track with the settings of its event's bank."""
    out = kfupd.export(track.state, bank, num_cols)
    keep = (out.chi2_rphi <= bank.chi2_cut_rphi
            and out.chi2_rz <= bank.chi2_cut_rz
            and abs(out.qopt) <= bank.qopt_cut
            and out.on_grid
            and out.col == track.col
            and out.row == track.row)
    # Pack the track word
    word = fmt.TRACK_WORD.pack(
        is_trailer=0, cand=track.cand, flag_rsvd=0, flag_refit=track.refit,
        flag_overlap=1 if overlap(out.phit, bank.overlap_band) else 0,
        flag_sat=out.sat, layer_mask=track.layer_mask,
        chi2_rz=out.chi2_rz, chi2_rphi=out.chi2_rphi, d0=out.d0, z0=out.z0,
        cot_theta=out.cot_theta, phi0=out.phi0, qopt=out.qopt)
    return Retirement(track.slot, track.cand, 1 if keep else 0, word if keep else 0,
                      track.state.sat)
