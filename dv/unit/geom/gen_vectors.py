#!/usr/bin/env python3
"""Geometry unit test vectors."""

import math
import sys
from pathlib import Path

import numpy as np

SEED = 20261220
LATENCY = 31
NUM_LAYERS = 6
BLOCK_NONE = 7

# CORDIC constants as written in the geometry section
ITERATIONS = 20
ANGLE_W = 24
CORDIC_W = 28
ATAN_TABLE = (2097152, 1238021, 654136, 332050, 166669, 83416, 41718, 20860, 10430, 5215,
              2608, 1304, 652, 326, 163, 81, 41, 20, 10, 5)
GAIN_INV = 39797
STEP_LIMIT = 4095

# Uneven block ownership, with one block owned by nobody
BLK_LAYER = (5, 0, 3, 1, 5, 2, 4, 2, 5, 3, 1, 4, 2, 5, BLOCK_NONE, 4)

LAYER_RADII = (250.0, 350.0, 500.0, 680.0, 880.0, 1080.0)
STAGGER = 12.0
MODULE_WIDTH = (25.0, 25.0, 25.0, 50.0, 50.0, 50.0)
MODULE_LENGTH = 50.0
BEND_GAIN = (330.0, 235.0, 165.0, 121.0, 94.0, 76.0)
CURV = 0.299792458e-3 * 3.8


def wrap(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def sat(value, width):
    return max(-(1 << (width - 1)), min((1 << (width - 1)) - 1, value))


def usat(value, width):
    return max(0, min((1 << width) - 1, value))


def field(word, low, width, signed=True):
    value = (word >> low) & ((1 << width) - 1)
    return wrap(value, width) if signed else value


def unpack_entry(word):
    return {
        "xc": field(word, 0, 24),
        "yc": field(word, 24, 24),
        "cu": field(word, 48, 16),
        "su": field(word, 64, 16),
        "zc": field(word, 80, 18),
        "bend_scale": field(word, 98, 16),
        "quad": field(word, 114, 2, False),
        "v_flip": field(word, 116, 1, False),
    }


def pack_entry(xc, yc, cu, su, zc, bend_scale, quad, v_flip, spare=0):
    word = xc & 0xFFFFFF
    word |= (yc & 0xFFFFFF) << 24
    word |= (cu & 0xFFFF) << 48
    word |= (su & 0xFFFF) << 64
    word |= (zc & 0x3FFFF) << 80
    word |= (bend_scale & 0xFFFF) << 98
    word |= (quad & 0x3) << 114
    word |= (v_flip & 0x1) << 116
    word |= (spare & 0x7FF) << 117
    return word


def check_atan_table():
    for i, value in enumerate(ATAN_TABLE):
        expect = math.floor(math.atan(2.0 ** -i) * (1 << ANGLE_W) / (2.0 * math.pi) + 0.5)
        assert value == expect, f"atan table entry {i}"
    gain = 1.0
    for i in range(ITERATIONS):
        gain *= math.sqrt(1.0 + 2.0 ** (-2 * i))
    assert GAIN_INV == round((1 << 16) / gain)


def convert(word, u, v, bend, cfg):
    """Bit-exact result of one hit, as specified in the geometry section."""
    e = unpack_entry(word)
    limit = 1 << (CORDIC_W - 1)

    # Quadrant frame position and z
    x = 4 * e["xc"] + ((u * e["cu"] + (1 << 8)) >> 9)
    y = 4 * e["yc"] + ((u * e["su"] + (1 << 8)) >> 9)
    sign = -1 if e["v_flip"] else 1
    z = sat(e["zc"] + ((sign * v + 2) >> 2), 18)

    # Vectoring CORDIC
    angle = wrap((e["quad"] << 22) - (cfg["sector_phi"] << 4) + 8, ANGLE_W)
    for i in range(ITERATIONS):
        assert -limit <= x < limit and -limit <= y < limit, "CORDIC word overflow"
        if y >= 0:
            x, y, angle = x + (y >> i), y - (x >> i), wrap(angle + ATAN_TABLE[i], ANGLE_W)
        else:
            x, y, angle = x - (y >> i), y + (x >> i), wrap(angle - ATAN_TABLE[i], ANGLE_W)
    assert -limit <= x < limit and -limit <= y < limit, "CORDIC word overflow"
    phi = wrap(angle >> 4, 20)
    xs = 0 if x < 0 else x >> 4
    r = usat((xs * GAIN_INV + (1 << 19)) >> 20, 16)

    # Hough inputs
    step_raw = ((r - cfg["ref_radius"]) * cfg["col_step_scale"] + (1 << 15)) >> 16
    step = max(-STEP_LIMIT, min(STEP_LIMIT, step_raw))
    poff = (phi * cfg["phi_row_scale"] + (1 << 29) + (1 << 11)) >> 12
    phit = sat(poff - 16 * step, 21)

    # Bend window
    col = (bend * e["bend_scale"] + (1 << 15)) >> 11
    lo = col - cfg["bend_tol"]
    hi = col + cfg["bend_tol"]
    win_valid = int(hi >= 0 and lo <= 31)
    col_lo = min(max(lo, 0), 31)
    col_hi = min(max(hi, 0), 31)
    cases = {
        "r saturated": r == 0xFFFF, "r zero": r == 0,
        "z high": z == (1 << 17) - 1, "z low": z == -(1 << 17),
        "step at the high limit": step_raw == STEP_LIMIT, "step at the low limit": step_raw == -STEP_LIMIT,
        "step one past the high limit": step_raw == STEP_LIMIT + 1,
        "step one past the low limit": step_raw == -STEP_LIMIT - 1,
        "step clamped high": step_raw > STEP_LIMIT, "step clamped low": step_raw < -STEP_LIMIT,
        "step beyond s15 high": step_raw >= 1 << 14, "step beyond s15 low": step_raw < -(1 << 14),
        "phit high": phit == (1 << 20) - 1, "phit low": phit == -(1 << 20),
        "window below": hi < 0, "window above": lo > 31,
        "window clamped low": lo < 0 <= hi, "window clamped high": lo <= 31 < hi,
        "window inside": 0 <= lo and hi <= 31,
    }
    return {"r": r, "phi": phi, "z": z, "phit": phit, "step": step,
            "col_lo": col_lo, "col_hi": col_hi, "win_valid": win_valid, "cases": cases}


def binary_angle(phi, width=20):
    return wrap(int(round(phi * (1 << width) / (2.0 * math.pi))), width)


def default_cfg(sector_deg):
    return {"sector_phi": binary_angle(math.radians(sector_deg)) & 0xFFFFF, "ref_radius": 20800,
            "phi_row_scale": 18432, "col_step_scale": 18251, "bend_tol": 2}


class Geometry:
    """Physical modules of a few phi columns per layer, plus entries with random contents."""

    def __init__(self, rng, centre_deg):
        self.rng = rng
        self.modules = {}
        self.free = {block: list(rng.permutation(256)) for block in range(16)}
        self.blocks = [[b for b, owner in enumerate(BLK_LAYER) if owner == layer]
                       for layer in range(NUM_LAYERS)]
        for layer, radius in enumerate(LAYER_RADII):
            width = MODULE_WIDTH[layer]
            pitch = (width - 3.0) / radius
            count = int(math.ceil(2.0 * math.radians(16.0) / pitch)) + 1
            for i in range(count):
                phi = math.radians(centre_deg) + (i - 0.5 * (count - 1)) * pitch
                r_module = radius + (STAGGER if i % 2 else 0.0)
                for j in range(3):
                    self.add_physical(layer, phi, r_module, (j - 1) * MODULE_LENGTH, width)
            for _ in range(8):
                self.add_physical(layer, rng.uniform(-math.pi, math.pi), radius,
                                  rng.uniform(-1000.0, 1000.0), width)
            for _ in range(12):
                self.add_random(layer)
            self.add_fixed(layer, 0)
            self.add_fixed(layer, pack_entry(-(1 << 23), 5, -16384, 0, 0, 2048, 0, 0))
            self.add_fixed(layer, pack_entry(1 << 22, 0, 0, 16384, (1 << 17) - 1, 2048, 1, 0))
            self.add_fixed(layer, pack_entry(1 << 22, 0, 0, 16384, -(1 << 17), 2048, 3, 1))

    def take_id(self, layer):
        options = [b for b in self.blocks[layer] if self.free[b]]
        block = options[int(self.rng.integers(len(options)))]
        return (block << 8) | int(self.free[block].pop())

    def add_physical(self, layer, phi, radius, z, width):
        x = radius * math.cos(phi)
        y = radius * math.sin(phi)
        quad = int(round(math.atan2(y, x) / (0.5 * math.pi))) % 4
        turn = -quad * 0.5 * math.pi
        xr = x * math.cos(turn) - y * math.sin(turn)
        yr = x * math.sin(turn) + y * math.cos(turn)
        alpha = phi + 0.5 * math.pi + turn
        v_flip = int(self.rng.integers(2))
        bend_scale = -48.0 / (BEND_GAIN[layer] * 0.5 * CURV * radius)
        word = pack_entry(round(xr * 2048), round(yr * 2048), round(math.cos(alpha) * 16384),
                          round(math.sin(alpha) * 16384), round(z * 64), round(bend_scale * 2048),
                          quad, v_flip, int(self.rng.integers(2048)))
        module_id = self.take_id(layer)
        self.modules[module_id] = {"layer": layer, "word": word, "width": width, "physical": True,
                                   "phi": phi, "radius": radius, "z": z, "v_flip": v_flip}

    def add_random(self, layer):
        word = int.from_bytes(self.rng.bytes(16), "little")
        module_id = self.take_id(layer)
        self.modules[module_id] = {"layer": layer, "word": word, "width": 250.0, "physical": False}

    def add_fixed(self, layer, word):
        module_id = self.take_id(layer)
        self.modules[module_id] = {"layer": layer, "word": word, "width": 250.0, "physical": False}

    def layer_ids(self, layer):
        return sorted(m for m, d in self.modules.items() if d["layer"] == layer)


def random_hit(rng, geometry, layer):
    ids = geometry.layer_ids(layer)
    module_id = ids[int(rng.integers(len(ids)))]
    module = geometry.modules[module_id]
    if module["physical"] and rng.random() < 0.95:
        u = int(round(rng.uniform(-0.5, 0.5) * module["width"] * 256))
        v = int(round(rng.uniform(-0.5, 0.5) * MODULE_LENGTH * 256))
        bend = int(rng.integers(-40, 41))
    else:
        u = int(rng.integers(-32768, 32768))
        v = int(rng.integers(-32768, 32768))
        bend = int(rng.integers(-128, 128))
    return module_id, u, v, bend


class Writer:
    """Test program for the testbench, one operation per line."""

    def __init__(self):
        self.lines = []
        self.hits = 0
        self.checked = {"r": 0, "phi": 0, "wrap": 0, "edge": 0}

    def config(self, bank, cfg):
        self.lines.append(f"C {bank} {cfg['sector_phi']:05x} {cfg['ref_radius']:04x} "
                          f"{cfg['phi_row_scale']:04x} {cfg['col_step_scale']:04x} {cfg['bend_tol']:x}")

    def blocks(self):
        self.lines.append("B " + " ".join(str(b) for b in BLK_LAYER))

    def write(self, module_id, word):
        self.lines.append(f"W {module_id:03x} {word:032x}")

    def read(self, module_id, word):
        self.lines.append(f"R {module_id:03x} {word:032x}")

    def idle(self, cycles):
        self.lines.append(f"I {cycles}")

    def reset(self, cycles):
        self.lines.append(f"X {cycles}")

    def cycle(self, valid, bank, hbuf, eoe, lanes, expect):
        for layer in range(NUM_LAYERS):
            if valid >> layer & 1:
                module_id, u, v, bend, idx = lanes[layer]
                e = expect[layer]
                self.lines.append(f"L {layer} {module_id:03x} {u & 0xFFFF:04x} {v & 0xFFFF:04x} "
                                  f"{bend & 0xFF:02x} {idx:03x}")
                self.lines.append(f"E {layer} {e['r']:04x} {e['phi'] & 0xFFFFF:05x} {e['z'] & 0x3FFFF:05x} "
                                  f"{e['phit'] & 0x1FFFFF:06x} {e['step'] & 0x7FFF:04x} "
                                  f"{e['col_lo']:02x} {e['col_hi']:02x} {e['win_valid']}")
                self.hits += 1
        self.lines.append(f"H {valid:02x} {bank} {hbuf} {eoe}")


def accuracy(geometry, module_id, u, v, cfg, result, stats):
    """Compare r and phi with the exact position of the table's own constants."""
    module = geometry.modules[module_id]
    if not module["physical"] or abs(u) > 0.5 * module["width"] * 256:
        return
    e = unpack_entry(module["word"])
    x = e["xc"] / 2048.0 + u / 256.0 * e["cu"] / 16384.0
    y = e["yc"] / 2048.0 + u / 256.0 * e["su"] / 16384.0
    r_true = math.hypot(x, y) * 32.0
    phi_true = math.atan2(y, x) * (1 << 20) / (2.0 * math.pi) + e["quad"] * (1 << 18) - cfg["sector_phi"]
    phi_true = (phi_true + (1 << 19)) % (1 << 20) - (1 << 19)
    stats["r"] = max(stats["r"], abs(result["r"] - r_true))
    stats["phi"] = max(stats["phi"], abs(result["phi"] - phi_true))


def tally(stats, result):
    for name, hit in result["cases"].items():
        stats["cases"][name] = stats["cases"].get(name, 0) + int(hit)


def traffic(writer, rng, geometry, banks, events, stats):
    hbuf = 0
    for _ in range(events):
        bank = int(rng.integers(2))
        hits = int(rng.integers(20, 120))
        idx = 0
        density = rng.uniform(0.3, 1.0)
        while hits > 0:
            valid = 0
            lanes = []
            expect = {}
            for layer in range(NUM_LAYERS):
                if rng.random() < density and hits > 0:
                    module_id, u, v, bend = random_hit(rng, geometry, layer)
                    word = geometry.modules[module_id]["word"]
                    result = convert(word, u, v, bend, banks[bank])
                    accuracy(geometry, module_id, u, v, banks[bank], result, stats)
                    tally(stats, result)
                    quad = unpack_entry(geometry.modules[module_id]["word"])["quad"]
                    if geometry.modules[module_id]["physical"]:
                        stats["cases"][f"quadrant {quad}"] = stats["cases"].get(f"quadrant {quad}", 0) + 1
                    if wrap(result["phi"] + banks[bank]["sector_phi"], 20) * wrap(banks[bank]["sector_phi"], 20) < 0:
                        writer.checked["wrap"] += 1
                    if abs(abs(result["phi"]) - (1 << 20) // 36) < 512:
                        writer.checked["edge"] += 1
                    valid |= 1 << layer
                    lanes.append((module_id, u, v, bend, idx & 0x7FF))
                    expect[layer] = result
                    idx += 1
                    hits -= 1
                else:
                    lanes.append((0, 0, 0, 0, 0))
            writer.cycle(valid, bank, hbuf, 0, lanes, expect)
            if rng.random() < 0.1:
                writer.idle(int(rng.integers(1, 4)))
        writer.cycle(0, bank, hbuf, 1, [(0, 0, 0, 0, 0)] * NUM_LAYERS, {})
        hbuf ^= 1


def step_limits(writer, geometry, banks, stats):
    """Hits whose step would pass one row, at both signs and one LSB either side of the limit."""
    hbuf = 0
    lanes = []
    for layer in range(NUM_LAYERS):
        module_id = next(m for m in geometry.layer_ids(layer) if geometry.modules[m]["physical"])
        lanes.append((module_id, 0, 0, 0, layer))
    outer = convert(geometry.modules[lanes[-1][0]]["word"], 0, 0, 0, banks[0])["r"]
    print(f"step_limits: outer lane radius {outer / 32.0:.2f} mm")

    # Far settings first, then the outer lane placed one LSB either side of each limit
    settings = [(0, 18251), (0xFFFF, 18251), (0, 0xFFFF), (0xFFFF, 0xFFFF)]
    settings += [(outer - distance, 32768) for distance in (8190, 8191, -8190, -8192)]
    for number, (ref_radius, scale) in enumerate(settings):
        bank = number % 2
        writer.idle(LATENCY + 1)
        banks[bank].update(ref_radius=ref_radius, col_step_scale=scale)
        writer.config(bank, banks[bank])
        expect = {}
        for layer, (module_id, u, v, bend, _) in enumerate(lanes):
            expect[layer] = convert(geometry.modules[module_id]["word"], u, v, bend, banks[bank])
            tally(stats, expect[layer])
        writer.cycle((1 << NUM_LAYERS) - 1, bank, hbuf, 0, lanes, expect)
        writer.cycle(0, bank, hbuf, 1, [(0, 0, 0, 0, 0)] * NUM_LAYERS, {})
        hbuf ^= 1
        steps = " ".join(f"{expect[layer]['step']:6d}" for layer in range(NUM_LAYERS))
        print(f"step_limits: REF_RADIUS {ref_radius:5d} COL_STEP_SCALE {scale:5d} steps {steps}")


def main():
    if len(sys.argv) != 2:
        print("usage: gen_vectors.py <build dir>")
        sys.exit(2)
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    check_atan_table()
    rng = np.random.default_rng(SEED)

    # Sector centres close to pi from both sides, so phi wraps inside the sector
    banks = [default_cfg(178.0), default_cfg(-176.5)]
    banks[1].update(ref_radius=int(rng.integers(0, 65536)), phi_row_scale=int(rng.integers(0, 65536)),
                    col_step_scale=int(rng.integers(0, 65536)), bend_tol=7)
    geometry = Geometry(rng, 179.0)
    writer = Writer()
    stats = {"r": 0.0, "phi": 0.0, "cases": {}}
    print(f"gen_vectors: {len(geometry.modules)} table entries")

    # Load, read back, then traffic on both banks
    writer.blocks()
    for bank, cfg in enumerate(banks):
        writer.config(bank, cfg)
    ids = sorted(geometry.modules)
    for module_id in ids:
        writer.write(module_id, geometry.modules[module_id]["word"])
    for module_id in ids[::3]:
        writer.read(module_id, geometry.modules[module_id]["word"])
    traffic(writer, rng, geometry, banks, 12, stats)

    # Reset in mid-event, then a clean event
    traffic(writer, rng, geometry, banks, 1, stats)
    writer.lines.pop()
    writer.reset(3)
    traffic(writer, rng, geometry, banks, 2, stats)

    # Reset while idle and read the table in the first cycle after it
    writer.idle(LATENCY + 4)
    writer.reset(2)
    writer.read(ids[0], geometry.modules[ids[0]]["word"])

    # Entries of the block that no layer owns are still accessible
    for row in (0, 17, 255):
        word = int.from_bytes(rng.bytes(16), "little")
        writer.write((14 << 8) | row, word)
        writer.read((14 << 8) | row, word)

    # Rewrite some entries while idle, read each back at once, then more traffic
    for module_id in ids[::7]:
        module = geometry.modules[module_id]
        word = int.from_bytes(rng.bytes(16), "little") if not module["physical"] else module["word"] ^ (1 << 120)
        module["word"] = word
        writer.write(module_id, word)
        writer.read(module_id, word)
    traffic(writer, rng, geometry, banks, 8, stats)

    # Register settings that would take the step past one row
    step_limits(writer, geometry, banks, stats)
    writer.idle(LATENCY + 4)

    (out / "geom.vec").write_text("\n".join(writer.lines) + "\n")
    print(f"gen_vectors: {writer.hits} hits, {writer.checked['wrap']} across the pi wrap from their sector centre, "
          f"{writer.checked['edge']} within 0.2 degrees of a sector edge")
    print(f"gen_vectors: largest error against the exact position: r {stats['r']:.3f} LSB, "
          f"phi {stats['phi']:.3f} LSB")

    # Every saturation, clamp and quadrant case must occur at least once
    wanted = list(convert(0, 0, 0, 0, banks[0])["cases"]) + [f"quadrant {q}" for q in range(4)]
    for name in wanted:
        print(f"gen_vectors: {stats['cases'].get(name, 0):5d} hits with {name}")
    missing = [name for name in wanted if not stats["cases"].get(name)]
    if missing or writer.checked["wrap"] == 0 or writer.checked["edge"] == 0:
        print(f"gen_vectors: cases not covered: {missing}")
        sys.exit(1)


if __name__ == "__main__":
    main()
