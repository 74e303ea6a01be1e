# Float64 Kalman fit of one track

import math
from dataclasses import dataclass

import numpy as np

import otf_gen as gen

NUM_PARAMS = 4
COL_WIDTH = 1.0 / 48.0
QOPT_LOW = -1.0 / 3.0
ROW_WIDTH = math.radians(0.3125)
PHIT_LOW = -math.radians(10.0)


@dataclass
class FitResult:
    params: dict
    cov: np.ndarray
    chi2_rphi: float
    chi2_rz: float


class Model:
    """Measurement and scattering model of the filter, in mm, rad and c/GeV."""

    def __init__(self):
        self.hit_var_rphi = [s * s for s in gen.SIGMA_U]
        self.hit_var_z = [s * s for s in gen.SIGMA_V]
        self.seed_var = [(1.0 / 48.0) ** 2, math.radians(0.3125) ** 2, 1.5 ** 2, 150.0 ** 2]

    def ms_var(self, layer, qopt):
        """Scattering variance added to the phi and z measurements of a layer."""
        radius = gen.LAYER_RADII[layer]
        var_phi = 0.0
        var_z = 0.0
        for inner in range(layer):
            x0 = gen.MATERIAL_X0[inner]
            theta = 0.0136 * abs(qopt) * math.sqrt(x0) * (1.0 + 0.038 * math.log(x0))
            lever = radius - gen.LAYER_RADII[inner]
            var_phi += (theta * lever / radius) ** 2
            var_z += (theta * lever) ** 2
        return var_phi, var_z


MODEL = Model()


def seed_state(qopt_fit, phi0_fit):
    """Bin centre of the fitted point, as the seed of the fixed-point filter."""
    kappa = gen.CURV_PER_QOPT * qopt_fit
    phit = phi0_fit - math.asin(max(-1.0, min(1.0, 0.5 * kappa * gen.REF_RADIUS)))
    col = math.floor((qopt_fit - QOPT_LOW) / COL_WIDTH)
    row = math.floor((phit - PHIT_LOW) / ROW_WIDTH)
    qopt = QOPT_LOW + (col + 0.5) * COL_WIDTH
    phit_c = PHIT_LOW + (row + 0.5) * ROW_WIDTH
    phi0 = phit_c + math.asin(max(-1.0, min(1.0, 0.5 * gen.CURV_PER_QOPT * qopt * gen.REF_RADIUS)))
    return np.array([qopt, phi0, 0.0, 0.0])


def predict(par, radius):
    """Predicted phi and z at a radius, and their derivatives."""
    qopt, phi0, cot, z0 = par
    c = gen.CURV_PER_QOPT
    a = 0.5 * c * qopt * radius
    a = max(-0.99, min(0.99, a))
    root = math.sqrt(1.0 - a * a)
    phi = phi0 - math.asin(a)
    if abs(a) < 1e-9:
        path = radius
        dpath = 0.0
    else:
        path = math.asin(a) / a * radius
        dpath = radius * (1.0 / (a * root) - math.asin(a) / (a * a)) * 0.5 * c * radius
    z = z0 + cot * path
    h = np.zeros((2, NUM_PARAMS))
    h[0, 0] = -0.5 * c * radius / root
    h[0, 1] = 1.0
    h[1, 0] = cot * dpath
    h[1, 2] = path
    h[1, 3] = 1.0
    return phi, z, h


def update(par, cov, layer, radius, phi, z):
    pred_phi, pred_z, h = predict(par, radius)
    ms_phi, ms_z = MODEL.ms_var(layer, par[0])
    v = np.diag([MODEL.hit_var_rphi[layer] / radius ** 2 + ms_phi, MODEL.hit_var_z[layer] + ms_z])
    res = np.array([math.remainder(phi - pred_phi, 2.0 * math.pi), z - pred_z])
    s = h @ cov @ h.T + v
    s_inv = np.linalg.inv(s)
    gain = cov @ h.T @ s_inv
    par = par + gain @ res
    cov = (np.eye(NUM_PARAMS) - gain @ h) @ cov
    cov = 0.5 * (cov + cov.T)
    weighted = s_inv @ res
    return par, cov, res[0] * weighted[0], res[1] * weighted[1]


def fit_track(points, qopt_fit, phi0_fit, order=None):
    """Fit hits given as (layer, r, phi, z), phi relative to the sector centre."""
    par = seed_state(qopt_fit, phi0_fit)
    cov = np.diag(MODEL.seed_var)
    chi2_rphi = 0.0
    chi2_rz = 0.0
    points = sorted(points, key=lambda p: p[0]) if order is None else [points[k] for k in order]
    for layer, radius, phi, z in points:
        par, cov, d_rphi, d_rz = update(par, cov, layer, radius, phi, z)
        chi2_rphi += d_rphi
        chi2_rz += d_rz
    params = {"qopt": par[0], "phi0": par[1], "cot_theta": par[2], "z0": par[3]}
    return FitResult(params, cov, chi2_rphi, chi2_rz)
