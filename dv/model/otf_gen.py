# Event generator for one barrel sector

import math
from dataclasses import dataclass, field, replace

import numpy as np

# Detector and physics defaults (lengths in mm, angles in rad, momenta in GeV)
FIELD_T = 3.8
CURV_PER_QOPT = 0.299792458e-3 * FIELD_T
LAYER_RADII = (250.0, 350.0, 500.0, 680.0, 880.0, 1080.0)
STAGGER = 12.0
SECTOR_WIDTH = math.radians(20.0)
COVER_HALF = math.radians(16.0)
ETA_MAX = 1.0
Z0_SIGMA = 50.0
PT_MIN = 1.0
PT_MAX = 100.0
PT_THRESHOLD = 3.0
REF_RADIUS = 650.0
NUM_TRACKS = 100
NUM_NOISE = 120

# Vertex mode: tracks per vertex, pT range and spectrum power
HARD_SCATTER = (10, 2.0, 100.0, 2)
PILEUP = (3, 1.0, 100.0, 3)
NUM_PILEUP = 30

# Three-sector mode: the part of each neighbour sector next to the edge that also gets tracks
EDGE_DEG = 6.0
NUM_LINKS = 12
NUM_LAYERS = 6
MAX_HITS = 2048

# Module sizes per layer, phi direction then z
MODULE_WIDTH = (25.0, 25.0, 25.0, 50.0, 50.0, 50.0)
MODULE_LENGTH = (50.0, 50.0, 50.0, 50.0, 50.0, 50.0)
MODULE_OVERLAP = 3.0
BLOCKS_PER_LAYER = (1, 1, 2, 3, 4, 5)

# Resolution and material per layer
SIGMA_U = (0.025, 0.025, 0.025, 0.030, 0.030, 0.030)
SIGMA_V = (0.40, 0.40, 0.40, 1.20, 1.20, 1.20)
MATERIAL_X0 = (0.015, 0.015, 0.015, 0.020, 0.020, 0.020)

# Stub bend: units per unit of tan(crossing angle), noise in bend units
BEND_GAIN = (330.0, 235.0, 165.0, 121.0, 94.0, 76.0)
BEND_SIGMA = 0.4

# Beat encoding
BEAT_HIT = 0
BEAT_MARKER = 1
U_LSB = 1.0 / 256.0
V_LSB = 1.0 / 256.0
BLOCK_NONE = 7


def binary_angle(phi, width=20):
    scale = (1 << width) / (2.0 * math.pi)
    return int(round(phi * scale)) & ((1 << width) - 1)


def wrap(phi):
    return (phi + math.pi) % (2.0 * math.pi) - math.pi


def qopt_to_curvature(qopt):
    return CURV_PER_QOPT * qopt


def hit_beat(module_id, u, v, bend):
    word = (BEAT_HIT & 0x3) << 62
    word |= (module_id & 0xFFF) << 50
    word |= (u & 0xFFFF) << 34
    word |= (v & 0xFFFF) << 18
    word |= (bend & 0xFF) << 10
    return word


def marker_beat(tag):
    tag &= 0xFF
    return (BEAT_MARKER << 62) | ((~tag & 0xFF) << 8) | tag


@dataclass
class Module:
    module_id: int
    layer: int
    phi: float
    radius: float
    z: float
    width: float
    length: float
    index_phi: int
    index_z: int

    def to_global(self, u, v):
        cos_phi = math.cos(self.phi)
        sin_phi = math.sin(self.phi)
        x = self.radius * cos_phi - u * sin_phi
        y = self.radius * sin_phi + u * cos_phi
        return x, y, self.z + v


@dataclass
class Geometry:
    sector_phi: float
    sector_phi_code: int
    modules: dict
    blk_layer: list
    table: dict = field(default_factory=dict)
    grid: list = field(default_factory=list)

    def layer_modules(self, layer):
        return [m for m in self.modules.values() if m.layer == layer]

    def overlap_phi(self, layer, index_phi=None):
        """Global phi of the middle of a phi overlap between two modules of a layer."""
        rows = self.grid[layer]
        count = len(rows)
        i = count // 2 if index_phi is None else index_phi
        a = rows[i][0]
        b = rows[i + 1][0]
        edge_a = a.phi + 0.5 * a.width / a.radius
        edge_b = b.phi - 0.5 * b.width / b.radius
        return 0.5 * (edge_a + edge_b)


@dataclass
class Track:
    track_id: int
    charge: int
    pt: float
    qopt: float
    phi0: float
    eta: float
    cot_theta: float
    z0: float
    d0: float
    phit: float
    forced: bool = False
    vertex: int = -1


@dataclass
class Hit:
    track_id: int
    layer: int
    link: int
    position: int
    module_id: int
    u_code: int
    v_code: int
    bend: int
    true_xyz: tuple
    meas_xyz: tuple
    r: float
    phi: float
    z: float
    order: int = 0


@dataclass
class Event:
    tag: int
    links: list
    tracks: list
    hits: list
    options: dict
    hard_scatter_z: float = None


def _layer_blocks(blocks_per_layer):
    blk_layer = []
    for layer, count in enumerate(blocks_per_layer):
        blk_layer += [layer] * count
    blk_layer += [BLOCK_NONE] * (16 - len(blk_layer))
    return blk_layer


def build_geometry(seed, sector_phi=math.radians(50.0), blocks_per_layer=BLOCKS_PER_LAYER):
    rng = np.random.default_rng(seed)
    blk_layer = _layer_blocks(blocks_per_layer)
    modules = {}
    grid = []

    for layer, radius in enumerate(LAYER_RADII):
        width = MODULE_WIDTH[layer]
        length = MODULE_LENGTH[layer]
        pitch = (width - MODULE_OVERLAP) / radius
        n_phi = int(math.ceil(2.0 * COVER_HALF / pitch)) + 1
        z_max = radius * math.sinh(ETA_MAX) + 4.0 * Z0_SIGMA
        n_z = int(math.ceil(2.0 * z_max / length))

        # Place modules staggered in radius
        layer_list = []
        rows = []
        for i in range(n_phi):
            phi = sector_phi + (i - 0.5 * (n_phi - 1)) * pitch
            r_module = radius + (STAGGER if i % 2 else 0.0)
            row = []
            for j in range(n_z):
                z = (j - 0.5 * (n_z - 1)) * length
                module = Module(-1, layer, wrap(phi), r_module, z, width, length, i, j)
                row.append(module)
                layer_list.append(module)
            rows.append(row)
        grid.append(rows)

        # Spread module ids over the layer's blocks, shuffled inside each block
        blocks = [b for b, owner in enumerate(blk_layer) if owner == layer]
        per_block = int(math.ceil(len(layer_list) / len(blocks)))
        if per_block > 256:
            raise ValueError(f"layer {layer} needs {len(layer_list)} modules")
        order = rng.permutation(len(layer_list))
        for k, position in enumerate(order):
            block = blocks[k // per_block]
            slots = rng.permutation(256) if k % per_block == 0 else slots
            entry = int(slots[k % per_block])
            module = layer_list[position]
            module.module_id = (block << 8) | entry
            modules[module.module_id] = module

    geometry = Geometry(sector_phi, binary_angle(sector_phi), modules, blk_layer, {}, grid)
    geometry.table = encode_table(geometry)
    return geometry


def _signed_field(value, width):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    return max(low, min(high, value)) & ((1 << width) - 1)


def bend_factor(module):
    """Columns per bend unit at the module radius."""
    return -48.0 / (BEND_GAIN[module.layer] * 0.5 * CURV_PER_QOPT * module.radius)


def encode_entry(geometry, module):
    """Table entry in the quadrant frame of the module centre."""
    x = module.radius * math.cos(module.phi)
    y = module.radius * math.sin(module.phi)
    quad = int(round(math.atan2(y, x) / (0.5 * math.pi))) % 4
    turn = -quad * 0.5 * math.pi
    xq = x * math.cos(turn) - y * math.sin(turn)
    yq = x * math.sin(turn) + y * math.cos(turn)
    alpha = module.phi + 0.5 * math.pi + turn
    entry = _signed_field(int(round(xq * 2048)), 24)
    entry |= _signed_field(int(round(yq * 2048)), 24) << 24
    entry |= _signed_field(int(round(math.cos(alpha) * 16384)), 16) << 48
    entry |= _signed_field(int(round(math.sin(alpha) * 16384)), 16) << 64
    entry |= _signed_field(int(round(module.z * 64)), 18) << 80
    entry |= _signed_field(int(round(bend_factor(module) * 2048)), 16) << 98
    entry |= quad << 114
    return entry


def encode_table(geometry):
    """Module table entries as 128-bit integers, keyed by module id."""
    return {mid: encode_entry(geometry, m) for mid, m in geometry.modules.items()}


# Helix propagation


class _State:
    __slots__ = ("x", "y", "z", "psi", "cot", "kappa", "s")

    def __init__(self, x, y, z, psi, cot, kappa):
        self.x, self.y, self.z = x, y, z
        self.psi, self.cot, self.kappa = psi, cot, kappa
        self.s = 0.0

    def at(self, s):
        k = self.kappa
        psi_s = self.psi - k * s
        if abs(k * s) < 1e-9:
            x = self.x + s * math.cos(self.psi)
            y = self.y + s * math.sin(self.psi)
        else:
            x = self.x + (math.sin(self.psi) - math.sin(psi_s)) / k
            y = self.y + (math.cos(psi_s) - math.cos(self.psi)) / k
        return x, y, self.z + s * self.cot, psi_s

    def plane_crossing(self, module):
        """Path length to the module plane, or None when the helix misses it."""
        cos_m = math.cos(module.phi)
        sin_m = math.sin(module.phi)
        f0 = self.x * cos_m + self.y * sin_m - module.radius
        denom = math.cos(self.psi - module.phi)
        if denom <= 0.05:
            return None
        s = -f0 / denom
        for _ in range(8):
            x, y, _, psi_s = self.at(s)
            f = x * cos_m + y * sin_m - module.radius
            d = math.cos(psi_s - module.phi)
            if d <= 0.05:
                return None
            step = f / d
            s -= step
            if abs(step) < 1e-7:
                break
        if s <= 1e-6:
            return None
        return s

    def move(self, s):
        x, y, z, psi_s = self.at(s)
        self.x, self.y, self.z, self.psi = x, y, z, psi_s


def _scatter(state, rng, material, pt):
    sin_theta = 1.0 / math.sqrt(1.0 + state.cot * state.cot)
    p = pt / sin_theta
    x = material / sin_theta
    theta0 = 0.0136 / p * math.sqrt(x) * (1.0 + 0.038 * math.log(x))
    kick_t, kick_l = rng.normal(0.0, theta0, 2)
    state.psi += kick_t / sin_theta
    theta = math.atan2(1.0, state.cot) + kick_l
    state.cot = math.cos(theta) / math.sin(theta)


def _candidate_modules(geometry, layer, phi, z):
    rows = geometry.grid[layer]
    first = rows[0][0]
    pitch = wrap(rows[1][0].phi - first.phi)
    i_mid = int(round(wrap(phi - first.phi) / pitch))
    length = first.length
    j_mid = int(round((z - rows[0][0].z) / length))
    out = []
    for i in (i_mid - 1, i_mid, i_mid + 1):
        if 0 <= i < len(rows):
            row = rows[i]
            for j in (j_mid - 1, j_mid, j_mid + 1):
                if 0 <= j < len(row):
                    out.append(row[j])
    return out


def _bend_code(layer, state, rng, radius_hit, kappa):
    sin_a = max(-0.99, min(0.99, 0.5 * kappa * radius_hit))
    tan_a = sin_a / math.sqrt(1.0 - sin_a * sin_a)
    bend = -BEND_GAIN[layer] * tan_a + rng.normal(0.0, BEND_SIGMA)
    return int(max(-127, min(127, round(bend))))


def _encode_local(u, v):
    u_code = int(round(u / U_LSB))
    v_code = int(round(v / V_LSB))
    u_code = max(-32768, min(32767, u_code))
    v_code = max(-32768, min(32767, v_code))
    return u_code, v_code


def _make_hit(geometry, module, track_id, u, v, bend, true_xyz):
    u_code, v_code = _encode_local(u, v)
    x, y, z = module.to_global(u_code * U_LSB, v_code * V_LSB)
    layer = module.layer
    link = 2 * layer + (module.index_phi % 2)
    return Hit(track_id, layer, link, -1, module.module_id, u_code, v_code, bend,
               true_xyz, (x, y, z), math.hypot(x, y), math.atan2(y, x), z)


def propagate(geometry, track, rng, material=MATERIAL_X0, smear=True, scatter=True):
    """Hits of one helical track, in crossing order."""
    kappa = qopt_to_curvature(track.qopt)
    x0 = -track.d0 * math.sin(track.phi0)
    y0 = track.d0 * math.cos(track.phi0)
    state = _State(x0, y0, track.z0, track.phi0, track.cot_theta, kappa)
    hits = []

    for layer, radius in enumerate(LAYER_RADII):
        done = set()
        while True:
            # Estimate position near the layer
            x_c, y_c, z_c = state.x, state.y, state.z
            probe = _State(x_c, y_c, z_c, state.psi, state.cot, kappa)
            r_now = math.hypot(x_c, y_c)
            s_guess = max(radius - r_now, 0.0)
            px, py, pz, _ = probe.at(s_guess)
            candidates = _candidate_modules(geometry, layer, math.atan2(py, px), pz)

            # Take the nearest crossing inside a module
            best = None
            for module in candidates:
                if module.module_id in done:
                    continue
                s = state.plane_crossing(module)
                if s is None:
                    continue
                hx, hy, hz, _ = state.at(s)
                u = -hx * math.sin(module.phi) + hy * math.cos(module.phi)
                v = hz - module.z
                if abs(u) <= 0.5 * module.width and abs(v) <= 0.5 * module.length:
                    if best is None or s < best[0]:
                        best = (s, module, u, v, (hx, hy, hz))
            if best is None:
                break

            s, module, u, v, true_xyz = best
            state.move(s)
            done.add(module.module_id)
            mu = u + (rng.normal(0.0, SIGMA_U[layer]) if smear else 0.0)
            mv = v + (rng.normal(0.0, SIGMA_V[layer]) if smear else 0.0)
            mu = max(-0.5 * module.width, min(0.5 * module.width, mu))
            mv = max(-0.5 * module.length, min(0.5 * module.length, mv))
            bend = _bend_code(layer, state, rng, math.hypot(state.x, state.y), kappa)
            hits.append(_make_hit(geometry, module, track.track_id, mu, mv, bend, true_xyz))
            if scatter:
                _scatter(state, rng, material[layer], track.pt)
    return hits


def phi_at_radius(qopt, phi0, radius, d0=0.0):
    kappa = qopt_to_curvature(qopt)
    return wrap(phi0 - math.asin(max(-1.0, min(1.0, 0.5 * kappa * radius))))


def make_track(track_id, qopt, phi0, cot_theta, z0, d0=0.0, forced=False):
    charge = 1 if qopt > 0 else -1
    qopt, phi0, cot_theta, z0, d0 = (float(x) for x in (qopt, phi0, cot_theta, z0, d0))
    return Track(track_id, charge, 1.0 / abs(qopt), qopt, wrap(phi0), math.asinh(cot_theta),
                 cot_theta, z0, d0, phi_at_radius(qopt, phi0, REF_RADIUS), forced)


def _random_tracks(rng, sector_phi, count, first_id, pt_min=PT_MIN, pt_max=PT_MAX, half_width=0.5 * SECTOR_WIDTH):
    inv_pt = rng.uniform(1.0 / pt_max, 1.0 / pt_min, count)
    charge = rng.choice((-1, 1), count)
    eta = rng.uniform(-ETA_MAX, ETA_MAX, count)
    z0 = rng.normal(0.0, Z0_SIGMA, count)
    phi0 = sector_phi + rng.uniform(-half_width, half_width, count)
    tracks = []
    for k in range(count):
        tracks.append(make_track(first_id + k, charge[k] * inv_pt[k], phi0[k],
                                 math.sinh(eta[k]), z0[k]))
    return tracks


def _power_law_pt(rng, count, pt_min, pt_max, power):
    """pT drawn from a 1/pT^power spectrum between pt_min and pt_max."""
    exponent = 1.0 - power
    low, high = pt_min ** exponent, pt_max ** exponent
    return (low + rng.uniform(0.0, 1.0, count) * (high - low)) ** (1.0 / exponent)


def _vertex_tracks(rng, sector_phi, first_id, n_pileup):
    """Tracks of a hard-scatter vertex and its pileup vertices, and the hard-scatter z."""
    tracks = []
    hard_scatter_z = None
    for vertex in range(n_pileup + 1):
        count, pt_min, pt_max, power = HARD_SCATTER if vertex == 0 else PILEUP
        z0 = float(rng.normal(0.0, Z0_SIGMA))
        if vertex == 0:
            hard_scatter_z = z0
        pt = _power_law_pt(rng, count, pt_min, pt_max, power)
        charge = rng.choice((-1, 1), count)
        eta = rng.uniform(-ETA_MAX, ETA_MAX, count)
        phi0 = sector_phi + rng.uniform(-0.5 * SECTOR_WIDTH, 0.5 * SECTOR_WIDTH, count)
        for k in range(count):
            track = make_track(first_id + len(tracks), charge[k] / pt[k], phi0[k], math.sinh(eta[k]), z0)
            track.vertex = vertex
            tracks.append(track)
    return tracks, hard_scatter_z


def _noise_hits(geometry, rng, count, layers=None, link=None):
    hits = []
    by_layer = [geometry.layer_modules(layer) for layer in range(NUM_LAYERS)]
    if link is not None:
        layers = [link // 2]
        by_layer[link // 2] = [m for m in by_layer[link // 2] if m.index_phi % 2 == link % 2]
    for _ in range(count):
        layer = int(rng.integers(NUM_LAYERS)) if layers is None else layers[len(hits) % len(layers)]
        module = by_layer[layer][int(rng.integers(len(by_layer[layer])))]
        u = rng.uniform(-0.5 * module.width, 0.5 * module.width)
        v = rng.uniform(-0.5 * module.length, 0.5 * module.length)
        bend = int(rng.integers(-40, 41))
        true_xyz = module.to_global(u, v)
        hits.append(_make_hit(geometry, module, -1, u, v, bend, true_xyz))
    return hits


def _assign_links(hits, rng, shuffle, forced_ids=(), forced_edge=None):
    per_link = [[] for _ in range(NUM_LINKS)]
    for hit in hits:
        per_link[hit.link].append(hit)
    for link, items in enumerate(per_link):
        if shuffle:
            order = rng.permutation(len(items))
            items[:] = [items[k] for k in order]
        else:
            items.sort(key=lambda h: (h.module_id, h.u_code, h.v_code))

        # Move the hits of forced tracks to one end of the link
        if forced_edge is not None:
            forced = [h for h in items if h.track_id in forced_ids]
            other = [h for h in items if h.track_id not in forced_ids]
            items[:] = forced + other if forced_edge == "first" else other + forced
        for position, hit in enumerate(items):
            hit.position = position
    return per_link


DEFAULTS = dict(
    n_tracks=NUM_TRACKS,
    pt_min=PT_MIN,
    pt_max=PT_MAX,
    n_stiff=0,
    stiff_pt_min=25.0,
    noise=NUM_NOISE,
    forced=(),
    fill_hits=None,
    link_noise={},
    empty=False,
    smear=True,
    scatter=True,
    shuffle_links=False,
    forced_edge=None,
    copies=1,
    first_tag=0,
    tags=None,
    vertices=False,
    n_pileup=NUM_PILEUP,
    neighbours=None,
    edge_deg=EDGE_DEG,
)


def neighbour_geometry(seed, geometry, side):
    """The chip of the sector below (side 0) or above (side 1): the same module layout turned by 20 degrees."""
    blocks_per_layer = tuple(geometry.blk_layer.count(layer) for layer in range(NUM_LAYERS))
    turn = -SECTOR_WIDTH if side == 0 else SECTOR_WIDTH
    return build_geometry(seed, wrap(geometry.sector_phi + turn), blocks_per_layer)


def _chip_event(geometry, rng, tag, tracks, opts):
    """Hits and link beats of one chip for tracks drawn over three sectors, with the chip's own noise."""
    hits = []
    for track in tracks:
        hits += propagate(geometry, track, rng, smear=opts["smear"], scatter=opts["scatter"])
    hits += _noise_hits(geometry, rng, opts["noise"])
    for order, hit in enumerate(hits):
        hit.order = order
    per_link = _assign_links(hits, rng, opts["shuffle_links"])
    links = []
    for items in per_link:
        beats = [(0, hit_beat(h.module_id, h.u_code, h.v_code, h.bend)) for h in items]
        beats.append((1, marker_beat(tag)))
        links.append(beats)
    ordered = [h for items in per_link for h in items]
    return Event(tag & 0xFF, links, tracks, ordered, opts)


def _three_sector_event(geometry, rng, tag, opts):
    """Tracks over the own sector and the edges of both neighbours, hits for all three chips.

    The random tracks keep the density of n_tracks per sector. The event is the own chip's, and its
    neighbours attribute holds the lower and the upper chip's events of the same tracks.
    """
    tracks = []
    for spec in opts["forced"]:
        spec = dict(spec)
        if "pt" in spec:
            spec["qopt"] = spec.pop("charge", 1) / spec.pop("pt")
        if "eta" in spec:
            spec["cot_theta"] = math.sinh(spec.pop("eta"))
        tracks.append(make_track(len(tracks), spec["qopt"], spec["phi0"], spec.get("cot_theta", 0.0),
                                 spec.get("z0", 0.0), spec.get("d0", 0.0), True))
    half_width = 0.5 * SECTOR_WIDTH + math.radians(opts["edge_deg"])
    count = int(round(opts["n_tracks"] * half_width / (0.5 * SECTOR_WIDTH)))
    tracks += _random_tracks(rng, geometry.sector_phi, count, len(tracks), opts["pt_min"], opts["pt_max"],
                             half_width)
    event = _chip_event(geometry, rng, tag, tracks, opts)
    event.neighbours = [_chip_event(chip, rng, tag, tracks, opts) for chip in opts["neighbours"]]
    return event


def generate_event(geometry, rng, tag, **options):
    opts = dict(DEFAULTS)
    opts.update(options)
    if opts["neighbours"] is not None and not opts["empty"]:
        return _three_sector_event(geometry, rng, tag, opts)
    tracks = []
    hits = []
    hard_scatter_z = None

    if not opts["empty"]:
        # Forced tracks first, then random ones
        for spec in opts["forced"]:
            spec = dict(spec)
            if "pt" in spec:
                spec["qopt"] = spec.pop("charge", 1) / spec.pop("pt")
            if "eta" in spec:
                spec["cot_theta"] = math.sinh(spec.pop("eta"))
            spec.setdefault("cot_theta", 0.0)
            spec.setdefault("z0", 0.0)
            tracks.append(make_track(len(tracks), spec["qopt"], spec["phi0"],
                                     spec["cot_theta"], spec["z0"], spec.get("d0", 0.0), True))
        # Draw the vertices in place of the random tracks in vertex mode
        if opts["vertices"]:
            added, hard_scatter_z = _vertex_tracks(rng, geometry.sector_phi, len(tracks), opts["n_pileup"])
            tracks += added
        else:
            tracks += _random_tracks(rng, geometry.sector_phi, opts["n_tracks"], len(tracks),
                                     opts["pt_min"], opts["pt_max"])

        # Add stiff tracks, which stay in their own bin when the Hough scale is lowered
        if opts["n_stiff"]:
            tracks += _random_tracks(rng, geometry.sector_phi, opts["n_stiff"], len(tracks),
                                     opts["stiff_pt_min"], opts["pt_max"])

        for track in tracks:
            hits += propagate(geometry, track, rng, smear=opts["smear"], scatter=opts["scatter"])
        hits += _noise_hits(geometry, rng, opts["noise"])
        for link, count in opts["link_noise"].items():
            hits += _noise_hits(geometry, rng, count, link=int(link))

        # Send every hit several times over, to fill each bin layer it marks
        if opts["copies"] > 1:
            hits = [replace(hit) for hit in hits for _ in range(opts["copies"])]

        # Top up with noise to reach a fixed hit count
        if opts["fill_hits"] is not None:
            missing = opts["fill_hits"] - len(hits)
            if missing < 0:
                hits = hits[:opts["fill_hits"]]
            else:
                hits += _noise_hits(geometry, rng, missing, layers=list(range(NUM_LAYERS)))

    for order, hit in enumerate(hits):
        hit.order = order
    forced_ids = {t.track_id for t in tracks if t.forced}
    per_link = _assign_links(hits, rng, opts["shuffle_links"], forced_ids, opts["forced_edge"])

    # Beats per link, the marker last
    links = []
    for items in per_link:
        beats = [(0, hit_beat(h.module_id, h.u_code, h.v_code, h.bend)) for h in items]
        beats.append((1, marker_beat(tag)))
        links.append(beats)

    ordered = [h for items in per_link for h in items]
    return Event(tag & 0xFF, links, tracks, ordered, opts, hard_scatter_z)


def generate_events(geometry, n_events, seed, per_event=None, **options):
    """Generate n_events events; per_event maps an event index to option overrides."""
    rng = np.random.default_rng(seed)
    first_tag = options.get("first_tag", 0)
    tags = options.get("tags")
    events = []
    for k in range(n_events):
        opts = dict(options)
        if per_event and k in per_event:
            opts.update(per_event[k])
        tag = tags[k] if tags is not None else first_tag + k
        events.append(generate_event(geometry, rng, tag, **opts))
    return events


def reconstructable(event, geometry, pt_min=PT_THRESHOLD, min_layers=5):
    """Track ids at or above threshold with hits in enough layers and phiT inside the sector."""
    layers = {}
    for hit in event.hits:
        if hit.track_id >= 0:
            layers.setdefault(hit.track_id, set()).add(hit.layer)
    out = []
    for track in event.tracks:
        in_sector = abs(wrap(track.phit - geometry.sector_phi)) < 0.5 * SECTOR_WIDTH
        if track.pt >= pt_min and len(layers.get(track.track_id, ())) >= min_layers and in_sector:
            out.append(track.track_id)
    return out


if __name__ == "__main__":
    import sys
    import time
    seed = int(sys.argv[1]) if len(sys.argv) > 1 else 1
    start = time.time()
    geo = build_geometry(seed)
    events = generate_events(geo, 10, seed)
    for ev in events:
        per_layer = [sum(1 for h in ev.hits if h.layer == layer) for layer in range(NUM_LAYERS)]
        print(f"event tag {ev.tag}: {len(ev.hits)} hits, per layer {per_layer}, "
              f"{len(reconstructable(ev, geo))} reconstructable tracks")
    print(f"{len(geo.modules)} modules, {time.time() - start:.2f} s")
