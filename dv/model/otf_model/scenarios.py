# Directed scenarios built on the link edits and bank changes

from . import regs
from . import vectors as vec


def _keep_used(geometry, events):
    used = {hit.module_id for event in events for hit in event.hits}
    geometry.table = {mid: entry for mid, entry in geometry.table.items() if mid in used}


def link_errors(gen, seed=8):
    """Malformed, missing and skipped markers, bad and foreign hits, an older tag, a late link."""
    geometry = gen.build_geometry(seed)
    events = gen.generate_events(geometry, 10, seed, n_tracks=20, noise=20)
    foreign = next(block << 8 for block, layer in enumerate(geometry.blk_layer) if layer == 5)
    edited = list(events)
    edited[1] = vec.with_bad_marker(events[1], 4)
    edited[2] = vec.without_marker(events[2], 9)
    edited[4] = vec.with_bad_hit(vec.with_foreign_hit(events[4], 0, foreign), 3)
    edited[5] = vec.with_marker_tag(events[5], 2, 200)
    edited[7] = vec.without_link(events[7], 11)
    _keep_used(geometry, events)
    skew = vec.Timing(skew=[5 * link for link in range(12)])
    return vec.Scenario("link_errors", geometry, {regs.SECTOR_PHI: geometry.sector_phi_code}, [
        vec.Events(edited[:6]),
        vec.Events(edited[6:], timing=skew, late={1: 1 << 3}),
    ])


def bank_changes(gen, seed=31):
    """Three committed banks with other majority, window, cuts, seed and variances, a link off."""
    geometry = gen.build_geometry(seed)
    first = gen.generate_events(geometry, 4, seed, n_tracks=40, noise=40)
    second = gen.generate_events(geometry, 4, seed + 1, n_tracks=40, noise=40, tags=[4, 5, 6, 7])
    third = gen.generate_events(geometry, 3, seed + 2, n_tracks=220, noise=100, tags=[8, 9, 10])
    fourth = gen.generate_events(geometry, 3, seed + 3, n_tracks=30, noise=30, tags=[20, 21, 22])
    fourth[1] = gen.generate_events(geometry, 1, seed + 4, empty=True, tags=[21])[0]
    _keep_used(geometry, first + second + third + fourth)
    settings = {
        regs.MAJORITY: 4, regs.BEND_TOL: 1, regs.QOPT_CUT: 0x4000, regs.OVERLAP_BAND: 0x3000,
        regs.CHI2_CUT_RPHI: 0x400, regs.CHI2_CUT_RZ: 0x1800, regs.REF_RADIUS: 0x5000,
        regs.SEED_COV_BASE + 8: 0x2000000, regs.SEED_COV_BASE + 12: 0x3FFFFFF,
        regs.HIT_VAR_RPHI_BASE + 8: 300, regs.HIT_VAR_Z_BASE + 20: 2000,
        regs.MS_RPHI_BASE + 4 * (16 * 5 + 3): 5000,
    }
    later = {regs.MAJORITY: 5, regs.BEND_TOL: 3, regs.LINK_ENABLE: 0xBFF}
    # The shadow write in mid-event waits for the next commit
    return vec.Scenario("bank_changes", geometry, {regs.SECTOR_PHI: geometry.sector_phi_code}, [
        vec.Events(first, mid_writes={2: {regs.HIT_VAR_Z_BASE: 200}}),
        vec.Config(writes=settings),
        vec.Events(second),
        vec.Config(writes=later),
        vec.Events(third),
        vec.Events(fourth),
    ])


def trailer_loss(gen, seed=41):
    """Output held off while dropped events jump tags, so the drop record queue overflows."""
    geometry = gen.build_geometry(seed)
    tags = list(range(8)) + [9 + 2 * k for k in range(15)]
    # The first event fills the vertex finder, the sideband unit takes it and the next three events whole,
    # and egress's output FIFO takes the fifth, so only their five slots free up
    held = gen.generate_events(geometry, len(tags), seed, n_tracks=10, noise=10, tags=tags,
                               per_event={0: {"n_tracks": 60}})
    after = gen.generate_events(geometry, 3, seed + 1, n_tracks=20, noise=20, tags=[40, 41, 42])
    _keep_used(geometry, held + after)
    stall = len(tags) * 240 + 1500
    # Thirteen events take the slots, nine single-event records fill the queue, the rest are lost
    dropped = range(13, 22)
    lost = range(22, len(tags))
    return vec.Scenario("trailer_loss", geometry, {regs.SECTOR_PHI: geometry.sector_phi_code}, [
        vec.Events(held, stalls=[(0, stall)], dropped=dropped, lost=lost),
        vec.Events(after),
    ])


def startup(gen, seed=51):
    """Start-up after each reset with older, malformed and newer first markers on some links."""
    geometry = gen.build_geometry(seed)
    first = gen.generate_events(geometry, 3, seed, n_tracks=20, noise=20, tags=[100, 101, 102])
    second = gen.generate_events(geometry, 3, seed + 1, n_tracks=20, noise=20, tags=[7, 8, 9])
    _keep_used(geometry, first + second)
    hit = (0, second[0].links[0][0][1])

    def marker(tag):
        return (1, vec.fmt.marker_beat(tag))

    bad = (1, vec.fmt.marker_beat(98) ^ (1 << 40))
    # Link 0 decides the newest tag, the others catch up through a marker with that tag
    primer_first = {0: [marker(99)], 3: [marker(97), hit, marker(98), hit, marker(99)],
                    6: [bad, hit, marker(99)], 9: [marker(98), marker(99)]}
    primer_second = {0: [marker(5)], 1: [marker(6)], 2: [marker(4), hit, marker(6)],
                     11: [marker(6)]}
    return vec.Scenario("startup", geometry, {regs.SECTOR_PHI: geometry.sector_phi_code}, [
        vec.Events(first, primer=primer_first),
        vec.Reset(datapath=True),
        vec.Events(second, primer=primer_second),
    ])


def enable_changes(gen, seed=61):
    """ENABLE cleared and set again, a link leaving and rejoining, counters cleared."""
    geometry = gen.build_geometry(seed)
    runs = [gen.generate_events(geometry, 2, seed + k, n_tracks=20, noise=20,
                                tags=[10 * k + n for n in range(2)]) for k in range(5)]
    _keep_used(geometry, [event for run in runs for event in run])
    keep = regs.CTRL_ENABLE
    return vec.Scenario("enable_changes", geometry, {regs.SECTOR_PHI: geometry.sector_phi_code}, [
        vec.Events(runs[0]),
        vec.Config(commit=False, enable=False),
        vec.Events(runs[1]),
        vec.Config(writes={regs.CTRL: keep | regs.CTRL_CLEAR_COUNTERS}, commit=False),
        vec.Events(runs[2]),
        vec.Config(writes={regs.LINK_ENABLE: 0xFF7}),
        vec.Events(runs[3]),
        vec.Config(writes={regs.LINK_ENABLE: 0xFFF}),
        vec.Events(runs[4]),
    ])


def pv_drop_run(gen, seed=82):
    """A run of dropped events between sent ones, each dropped trailer through the vertex finder."""
    geometry = gen.build_geometry(seed)
    # The first event fills the vertex finder, the sideband unit takes it and the next three events whole,
    # and egress's output FIFO takes the fifth, so thirteen events take the slots
    held = gen.generate_events(geometry, 18, seed, n_tracks=20, noise=20, per_event={0: {"n_tracks": 60}})
    after = gen.generate_events(geometry, 3, seed + 1, n_tracks=20, noise=20, tags=[18, 19, 20])
    _keep_used(geometry, held + after)
    return vec.Scenario("pv_drop_run", geometry, {regs.SECTOR_PHI: geometry.sector_phi_code}, [
        vec.Events(held, stalls=[(0, len(held) * 240 + 1500)], dropped=range(13, len(held))),
        vec.Events(after),
    ])


def pv_long_stall(gen, seed=83):
    """A stall that drops a long run of events, released while later events arrive at the full rate."""
    geometry = gen.build_geometry(seed)
    count = 108
    held = gen.generate_events(geometry, count, seed, n_tracks=10, noise=10, per_event={0: {"n_tracks": 60}})
    after = gen.generate_events(geometry, 16, seed + 1, n_tracks=20, noise=20,
                                tags=[count + k for k in range(16)])
    _keep_used(geometry, held + after)

    # Release the output 600 cycles after the last held event starts and send the next events from 200
    # cycles after the release. The sideband unit holds four events whole and egress's output FIFO the
    # next two, which are small in this seed, so fourteen events take the slots. The record of 94 dropped
    # trailers then leaves in about 100 cycles behind the fourteen held events, so no later event waits
    # long enough for the eight slots to fill.
    stall = count * 240 + 360
    skew = vec.Timing(skew=[200] * 12)
    return vec.Scenario("pv_long_stall", geometry, {regs.SECTOR_PHI: geometry.sector_phi_code}, [
        vec.Events(held, stalls=[(0, stall)], dropped=range(14, count), drain=False),
        vec.Events(after, timing=skew),
    ])


SCENARIOS = {"startup": startup, "enable_changes": enable_changes, "link_errors": link_errors, "bank_changes": bank_changes,
             "trailer_loss": trailer_loss, "pv_drop_run": pv_drop_run, "pv_long_stall": pv_long_stall}
