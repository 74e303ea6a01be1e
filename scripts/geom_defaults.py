#!/usr/bin/env python3
"""Geometry register defaults and CORDIC constants from the physics defaults."""

import math
import sys
from pathlib import Path

FIELD_T = 3.8
C_LIGHT = 0.299792458
SECTOR_DEG = 20.0
REF_RADIUS_MM = 650.0
NUM_ROWS = 64
COLS_PER_QOPT = 48.0
LAYER_RADII_MM = (250.0, 350.0, 500.0, 680.0, 880.0, 1080.0)
BEND_GAIN = (330.0, 235.0, 165.0, 121.0, 94.0, 76.0)

ITERATIONS = 20
ANGLE_W = 24
R_LSB_MM = 2.0 ** -5


def cordic_constants():
    atan = [math.floor(math.atan(2.0 ** -i) * (1 << ANGLE_W) / (2.0 * math.pi) + 0.5)
            for i in range(ITERATIONS)]
    gain = 1.0
    for i in range(ITERATIONS):
        gain *= math.sqrt(1.0 + 2.0 ** (-2 * i))
    return atan, gain, round((1 << 16) / gain)


def registers():
    sector = math.radians(SECTOR_DEG)
    row = sector / NUM_ROWS
    phi_row_scale = round((1 << 10) * 2.0 * math.pi / sector)
    rows_per_col_per_lsb = (R_LSB_MM / 1000.0) * C_LIGHT * FIELD_T / 2.0 / COLS_PER_QOPT / row
    col_step_scale = round(rows_per_col_per_lsb * (1 << 28))
    return {
        "SECTOR_PHI": 0,
        "REF_RADIUS": round(REF_RADIUS_MM / R_LSB_MM),
        "PHI_ROW_SCALE": phi_row_scale,
        "COL_STEP_SCALE": col_step_scale,
        "BEND_TOL": 2,
    }


def bend_scale(layer, radius_mm):
    """Columns per bend unit of the generator's bend, in the entry's format (LSB 2^-11)."""
    factor = -COLS_PER_QOPT / (BEND_GAIN[layer] * 0.5 * C_LIGHT * 1e-3 * FIELD_T * radius_mm)
    return factor, round(factor * 2048)


def bend_check(tracks=3000, seed=5):
    """Fraction of generator hits whose track column falls outside the window, per tolerance."""
    sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "dv" / "model"))
    import numpy as np
    import otf_gen

    geometry = otf_gen.build_geometry(1)
    rng = np.random.default_rng(seed)
    total = [0] * len(LAYER_RADII_MM)
    misses = {tol: [0] * len(LAYER_RADII_MM) for tol in range(4)}
    for k in range(tracks):
        pt = rng.uniform(3.0, 100.0) if k % 2 else rng.uniform(3.0, 4.0)
        qopt = float(rng.choice((-1, 1))) / pt
        track = otf_gen.make_track(k, qopt, geometry.sector_phi + rng.uniform(-0.15, 0.15),
                                   math.sinh(rng.uniform(-1.0, 1.0)), rng.normal(0.0, 50.0))
        column = math.floor(COLS_PER_QOPT * qopt) + 16
        if not 0 <= column <= 31:
            continue
        for hit in otf_gen.propagate(geometry, track, rng):
            _, code = bend_scale(hit.layer, geometry.modules[hit.module_id].radius)
            centre = (hit.bend * code + (1 << 15)) >> 11
            total[hit.layer] += 1
            for tol, counts in misses.items():
                if not centre - tol <= column <= centre + tol:
                    counts[hit.layer] += 1
    print(f"geom_defaults: hits outside the bend window, {tracks} tracks from 3 to 100 GeV")
    for tol, counts in misses.items():
        rates = " ".join(f"{c / max(1, n):.4f}" for c, n in zip(counts, total))
        print(f"  BEND_TOL {tol}: {rates}")


def main():
    print("geom_defaults: CORDIC constants")
    atan, gain, gain_inv = cordic_constants()
    for i, value in enumerate(atan):
        print(f"  A[{i:2d}] = {value}")
    print(f"  K = {gain:.10f}, G = round(2^16 / K) = {gain_inv}")

    print("geom_defaults: register defaults")
    for name, value in registers().items():
        print(f"  {name:15s} {value:6d}  0x{value:04X}")

    print("geom_defaults: bend factor at each layer radius")
    for layer, radius in enumerate(LAYER_RADII_MM):
        factor, code = bend_scale(layer, radius)
        print(f"  layer {layer}  r {radius:6.0f} mm  F {factor:+.4f} columns per unit  code {code & 0xFFFF:04X}")

    if "--bend-check" in sys.argv[1:]:
        bend_check()


if __name__ == "__main__":
    main()
