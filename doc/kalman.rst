Kalman worker
=============

The Kalman worker (``otf_kfupd``) performs one extended Kalman filter update per cycle with a fixed latency.
Six instances serve the six lanes of the scheduler. A request carries a parent state, one hit and the layer
and configuration bank of that hit. The result is the child state, with its chi-square increments split into
an r-phi and an r-z part. Two small companions use the same formats: ``otf_kf_seed`` builds the seed state of
a candidate from its Hough bin, and ``otf_kf_export`` converts a final state to the fields of the track word.

The state describes the helix at the reference radius rT (REF_RADIUS, 650 mm by default) by q/pT, phiT (the
azimuth at rT), cot(theta), zT (z at rT) and the transverse impact parameter d0. The default build
(``FIT_D0`` = 1) fits all five. With ``FIT_D0`` = 0 the fit has four parameters, every d0 element of the state
is zero on every output, and the d0 field of the track word reads zero. The measurement of a hit is its
(phi, z) at the hit's radius r.

Every step is integer arithmetic on two's complement numbers, and you can write a bit-exact model from this
page alone. The reciprocal ROM and the polar-angle factors are given as formulas, from which
``scripts/gen_kf_tables.py`` writes both.

Ports and latency
-----------------

.. csv-table:: otf_kfupd, parameter FIT_D0 (0)
   :header: "Port", "Type", "Use"
   :widths: 20, 25, 55

   "``clk``, ``rst_n``", input, Clock and synchronous active-low reset
   ``cfg``, ``otf_cfg_if.unit``, "Banks, read for REF_RADIUS, HIT_VAR_* and MS_*"
   ``kf``, ``otf_kf_if.worker``, "Requests in, results out"

.. csv-table:: otf_kf_seed, parameters NUM_COLS, NUM_ROWS, FIT_D0
   :header: "Port", "Type", "Use"
   :widths: 20, 25, 55

   "``clk``, ``rst_n``", input, Clock and reset
   "``in_valid``, ``col``, ``row``", input, Bin of the candidate
   ``seed_cov``, input, SEED_COV[0..4] of the candidate's bank
   "``out_valid``, ``state``", output, "Seed state, ``KfSeedLatency`` (2) cycles after ``in_valid``"

.. csv-table:: otf_kf_export, parameters NUM_COLS, NUM_ROWS, FIT_D0
   :header: "Port", "Type", "Use"
   :widths: 20, 25, 55

   "``clk``, ``rst_n``", input, Clock and reset
   "``in_valid``, ``state``, ``ref_radius``", input, Final state and REF_RADIUS of its bank
   ``out_valid``, output, "``KfExportLatency`` (23) cycles after ``in_valid``"
   "``qopt``, ``phi0``, ``cot_theta``, ``z0``, ``d0``, ``chi2_rphi``, ``chi2_rz``, ``sat``", output, Track word fields
   "``col``, ``row``, ``on_grid``, ``phit``", output, Fitted bin and phiT

A request with ``req_valid`` in cycle t gives its result with ``res_valid`` in cycle t + ``KfLatency``
(46, in ``otf_kf_pkg``), one result per request and in request order. The tag travels unchanged. There is no
backpressure. A reset drops every update in flight, and no ``res_valid`` follows a request made before the
reset ended. The bank registers are read in the first two cycles of an update, so a bank may change while
updates that use the other bank are in flight.

Pipeline
--------

.. csv-table::
   :header: "Step", "Cycles", "Result"
   :widths: 30, 20, 50

   Request capture, 1, "State, hit, layer, bank, REF_RADIUS"
   Measurement variance, 2 to 10, "V0, V1 in cycle 10"
   Prediction and Jacobian, 2 to 16, "H0, L, W and H1 in cycle 16"
   Residuals, 17 to 20, "``rp``, ``rz`` in cycle 20"
   U and S, 17 to 21, S in cycle 21
   Inverse, 22 to 33, "``s00``, ``s01``, ``s11``, h0, h1, n"
   Gain, 34 to 41, "Narrow inverse and narrow U in cycle 35, ``kap``, ``f``, ``kw``, ``fw``"
   Prior regime, 2 to 46, r-z block and minor of the child
   Chi-square, 32 to 42, Increments and new chi-squares
   State and covariance update, 42 to 46, Result in cycle 46

Every multiply takes two stages. The first registers the partial products of nine-bit slices of the second
operand, and the second adds them with the addend of the step. One operand is at most 27 bits wide and the
other at most 18, and the multipliers ``otf_kf_mul`` and ``otf_kf_mul2`` stop elaboration with an error when
an instance is wider. A rounding shift or clamp is done at the start of the stage that follows its product,
and a bit search that feeds a wide shift takes a stage of its own. The parent state and U wait for 40 and 14
cycles in two-port RAMs used as circular buffers (``otf_hold``). The prior regime runs beside the main path
with a fourth copy of the reciprocal ROM.

Arithmetic conventions
----------------------

The following operations are used throughout. All other operations (``+``, ``-``, ``*``) are exact on
unbounded integers.

.. csv-table::
   :header: "Operation", "Definition"
   :widths: 22, 78

   "``x >> n``", "Arithmetic shift right by *n* >= 0, rounding toward minus infinity (floor of x / 2^n)"
   "``x << n``", "Multiplication by 2^n"
   "``rshr(x, n)``", "Round half up, for *n* >= 1: ``(x + 2^(n-1)) >> n``"
   "``shf(x, n)``", "``x >> n`` when *n* >= 0, otherwise ``x << -n``"
   "``place(x, n)``", "``rshr(x, n)`` when *n* >= 1, ``x`` when *n* = 0, ``x << -n`` when *n* < 0"
   "``sat(x, w)``", "Clamp to [-2^(w-1), 2^(w-1) - 1]. Where the text says *flag*, a clamp sets the saturation flag"
   "``ssat(x, w)``", "Clamp to the symmetric range [-(2^(w-1) - 1), 2^(w-1) - 1], so that squares stay below 2^(2w-2)"
   "``bitlen(x)``", "Number of bits of x without its sign: the bit length of x for x >= 0 and of -x - 1 for x < 0 (``bitlen(0)`` = 0, ``bitlen(-1)`` = 0, ``bitlen(5)`` = 3)"
   "``mant(x)``", "The narrow mantissa m and its exponent g, so that x is about m 2^g. With g = max(0, bitlen(x) - 17), m = x when g = 0 and m = min(2^17 - 1, rshr(x, g)) otherwise, so m fits s18"
   "``norm(x, w)``", "A truncated mantissa m and its exponent g. With g = max(0, bitlen(x) - (w - 1)), m = x >> g"
   "``up(x, n)``, ``in(x, n)``", "x / 2^n rounded toward plus infinity, and toward zero, for n >= 1. Both are x for n = 0 and x 2^-n for n < 0"

The physics constants are k = 0.5 x 0.299792458e-3 x 3.8 = 5.696056702e-4 per mm per c/GeV (the half
curvature is k x q/pT) and one binary-angle unit (BA) = 2 pi / 2^20 rad. The integer constants are:

.. csv-table::
   :header: "Name", "Value", "Meaning"
   :widths: 20, 20, 60

   ``KR``, 76451, "round(k x 2^27), k times r with r in its own LSB"
   ``KBA``, 97341, "round(k x 2^20 / (2 pi) x 2^10), phi bending per mm per c/GeV in BA, LSB 2^-10"
   "``G1``, ``G2``", "21845, 9830", "round(2^17 / 6), round(2^17 x 3 / 40)"
   "``D1``, ``D2``", "65536, 49152", "2^17 / 2, 2^17 x 3 / 8"
   "``E1``, ``E2``", "43691, 39322", "round(2^17 / 3), round(2^17 x 3 / 10)"
   ``PIC``, 102944, "round(pi x 2^15), BA to radians in the export"
   ``KI``, 83443, "round(2^20 / (2 pi) / 2), one radian in BA, halved"

Formats
-------

Each parameter has a fixed binary point, chosen from the range of a float64 fit of generator tracks plus two
bits of headroom. The LSB of covariance element (i, j) is 2^(c_i + c_j).

.. csv-table::
   :header: "Index", "Parameter", "Width", "Parameter LSB", "c_i", "Range of the parameter"
   :widths: 8, 16, 14, 18, 18, 26

   0, q/pT, s27, 2^-25 c/GeV, -18, +-2 c/GeV
   1, phiT, s27, 2^-9 BA, -3, +-2^17 BA (+-pi/4)
   2, cot(theta), s27, 2^-23, -13, +-8
   3, zT, s27, 2^-14 mm, -5, +-4096 mm
   4, d0, s27, 2^-18 mm, -14, +-256 mm

The covariance elements are s27, so the diagonal ranges are 2^-10 (c/GeV)^2, 2^20 BA^2, 1, 2^16 mm^2 and
2^-2 mm^2. A Kalman update never increases a variance, so these ranges hold when the seed diagonal is at most
a quarter of them, which is the case for the defaults of SEED_COV. The chi-squares ``chi2_rphi`` and
``chi2_rz`` are u16 with LSB 2^-6, so they saturate at 1023.98.

During the first two r-z updates of a candidate the state also carries the r-z minor
D = P(2, 2) P(3, 3) - P(2, 3)^2 (see "Prior regime"). It is a float with an unsigned 18-bit mantissa
``minor_mant`` and a 6-bit exponent ``minor_exp``, worth ``minor_mant`` 2^``minor_exp`` in units of 2^-36,
the product of the LSBs of P(2, 2) and P(3, 3). A nonzero exponent comes with a mantissa of 2^17 or more. The
field is zero outside the prior regime, and a zero mantissa means that no minor is carried.

The intermediate quantities have the formats below. The measurement units carry the exponents c_m0 = c_1 = -3
(phi) and c_m1 = c_3 = -5 (z). The z column of U and the z row of S take fz = 6 more fraction bits in an
update whose z column is small, and fz = 0 otherwise (see "Innovation covariance").

.. csv-table::
   :header: "Quantity", "Width", "LSB"
   :widths: 22, 14, 64

   hit ``r``, u16, 2^-5 mm
   hit ``phi``, s20, "1 BA, relative to the sector centre"
   hit ``z``, s18, 2^-6 mm
   rT (REF_RADIUS), u16, 2^-5 mm
   residual ``rp`` (phi), s27, 2^-9 BA
   residual ``rz`` (z), s27, 2^-14 mm
   ``H0`` = d phi / d q/pT, s18, 2 BA per c/GeV
   ``L`` = d z / d cot(theta), s18, 2^-6 mm
   ``W`` = d phi / d d0, s18, 2^-6 BA per mm
   "``A``, ``At`` (one radian over r, rT)", s18, 2^-6 BA per mm
   ``H1`` = d z / d q/pT, s18, 2^-7 mm per c/GeV
   "``U[i][0]``, ``U[i][1]`` (P H')", s27, "2^(c_i - 1), 2^(c_i - 3 - fz)"
   "``S00``, ``S01``, ``S11``", s34, "2^-6 BA^2, 2^(-8 - fz) BA mm, 2^(-10 - 2 fz) mm^2"
   "``V0``, ``V1``", u20, "2^-1 BA^2, 2^-10 mm^2"

Registers
---------

The Kalman registers belong to the banked configuration, and each update uses the bank named in its request.

.. csv-table::
   :header: "Register", "Bits", "Meaning"
   :widths: 22, 10, 68

   SEED_COV[p], u27, "Seed variance of parameter *p*, in the covariance format of element (p, p)"
   HIT_VAR_RPHI[l], u16, "Variance of the hit phi on layer *l*, LSB 2^-1 BA^2"
   HIT_VAR_Z[l], u16, "Variance of the hit z on layer *l*, LSB 2^-10 mm^2"
   MS_RPHI[l][b], u16, "Multiple-scattering variance of the hit phi on layer *l* in \|q/pT\| bucket *b* at eta = 0, LSB 2^-1 BA^2"
   MS_Z[l][b], u16, "Multiple-scattering variance of the hit z at eta = 0, LSB 2^-10 mm^2"

Defaults
~~~~~~~~

Every SEED_COV[p] defaults to 2^24 (0x1000000). That is a seed sigma of 2^-6 c/GeV for q/pT (about
three quarters of a Hough column), 512 BA for phiT (0.56 row), 0.5 for cot(theta), 128 mm for zT and 0.25 mm
for d0.

The hit variances follow from the generator's resolution (25 um in r-phi on layers 0 to 2 and 30 um on layers
3 to 5, 0.4 mm and 1.2 mm in z) at the nominal radii 250, 350, 500, 680, 880 and 1,080 mm.

.. list-table::
   :header-rows: 1
   :widths: 22 13 13 13 13 13 13

   * - Register
     - l = 0
     - 1
     - 2
     - 3
     - 4
     - 5
   * - HIT_VAR_RPHI[l]
     - 557
     - 284
     - 139
     - 108
     - 65
     - 43
   * - HIT_VAR_Z[l]
     - 164
     - 164
     - 164
     - 1475
     - 1475
     - 1475

The multiple-scattering tables hold the variance that the material of the inner layers adds to a hit on
layer *l*, for a track at eta = 0 with \|q/pT\| at the centre of bucket *b*, q = (b + 0.5) / 32 c/GeV:

   theta_i = 0.0136 x q x sqrt(x_i) x (1 + 0.038 ln x_i), with x_i = 0.015 for layers 0 to 2 and 0.020 for
   layers 3 to 5

   var_rphi(l) = sum over i < l of (theta_i (R_l - R_i))^2 / R_l^2 (rad^2), stored as
   min(65535, round(2 var_rphi / BA^2))

   var_z(l) = sum over i < l of (theta_i (R_l - R_i))^2 (mm^2), stored as min(65535, round(1024 var_z))

Layer 0 has no material inside it, so its tables are zero.

.. list-table:: MS_RPHI[l][b], b = 0 to 15
   :header-rows: 1
   :widths: 6 94

   * - l
     - Values
   * - 0
     - 0 0 0 0 0 0 0 0 0 0 0 0 0 0 0 0
   * - 1
     - 2 20 54 107 176 263 368 489 629 785 959 1151 1360 1586 1829 2091
   * - 2
     - 9 82 227 444 734 1096 1531 2039 2618 3271 3996 4793 5663 6605 7620 8707
   * - 3
     - 19 169 470 921 1523 2275 3177 4230 5433 6786 8290 9945 11749 13704 15810 18066
   * - 4
     - 30 272 754 1479 2444 3651 5100 6790 8721 10894 13308 15963 18860 21998 25378 28999
   * - 5
     - 42 377 1046 2051 3390 5064 7073 9416 12095 15108 18456 22139 26157 30509 35197 40219

.. list-table:: MS_Z[l][b], b = 0 to 15
   :header-rows: 1
   :widths: 6 94

   * - l
     - Values
   * - 0
     - 0 0 0 0 0 0 0 0 0 0 0 0 0 0 0 0
   * - 1
     - 0 0 0 0 0 1 1 1 1 2 2 3 3 4 4 5
   * - 2
     - 0 0 1 2 3 5 7 9 12 15 18 22 26 30 35 40
   * - 3
     - 0 1 4 8 13 19 27 36 46 58 70 85 100 116 134 154
   * - 4
     - 0 4 11 21 35 52 73 97 124 155 189 227 268 313 361 413
   * - 5
     - 1 8 22 44 73 109 152 202 259 324 396 475 561 654 755 862

One update
----------

In this section ``p[i]`` is the parent parameter *i*, ``P(i, j)`` the parent covariance element (i, j) read
from the packed upper triangle for i <= j and by symmetry otherwise, and ``r``, ``phi``, ``z`` the hit.
``rt`` is REF_RADIUS, ``l`` the request's layer (values 6 and 7 select layer 5) and ``NP`` the number of
fitted parameters (5 with ``FIT_D0`` = 1, 4 with ``FIT_D0`` = 0). With NP = 4 the worker reads ``p[4]`` and
every ``P(i, 4)`` as zero, whatever the request holds. Every flagged clamp sets the child's ``sat``, which is
also set when the parent's is.

The parent is in the *prior regime* when every covariance between an r-phi parameter (q/pT, phiT, d0) and an
r-z parameter (cot(theta), zT) is zero and either its minor mantissa is nonzero or ``P(2, 3)`` is zero. A seed
is in the regime, and so is the child of its first update, which carries its minor. The child of the second
update carries none, and its ``P(2, 3)`` is nonzero unless the two hits happen to make it exactly zero. In the
regime the r-z block is taken from the identities of "Prior regime", and every other element and every
parameter from the normal update.

Measurement variance
~~~~~~~~~~~~~~~~~~~~

The q/pT bucket is taken from the parent's \|q/pT\| with buckets of 1/32 c/GeV, and the polar-angle bucket
from the parent's \|cot(theta)\| with buckets of 1/8. The table entry holds the variance at the centre of its
bucket, and the worker scales it by the square of the ratio of \|q/pT\| to that centre, because the
scattering angle is proportional to q/pT.

   b = min(15, \|p[0]\| >> 20), bc = min(15, \|p[2]\| >> 20)

   qs = min(2^17 - 1, \|p[0]\| >> 9), ``qr = rshr(qs * QI[b], 12)``, with QI[b] = floor((2^17 + 2b + 1) / (4b + 2)),
   the value round(2^15 / (b + 0.5))

   ``qq = rshr(qr * qr, 18)``, the squared ratio with LSB 2^-10

   ``fr = rshr(qq * FR[bc], 10)``, ``fz = rshr(qq * FZ[bc], 10)``, both with LSB 2^-8

   V0 = min(2^20 - 1, HIT_VAR_RPHI[l] + rshr(MS_RPHI[l][b] * fr, 8))

   V1 = min(2^20 - 1, HIT_VAR_Z[l] + rshr(MS_Z[l][b] * fz, 8))

The two clamps do not set the flag. FR and FZ are u12 factors with LSB 2^-8 that scale the tables from eta = 0
to the polar angle. The material crossed and the momentum grow as 1/sin(theta), so the azimuthal kick grows as
1/sin(theta) in variance and the z displacement as 1/sin(theta)^3, each times the change of the logarithmic
term. With c = (bc + 0.5) / 8, s = 1 / sqrt(1 + c^2) and
lg = (1 + 0.038 ln(0.015 / s)) / (1 + 0.038 ln 0.015):

   FR[bc] = round(256 lg^2 / s), FZ[bc] = round(256 lg^2 / s^3)

.. csv-table:: Polar-angle factors, bc = 0 to 15
   :header: "Table", "Values"
   :widths: 8, 92

   FR, 257 261 269 282 297 316 337 361 386 413 442 471 502 533 565 598
   FZ, 258 270 296 336 391 466 560 678 823 996 1203 1445 1727 2052 2423 2844

Prediction and Jacobian
~~~~~~~~~~~~~~~~~~~~~~~

The predicted phi and z use the helix to fifth order in x = k r q/pT, through the series
asin(x) = x (1 + x^2/6 + 3 x^4/40) and its derivative 1 + x^2/2 + 3 x^4/8, whose model error is below 1 um at
1,080 mm for 3 GeV. With L the arc length difference between r and rT and D its derivative with respect to
k q/pT, the prediction is phi = phiT - k L q/pT + W d0 and z = zT + L cot(theta). The Jacobian has
d phi / d q/pT = -k D, d phi / d phiT = 1, d phi / d d0 = W, d z / d q/pT = cot(theta) dL / d q/pT (H1),
d z / d cot(theta) = L and d z / d zT = 1. The dependences of W on q/pT and of z on d0 are left out.

The d0 term is first order in d0 and carries the same series. A circle with impact parameter d0 reaches
radius r at the azimuth phi0 - asin(x) + (d0 / r) (1 - 3 x^2/2 - 5 x^4/8), so
W = (1 - 3 x^2/2 - 5 x^4/8) / r - (1 - 3 xt^2/2 - 5 xt^4/8) / rT, in BA per mm. A positive d0 places the
point of closest approach to the left of the track direction phi0.

1. ``qh = p[0] >> 9``, ``dr = r - rt``
2. ``kr = rshr(r * KR, 16)``, ``krt = rshr(rt * KR, 16)``
3. ``x = ssat(rshr(kr * qh, 15), 18)``, ``xt = ssat(rshr(krt * qh, 15), 18)`` (flag)
4. ``x2 = rshr(x * x, 17)``, ``x4 = rshr(x2 * x2, 17)``, and ``xt2``, ``xt4`` from ``xt`` in the same way
5. ``g = rshr(x2 * G1 + x4 * G2, 17)``, ``gp = rshr(x2 * D1 + x4 * D2, 17)``, and ``gt``, ``gpt`` from
   ``xt2``, ``xt4``

6. ``eg = r * g - rt * gt``, ``ed = r * gp - rt * gpt``
7. ``corr = sat(rshr(eg, 12), 18)`` (flag), LSB 2^-10 mm

   ``L = sat(rshr(dr * 2^17 + eg, 16), 18)`` (flag)

   ``D = sat(rshr(dr * 2^17 + ed, 16), 18)`` (flag), LSB 2^-6 mm

8. ``H0 = sat(rshr(-(D * KBA), 17), 18)`` (flag)
9. ``M = sat(rshr((p[0] * dr) * 2^5 + p[0] * corr, 21), 27)`` (flag), q/pT times L with LSB 2^-14 mm c/GeV
10. ``rp = sat(phi * 2^9 - p[1] + rshr(M * KBA, 15) - rshr(p[4] * W, 15), 27)`` (flag)
11. ``rz = sat(z * 2^8 - p[3] - rshr(p[2] * L, 15), 27)`` (flag)

The lever W of step 10 comes from the reciprocal of each radius, taken from the reciprocal ROM without a
Newton step. For a radius v (r or rt), with ``nv = bitlen(v)``:

12. ``mv = v * 2^(26 - nv)``, so that 2^25 <= ``mv`` < 2^26, and ``yv`` is the interpolated seed of ``mv``
    (step 6 of "Inverse")
13. ``A = sat(rshr(yv * KI, 3 + nv), 18)`` (flag when NP = 5), the value for v = r, and ``At`` for v = rt.
    A radius of zero gives 0 without a flag.
14. ``m = rshr(12 x2 + 5 x4, 3)``, ``mt = rshr(12 xt2 + 5 xt4, 3)``
15. ``W = sat(rshr(A * (2^17 - m) - At * (2^17 - mt), 17), 18)`` (flag when NP = 5)

``A`` is one radian in BA over the radius, 2^20 / (2 pi v) per mm. Radii below 81.5 mm saturate it.

The z Jacobian in q/pT uses dL / d q/pT = k r^2 g'(x) - k rT^2 g'(xt), with g'(x) = x/3 + 3 x^3/10 the
derivative of the series term of L:

16. ``rk = rshr(r * kr, 16)``, ``rtk = rshr(rt * krt, 16)``, k times the squared radius with LSB 2^-5 mm
17. ``gd = rshr(x * (E1 + rshr(x2 * E2, 17)), 17)``, and ``gdt`` from ``xt``, ``xt2`` in the same way
18. ``LQ = sat(rshr(rk * gd - rtk * gdt, 16), 18)`` (flag), dL / d q/pT with LSB 2^-6 mm per c/GeV
19. ``H1 = sat(rshr(p[2] * LQ, 22), 18)`` (flag), LSB 2^-7 mm per c/GeV

Innovation covariance
~~~~~~~~~~~~~~~~~~~~~

For every parameter i < NP the two columns of U = P H' are formed from exact sums:

   ``A_i = 8 H0 * P(i, 0) + P(i, 1) * 2^17 + W * P(i, 4)``

   ``Z_i = 64 L * P(i, 2) + H1 * P(i, 0) + P(i, 3) * 2^20``

   ``U[i][0] = sat(rshr(A_i, 19), 27)`` (flag)

The z column is finer when it is small. With fz = 6 when ``bitlen(Z_i + 2^21)`` <= 36 for every i, and
fz = 0 otherwise:

   ``U[i][1] = Z_i >> 16`` when fz = 6, and ``U[i][1] = sat(rshr(Z_i, 22), 27)`` (flag) when fz = 0

The finer column is truncated, and its bound of 2^20 needs no clamp. Then

   ``S00 = rshr(8 H0 * U[0][0] + U[1][0] * 2^17 + W * U[4][0] + V0 * 2^20, 15)``

   ``S01 = rshr(8 H0 * U[0][1] + U[1][1] * 2^17 + W * U[4][1], 15)``

   ``S11 = rshr(64 L * U[2][1] + H1 * U[0][1] + U[3][1] * 2^20 + V1 * 2^(18 + fz), 18 - fz)``

With NP = 4 the terms in W are zero, because ``P(i, 4)`` reads as zero and ``U[4]`` does not exist. If
``S00`` < 1 it becomes 1 (flag), and the same holds for ``S11``. With fz = 6 S11 stays below 2^33, so both
cases fit the same inverse.

An update has a *wide ratio* when

   ``S00`` >= ``V0`` * 2^20 (a ratio of 2^15 between the two variances), or

   ``S11`` >= ``V1`` * 2^(15 + 2 fz) outside the prior regime.

A wide ratio reduces the inverse (see "Inverse") and directs every element of the covariance update (see
"Covariance update"). It sets no flag. HIT_VAR_RPHI of 5 on the layer of a first hit gives a ratio of about
2^18, and the largest SEED_COV more.

Inverse
~~~~~~~

S is scaled to a matrix with diagonal elements of 25 or 26 bits, inverted through its determinant and a
reciprocal of that determinant, and the scale is carried in the exponents h0, h1 and n.

1. ``h0 = (bitlen(S00) - 25) >> 1``, ``h1 = (bitlen(S11) - 25) >> 1`` (both between -12 and 4)
2. ``a = shf(S00, 2 h0)``, ``b = shf(S11, 2 h1)``, ``c = sat(shf(S01, h0 + h1), 27)`` (flag)
3. ``bn = ssat(up(b, 9), 18)``, ``cn = ssat(in(c, 9), 18)``, and ``det = a * bn - c * cn``. If ``det`` < 1 it
   becomes 1 (flag)
4. ``n = bitlen(det) + 9``, ``md = shf(det, n - 35)``, so that 2^25 <= ``md`` < 2^26
5. ``idx = (md >> 18) & 127``, ``fr = (md >> 7) & 2047``, and ``Y``, ``DY`` are entry ``idx`` of the
   reciprocal ROM
6. ``y = Y - rshr(DY * fr, 11)``, the interpolated seed, about 2^41 / ``md``
7. ``em = rshr(2^41 - md * y, 9)``, the scaled error of the seed (between -2^17 and 2^17)
8. ``ya = rshr(a * y, 16)``, ``yb = rshr(b * y, 16)``, ``yc = sat(rshr(-(c * y), 16), 27)`` (flag)
9. ``s00 = sat(rshr(yb * em + yb * rd, 32), 27)``, ``s11 = sat(rshr(ya * em + ya * rd, 32), 27)`` and
   ``s01 = sat(rshr(yc * em + yc * rd, 32), 27)`` (flag), and s10 = s01, with rd = 2^32 - 2^17 on a wide
   ratio and rd = 2^32 otherwise

Steps 7 to 9 are one Newton step, applied to the adjugate so that it adds only one multiply to the chain. The
seed is within 2^-15 of 2^41 / ``md``, and the determinant is exact to about 2^-16 and never below
``a b - c c``, so the error of the inverse is a common factor that never enlarges it. On a wide ratio rd takes
away another 2^-15, which covers the rounding of the 18-bit mantissas of the gain. s00 approximates
``b`` 2^(n - 1) / (``a b - c c``) and s11 approximates ``a`` 2^(n - 1) / (``a b - c c``), the reciprocal of
S11 - S01^2 / S00 in the scale of ``b``.

The exponent h1 is that of the scaled S11. The residual, the chi-square and the identities of the prior
regime work in the coarse z unit and use h1r = h1 - fz instead. The gain uses the inverse rounded to narrow
mantissas with their own exponents, while the chi-square uses the 27-bit values:

10. ``(q00, g00) = mant(s00)``, ``(q01, g01) = mant(s01)``, ``(q11, g11) = mant(s11)``, and
    (q10, g10) = (q01, g01)

The reciprocal ROM has 128 entries, each the value at the start of its interval and the drop across it. With
Q = 2^25 + 2^18 idx + 2^6 and Q' = Q + 2^18:

   Y = floor((2^42 + Q) / (2 Q)), the value round(2^41 / Q)

   DY = Y - floor((2^42 + Q') / (2 Q'))

Entry 0 is Y = 65536, DY = 508, and entry 127 is Y = 32896, DY = 128. Over every ``md`` the seed error
2^41 - ``md`` ``y`` lies between -66,793,096 and 66,716,672.

Gain
~~~~

The gain is formed from 18-bit mantissas of U, ``(m[i][k], gu[i][k]) = mant(U[i][k])``, so that the
covariance update below is the symmetric product of the same narrow factors on both sides. For every
i < NP and k in {0, 1}:

   ``T[i][k] = (m[i][0] * q0k) * 2^(4 - h0 + g0k + gu[i][0]) + (m[i][1] * q1k) * 2^(4 - h1 + g1k + gu[i][1])``

   ``(kap[i][k], f[i][k]) = mant(T[i][k])``, and ``(kw[i][k], fw[i][k])`` the 27-bit mantissa of T[i][k]
   and its exponent, with fw = max(0, bitlen(T) - 26), kw = T when fw = 0 and
   kw = min(2^26 - 1, rshr(T, fw)) otherwise

``kap`` is the 18-bit gain mantissa of the state update, ``kw`` the 27-bit one of the covariance update, and
``f`` and ``fw`` their exponents. Every shift of T is to the left, so T is exact.

State update
~~~~~~~~~~~~

With the residuals ``rp`` and ``rz`` as res[0] and res[1], hr_0 = h0, hr_1 = h1r and the constants A[i][k]
below, each parameter i < NP becomes

   ``t_k = sat(place(kap[i][k] * res[k], A[i][k] + n + hr_k - f[i][k]), 40)`` (flag)

   ``p'[i] = sat(p[i] + t_0 + t_1, 27)`` (flag)

.. csv-table::
   :header: "i", "A[i][0]", "A[i][1]"
   :widths: 40, 30, 30

   0 (q/pT), 0, 3
   1 (phiT), 1, 4
   2 (cot(theta)), -3, 0
   3 (zT), -2, 1
   4 (d0), 3, 6

Covariance update
~~~~~~~~~~~~~~~~~

The covariance uses the form P' = P - M Q M' on the upper triangle, where M holds the mantissas m of U and Q
the narrow inverse. The product of ``kw[i][k]`` with ``m[j][k]`` gives element (i, j) of M Q M' to 2^-26 of
its size, so the subtracted matrix is symmetric and of the rank of the measurement. For every i <= j < NP the
two terms have the exponents ``s_k = n + h_k - fw[i][k] - gu[j][k] - 1``. An element is *directed* when
``P(i, i)`` < 2^8 or ``P(j, j)`` < 2^8 (signed comparisons of the parent's words), when it is ``P'(2, 2)`` or
``P'(3, 3)``, or when the update has a wide ratio, and *nearest* otherwise.

A nearest element rounds each term half up:

   ``u_k = sat(place(kw[i][k] * m[j][k], s_k), 40)`` (flag)

   ``P'(i, j) = sat(P(i, j) - u_0 - u_1, 27)`` (flag)

A directed element rounds each term toward minus infinity and notes whether the shift dropped a nonzero bit:

   ``u_k = sat(shf(kw[i][k] * m[j][k], s_k), 40)`` (flag)

   ``d_k`` = 1 when s_k >= 1 and ``kw[i][k] * m[j][k]`` is not a multiple of 2^s_k, and 0 otherwise

   ``t = P(i, j) - u_0 - u_1``

   on the diagonal ``P'(i, i) = sat(t, 27)`` (flag)

   elsewhere ``P'(i, j) = sat(t, 27)`` when t <= 0 and ``sat(max(0, t - d_0 - d_1), 27)`` when t > 0 (flag)

On the diagonal a result below 1 becomes 1 (flag), so every variance stays positive.

Directed rounding never lowers a 2 x 2 minor, while rounding half up can lower it by up to about
(P'(i, i) + P'(j, j) + 2 \|P'(i, j)\|) / 2. Elements with larger variances still round half up, because the
bias of directed rounding, about half an LSB per update, costs accuracy where a pair is strongly correlated.

In the prior regime ``P'(2, 2)``, ``P'(2, 3)`` and ``P'(3, 3)`` come from the identities of "Prior regime"
instead, and the clamps of their terms and sums above do not set the flag. The covariances between the r-phi
and the r-z parameters come from the normal update.

Prior regime
~~~~~~~~~~~~

After the first r-z hit the minor D of the r-z block is 2^-15 to 2^-18 of P(2, 2) P(3, 3). Every form that
starts from the stored words would need products of two 27-bit words to resolve it, so the minor is carried in
the state instead. Because the parent has no cross covariances, the z row acts on the r-z block as a scalar
measurement once it is conditioned on the phi row. With L the lever of the z row, the exact update of the
block is

   V = V1 + H1^2 (P(0, 0) - U[0][0]^2 / S00), S = L^2 P(2, 2) + 2 L P(2, 3) + P(3, 3) + V = S11 - S01^2 / S00

   P'(2, 2) = (D + P(2, 2) V) / S, P'(2, 3) = (P(2, 3) V - L D) / S, P'(3, 3) = (L^2 D + P(3, 3) V) / S,
   D' = D V / S

The reciprocal of S is the s11 of "Inverse". No bits cancel, and the minor of the new words is nonnegative
whenever D and the parent's minor are. The parameters use the normal state update.

The minor of the parent is taken from its field, or from its words when the mantissa is zero:

1. With a nonzero mantissa, ``(dm, de)`` is the field, and an exponent above 36 becomes 36 (flag)
2. Otherwise ``(p33, g33) = mant(P(3, 3))``, ``(p23, g23) = mant(P(2, 3))``,
   ``w = max(0, (P(2, 2) * p33) * 2^g33 - (P(2, 3) * p23) * 2^g23)`` and ``(dm, de) = norm(w, 19)``.
   A seed has ``P(2, 3)`` = 0, so its minor is P(2, 2) P(3, 3) rounded to 18 bits

V is formed from U[0][0], S00 and H1:

3. ``(uq, gu) = mant(U[0][0])`` and ``(um, su) = norm(U[0][0] * uq, 27)``
4. ``ss = bitlen(S00) - 26``, and ``ys`` is the seed of steps 5 and 6 of "Inverse" taken for
   ``md = shf(S00, ss)``, about 2^41 / ``md``
5. ``R = max(0, P(0, 0) - place(um * ys, 37 + ss - su - gu))``, the variance of q/pT left after the phi row
6. ``(hq, gh) = mant(H1 * H1)`` and ``V = V1 + rshr(R * hq, 40 - gh)``, with LSB 2^-10 mm^2 and below 2^22

The seed is used without a Newton step, because its error of up to 2^-15 moves V by at most 2^-15 H1^2 P(0, 0).
Then

7. ``(vq, gv) = mant(V)``, and the lever times the minor ``ld = L * dm`` with a 27-bit mantissa ``lm`` rounded
   away from zero: sl = max(0, bitlen(ld) - 26), ``lm = up(ld, sl)`` for ld >= 0 and ``lm = ld >> sl``
   otherwise, and lm = 2^25 with sl + 1 when that gives 2^26
8. ``N22 = dm * 2^de + (P(2, 2) * vq) * 2^gv``

   ``N23 = (P(2, 3) * vq) * 2^gv - place(L * dm, 14 - de)``

   ``N33 = (P(3, 3) * vq) * 2^gv + up(L * lm, 28 - de - sl)``

9. ``B = n + 2 h1r - 1 - g11``, so that 1 / S is about q11 2^-B
10. for each N of step 8, with sn = max(0, bitlen(N) - 26), the mantissa ``nm = up(N, sn)`` for N22 and N33
    and ``nm = in(N, sn)`` for N23. A mantissa of 2^26 becomes 2^25 with sn + 1. Then
    ``P'(2, 2) = sat(up(nm * q11, B - sn), 27)``, ``P'(3, 3)`` in the same way and
    ``P'(2, 3) = sat(in(nm * q11, B - sn), 27)`` (flag). On the diagonal a result below 1 becomes 1 (flag)
11. ``(mm, sm) = norm(dm * vq, 27)``, ``y = mm * q11``, ``t = B - sm - de - gv``,
    ``e' = max(0, bitlen(y) - 18 - t)`` and ``m' = shf(y, t + e')``. If e' > 63 the new minor is
    m' = 2^18 - 1, e' = 63 (flag)

The child carries (m', e') when the parent's mantissa was zero, which is the first update of the regime, and
every covariance of the child between the r-phi and the r-z parameters is zero. Otherwise the field is zero.
A seed has a cot(theta) of zero, so H1 = 0 and its first r-z update leaves those covariances at zero. A parent
that enters the regime later with P(2, 3) of exactly 0 gets nonzero cross covariances from H1 in the same
update, so its child carries no minor.

The roundings of steps 7 and 10 can only raise the minor of the new words. Apart from the rounding of the place
term of N23, far below the LSB of the words, the words keep a nonnegative minor whenever the parent's minor is
nonnegative, however small the hit variance.

Chi-square
~~~~~~~~~~

The increment is r' S^-1 r, split as (r S^-1)_0 r_0 for r-phi and (r S^-1)_1 r_1 for r-z. The two parts add
up to the full chi-square, and a part can be negative only when phi and z are correlated in S. The residuals
are first scaled to about 2^9 to 2^10 per standard deviation:

   ``w0 = sat(place(rp, 9 + h0), 18)``, ``w1 = sat(place(rz, 12 + h1r), 18)`` (no flag)

Then for j in {0, 1}:

   ``v_j = sat(rshr(s_j0 * w0 + s_j1 * w1, 17), 27)`` (no flag)

   ``e_j = place(w_j * v_j, n - 30)``, clamped to [0, 65535] (no flag)

An r-z increment counts only once the parent's cot(theta) is measured: e_1 is replaced by 0 when the
parent's ``P(2, 2)`` is 2^20 or more (a cot(theta) sigma of 1/8 or more). The first two r-z hits of a
candidate only place the track against the seed prior. With the default registers the variance is below 2^13
after two r-z hits on any pair of layers, and above 2^22 after one, so the r-z chi-square of a track with m
r-z hits has m - 2 degrees of freedom.

``dchi2_rphi`` = e_0 and ``dchi2_rz`` = e_1 go out on the result, and the state's chi-squares become
``min(65535, chi2_rphi + e_0)`` and ``min(65535, chi2_rz + e_1)``. A chi-square clamp does not set the
saturation flag, because a clamped chi-square already fails every cut.

Saturation flag
~~~~~~~~~~~~~~~

The child's ``sat`` is the parent's ``sat`` ORed with every clamp marked *flag* above: x and xt, corr, L, D,
H0, M, rp, rz, LQ, H1, A, At and W (only when NP = 5), any U, S00 or S11 below 1, c, det below 1, yc, s00, s01
or s11, any state or covariance term t_k or u_k, any parameter, any covariance element, and a variance below
1. In the prior regime the terms and elements of the r-z block are replaced by the identities, whose flags are
the clamp of the minor exponent, the three new elements and the new minor.

Seed
----

``otf_kf_seed`` builds the state of a candidate from its bin (col, row) and the bank's SEED_COV. The Hough
columns cover q/pT from -1/3 to 1/3 c/GeV and the rows cover the 20 degree sector (2^20 / 18 BA), so for
``NUM_COLS`` columns and ``NUM_ROWS`` rows:

   ``p[0] = (2 col + 1 - NUM_COLS) * QH``, QH = round(2^25 / (3 NUM_COLS)) (349525 for 32 columns)

   ``p[1] = (2 row + 1 - NUM_ROWS) * PH``, PH = round(2^29 / (36 NUM_ROWS)) (233017 for 64 rows)

   ``p[2] = p[3] = p[4] = 0``

These values put the state at the centre of the bin. The covariance diagonal is SEED_COV[p] for p < NP,
limited to 2^26 - 1, because a value of 2^26 or more would read as a negative s27 element. Every other
element, the minor field, the chi-squares and ``sat`` are zero.

Export
------

``otf_kf_export`` evaluates the helix at r = 0 with the prediction steps 1 to 15 above, using a hit with
r = 0, phi = 0 and z = 0 and the state's own REF_RADIUS. With ``FIT_D0`` = 0 it reads ``p[4]`` as zero and the
clamps of A, At and W do not set the flag, as in the worker. Then ``phi0f = -rp`` (LSB 2^-9 BA) and
``z0f = -rz`` (LSB 2^-14 mm), both as 28-bit values. Because A is zero for r = 0, phi0f is the direction of
the track at its point of closest approach, phiT + asin(xt) - d0 (1 - 3 xt^2/2 - 5 xt^4/8) / rT.

.. csv-table::
   :header: "Field", "Value", "Format"
   :widths: 20, 50, 30

   ``qopt``, "``sat(rshr(p[0], 9), 16)`` (flag)", "s16, 2^-16 c/GeV"
   ``phi0``, "``sat(rshr(phi0f * PIC, 26), 18)`` (flag)", "s18, 2^-17 rad"
   ``cot_theta``, "``sat(rshr(p[2], 9), 16)`` (flag)", "s16, 2^-14"
   ``z0``, "``sat(rshr(z0f, 8), 16)`` (flag)", "s16, 2^-6 mm"
   ``d0``, "``sat(rshr(p[4], 8), 16)`` (flag), 0 with ``FIT_D0`` = 0", "s16, 2^-10 mm"
   "``chi2_rphi``, ``chi2_rz``", "``min(chi2, 16383)`` (no flag)", "u14, 2^-6"
   ``sat``, The state's flag ORed with the flags of the prediction steps and of the field clamps above, 1 bit
   "``col``, ``row``", "The fitted column ``(p[0] * 3 NUM_COLS / 2 + 2^24 NUM_COLS) >> 25`` and row ``(p[1] * 18 NUM_ROWS + 2^28 NUM_ROWS) >> 29``, low bits", "Meaningless when ``on_grid`` is 0"
   ``on_grid``, "Set when the column is in 0 to NUM_COLS - 1 and the row in 0 to NUM_ROWS - 1", 1 bit
   ``phit``, "``rshr(p[1], 9)``", "20-bit binary angle relative to the sector centre"

The multipliers 3 NUM_COLS / 2 and 18 NUM_ROWS are 48 and 1152 in the full build.

Float reference
---------------

Accuracy is measured against the same filter in float64: the prediction and Jacobian of the series above
with exact real arithmetic (W included when d0 is fitted), V0 / 2 BA^2 and V1 / 1024 mm^2 from the same
registers, buckets, q/pT scaling and factor tables, S = H P H' + V, the inverse of S, K = P H' S^-1,
x' = x + K r, P' = P - K H P and the chi-square split as above. Seed and hits are the same as for the integer
filter. The z row of H keeps its q/pT entry in every update, and its d0 entry when d0 is fitted, so the
reference is the exact float filter also in the prior regime.

Checks
------

The bound checker ``otf_kfupd_checks`` asserts the following on every result:

* ``res_valid`` follows ``req_valid`` by exactly ``KfLatency`` cycles, with the request's tag;
* every variance of the child is positive;
* every 2 x 2 principal minor P(i, i) P(j, j) - P(i, j)^2 of the child is nonnegative, when the parent's
  variances were positive, its minors nonnegative and the child's ``sat`` is clear. The comparison is exact on
  the integers, because the product of the LSBs of P(i, i) and P(j, j) equals the square of the LSB of P(i, j);
* with ``FIT_D0`` = 0, every d0 element of the child is zero;
* a child carries a minor only when its parent was in the prior regime without one, and then its covariances
  between the r-phi and the r-z parameters are zero;
* a minor with a nonzero exponent has the top bit of its mantissa set.

Verification
------------

The unit testbench (``make unit-kfupd``) runs two workers side by side, one built with ``FIT_D0`` = 0 and
one with ``FIT_D0`` = 1, each on its own vectors from the bit-exact model of this page, and the seed and the
export of each build. The requests come back to back with occasional gaps, from both banks. Bank 0 holds
the defaults and bank 1 random values of every Kalman register and a different REF_RADIUS. For the range
ends, bank 1 of each worker takes other values between phases of the requests (file ``phase.vec``), once the
updates in flight have finished. Each build runs the cases below.

.. csv-table::
   :header: "Case", "Count", "Result"
   :widths: 50, 15, 35

   "Realistic candidates, seeded from their bin and fitted over six layers, with d0 ~ N(0, 0.3 mm) in the five-parameter build, one in ten with the outermost layer first", "6,000 updates", "Bit-exact, no saturation"
   "Directed updates: steep tracks at \|eta\| about 1, 3 GeV tracks, the first r-z update from the seed on every layer, the second r-z update with its two hits on both sides of REF_RADIUS (also on bank 1), the widest lever (r of 2,048 mm, then r = 0), a prior regime that ends after one update on bank 1, a 3 GeV track at eta = 1 with its outermost hit first, seed variances of cot(theta) of 1, 2^20 - 1 and 2^20 and 20 candidates with 2^20 - 1, x saturated at both signs, P(2, 2) on both sides of 2^20, A saturated at r = 50 mm, r = 0, d0 = -256 mm", 242 updates, "Bit-exact, covariance checks hold"
   "Register range ends, on bank 1: HIT_VAR_Z of 1 with HIT_VAR_RPHI of 5 on every layer (a 10 um r-phi resolution at 1,080 mm), the default variances and the largest SEED_COV (2^26 - 1), each at REF_RADIUS of 250 and 1,080 mm, and HIT_VAR_Z[0] of 8 and 48 with the default HIT_VAR_RPHI and with 5. On each, 8 realistic candidates, a steep track at eta = 0.99, a 3 GeV track, a 3 GeV track at eta = -1 with its outermost hit first, three first r-z updates from the seed on layer 0 and a residual beyond the range of rp", 700 updates, "Bit-exact, covariance checks hold, no negative minor in the model. 10 results have ``sat``, the saturating update of each setting"
   "Hard updates from the stress runs in ``dv/model/stress``, from parents without ``sat`` that keep the invariants, each on bank 1 with the registers of its run", 28 updates, "Bit-exact, covariance checks hold, no ``sat``"
   "Random states with a positive definite covariance, random and on-layer hits", "1,500 updates", "Bit-exact, covariance checks hold"
   Random bit patterns in every state field, 600 updates, "Bit-exact, saturation and clamps exercised"
   "150 realistic candidates on a bank with the defaults except SEED_COV[2] = 0xFFFFF, and candidates seeded from banks with SEED_COV[2] of 1, 0xFFFFF and 0x100000", 936 updates, "Bit-exact, 149 and 148 candidates compared with the float fit, all within 0.1 of its sigma and 5% of its chi-squares"
   "First r-z updates from the seed of bin (16, 32), one layer-0 hit for every eighth r from 8000 to 8416 at z of 0, 6400 and -12800, with HIT_VAR_Z[0] of 1, 8 and 48", 477 updates, "Bit-exact, covariance checks hold, the minor of the new words within 0.43 of its rounding bound from D'"
   Reset with 20 updates in flight, 1, No result after the reset
   Seeds and exports, "300 and 10,483", Bit-exact

The realistic candidates on the default bank (about 800 of them, the others use bank 1) are also fitted in
float64 as described under "Float reference". The vector script fails when, on either bank, fewer than 99% of
the compared candidates lie within 0.1 of the float fit's standard deviation in every parameter and within 5%
in each chi-square, or fewer than 95% can be compared (no ``sat`` and no full chi-square). The difference of
the five-parameter integer fit, in units of the float fit's standard deviation, is:

.. csv-table::
   :header: "Difference", "q/pT", "phiT", "cot(theta)", "zT", "d0", "chi2_rphi", "chi2_rz"
   :widths: 22, 11, 11, 11, 11, 11, 11, 11

   Worst case, 0.012, 0.011, 0.041, 0.022, 0.021, 2.8%, 4.7%
   99th percentile, 0.009, 0.006, 0.033, 0.016, 0.012, 2.4%, 2.7%

The chi-square differences are relative, with a floor of one unit. The r-z chi-square of a track holds only
the increments after its second r-z hit, so it is small and its relative difference is the largest.

The directed 3 GeV track at eta = 1 with its outermost hit first (q = +1, phi0 = 0.02 rad, z0 = 50 mm, d0 = 0,
layer order 5, 0 to 4) checks the coupling of the second r-z update. Its z0 must lie within 0.1 of the float
RMS resolution of z0 (0.564 mm on generator tracks) from the float fit, or the vector script fails. It
differs by 0.028 in the four-parameter build and by 0.014 in the five-parameter build.

In ``make test`` every top-level case of the default build passes with this worker, among them ``sat_track``,
``kf_small_var``, ``kf_ref_radius_scaled`` (REF_RADIUS from 250 to 1,080 mm), ``kf_range_ends``,
``kf_large_var``, ``kf_seed_edges``, ``kf_ms_edges`` and ``kf_chi2_cuts``, and so do the five cases of the
other three builds (``smoke`` and ``random_bp`` on both four-parameter builds, ``smoke`` on the five-parameter
build with ``HIT_DROP_REFIT`` = 0). The verification plan, section Checkers, gives the covariance checker that
these cases run on every update.

The stress runs of the model (``python3 dv/model/minor_count.py CASE DIR`` on each case of
``dv/model/stress``) put the candidates of generator events through the worker at the ends of the accepted
register ranges. An update fails when it breaks an invariant from a parent that keeps them, flagged or not, so
the count is stricter than the checkers. No update of the nine cases has ``sat`` and none fails:
``range_large_var`` (315 updates), ``range_low_var`` (371), ``range_low_var_per_layer`` (326),
``range_mixed_z`` (646), ``range_ms_max`` (509), ``range_ref_radius`` (790), ``range_seed_max`` (980),
``range_z1_a`` (1,016) and ``range_z1_b`` (1,052). The runs sample the ranges and do not prove the invariants
for every register value. The same script reports no negative minor in the top-level cases ``kf_small_var``
and ``kf_ref_radius_scaled`` (``python3 dv/model/minor_count.py kf_small_var FOLDER``).

The accuracy of the whole chain with this worker (``make score``) is listed in the README under Measured
results, and the worker's synthesis result (``make synth``) in the implementation notes, section Synthesis
results.
