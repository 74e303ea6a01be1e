Geometry unit
=============

The geometry unit (``otf_geom``) turns each hit from module-local coordinates into global r, phi and z and
into the inputs of the Hough array. It has one pipeline per layer lane. Every lane takes one hit per cycle,
never stalls, and delivers its result exactly ``GeomLatency`` = 31 cycles later. ``valid``, ``idx``,
``hbuf`` and ``eoe`` travel alongside the hit with the same delay.

Each lane reads the module's constants from the module table, adds the rotated local offset to the module
centre, and runs a 20-stage CORDIC in vectoring mode that yields r and phi together. The angle register of
the CORDIC starts at minus the sector centre, so phi comes out relative to the sector and wraps at plus or
minus pi without extra logic. From r and phi the lane forms phiT at the left edge of column 0 and the phiT
step per column, and from the stub bend it forms the window of q/pT columns that the hit may mark.

Every result is a pure function of the hit, its module's table entry and the configuration bank named by
``lane.bank`` in the hit's cycle. The lane, the neighbouring hits and the timing have no effect on it.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Port
     - Direction
     - Meaning
   * - ``clk``
     - input
     - Clock
   * - ``rst_n``
     - input
     - Synchronous active-low reset of the data path. Clears every ``valid`` and ``eoe`` in flight
   * - ``cfg``
     - ``otf_cfg_if.unit``
     - Banks (SECTOR_PHI, REF_RADIUS, PHI_ROW_SCALE, COL_STEP_SCALE, BEND_TOL) and ``blk_layer``
   * - ``geotab``
     - ``otf_geotab_if.geom``
     - Module table write and read-back
   * - ``lane``
     - ``otf_lane_if.dst``
     - Hits from ingress, one per lane per cycle
   * - ``geo``
     - ``otf_geom_if.src``
     - Converted hits to the hitstore and the Hough array
   * - ``idle``
     - output
     - High when no hit and no end-of-event token is in the pipeline

A hit presented on ``lane`` in cycle *t* appears on ``geo`` in cycle *t* + 31. ``geo.valid[l]``,
``geo.idx[l]``, ``geo.hbuf`` and ``geo.eoe`` are copies of the lane inputs of cycle *t*.
``geo.ht[l].idx`` equals ``geo.idx[l]``. The other output fields of a lane are undefined while its
``valid`` is low.

Local and global formats
------------------------

.. list-table::
   :header-rows: 1
   :widths: 18 12 20 50

   * - Field
     - Bits
     - LSB
     - Meaning
   * - ``u``
     - s16
     - 2^-8 mm
     - Position across the strips, along the module's u direction (r-phi plane)
   * - ``v``
     - s16
     - 2^-8 mm
     - Position along the strips (parallel to the beam line)
   * - ``bend``
     - s8
     - bend unit
     - Stub bend. The module's bend factor converts it to q/pT columns, so the unit is the detector's own
   * - ``gpos_t.r``
     - u16
     - 2^-5 mm
     - Transverse radius
   * - ``gpos_t.phi``
     - s20
     - 2 pi / 2^20
     - Azimuth relative to SECTOR_PHI, from -pi to just below pi
   * - ``gpos_t.z``
     - s18
     - 2^-6 mm
     - Position along the beam line
   * - ``ht_hit_t.phit``
     - s21
     - 2^-12 row
     - phiT at the left edge of column 0, in rows counted from the low sector edge
   * - ``ht_hit_t.step``
     - s15
     - 2^-12 row
     - Change of phiT from one column to the next, from -4,095 to 4,095
   * - ``col_lo``, ``col_hi``
     - u5
     - column
     - First and last column of the bend window
   * - ``win_valid``
     - u1
     -
     - The window overlaps columns 0 to 31

The Hough axes are fixed by the specification: column *c* covers q/pT from -1/3 + *c*/48 to
-1/3 + (*c* + 1)/48 c/GeV, and row *k* covers phiT from -10 + 0.3125 *k* to -10 + 0.3125 (*k* + 1) degrees
around the sector centre. The Hough array takes phiT at column *c* as ``phit + c * step``, so
column 16 (q/pT = 0) sees the hit's own phi in row units.

The magnetic field points along +z. A positive charge therefore bends clockwise and its phi falls with radius,
and with r in metres and B in tesla

   phiT = phi + (r - rT) * 0.3 * B / 2 * q/pT.

Module table
------------

The table holds 4,096 entries of 128 bits, addressed by module id. Bits 11:8 of the id select one of sixteen
blocks of 256 entries and bits 7:0 the entry in the block. ``cfg.blk_layer[k]`` names the layer whose lane
owns block *k*. A block owned by no lane (7) is still accessible through ``geotab``.

The centre and the u direction are stored in a frame turned by a multiple of 90 degrees (the quadrant frame),
so that the CORDIC always sees hits near the positive x axis. The table writer chooses ``quad`` per module,
normally the nearest multiple of 90 degrees to the module's azimuth. The CORDIC converges only for hits
within 99.8 degrees of the quadrant frame's x axis. Outside that range the result still follows the
arithmetic below but is not the hit's azimuth.

.. list-table::
   :header-rows: 1
   :widths: 12 14 16 58

   * - Bits
     - Field
     - Format
     - Meaning
   * - 23:0
     - ``xc``
     - s24, 2^-11 mm
     - Module centre x in the quadrant frame
   * - 47:24
     - ``yc``
     - s24, 2^-11 mm
     - Module centre y in the quadrant frame
   * - 63:48
     - ``cu``
     - s16, 2^-14
     - Cosine of the +u direction in the quadrant frame
   * - 79:64
     - ``su``
     - s16, 2^-14
     - Sine of the +u direction in the quadrant frame
   * - 97:80
     - ``zc``
     - s18, 2^-6 mm
     - Module centre z
   * - 113:98
     - ``bend_scale``
     - s16, 2^-11
     - Columns per bend unit, sign included
   * - 115:114
     - ``quad``
     - u2
     - Quadrant frame angle in units of 90 degrees, counter-clockwise
   * - 116
     - ``v_flip``
     - u1
     - 1 when +v points along -z
   * - 127:117
     -
     - 
     - Not used by the arithmetic. Stored and read back as written

To encode a module whose centre lies at global (X, Y, Z) with its +u direction at angle alpha, take
q = round(atan2(Y, X) / 90 degrees) mod 4, rotate (X, Y) by -q * 90 degrees, and store
``xc`` = round(X' * 2^11), ``yc`` = round(Y' * 2^11), ``cu`` = round(cos(alpha - q * 90 degrees) * 2^14),
``su`` = round(sin(alpha - q * 90 degrees) * 2^14), ``zc`` = round(Z * 2^6) and ``quad`` = q. A
bend factor of F columns per bend unit is stored as round(F * 2^11).

Table access
------------

The table is written and read through ``geotab`` only while the data path is disabled and idle. otf_cfg
guarantees this, and a bound assertion checks that no lane hit is in the pipeline during an access. A
request is a single cycle with ``req`` high. Requests can be issued in consecutive cycles.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Request
     - Result
   * - ``req`` = 1, ``we`` = 1
     - ``wdata`` is written to entry ``addr`` at the end of the cycle. No response. A read of the same
       entry in the next cycle returns the new contents
   * - ``req`` = 1, ``we`` = 0
     - ``rvalid`` is high for one cycle exactly two cycles later, with the entry in ``rdata``

``rdata`` is undefined while ``rvalid`` is low. The table contents are undefined after power-up and are kept
through both resets.

Arithmetic
----------

All quantities below are integers. ``a >> n`` is the floor of a / 2^n (an arithmetic shift). ``sat(a, w)``
clamps a to the signed range -2^(w-1) to 2^(w-1) - 1, and ``usat(a, w)`` clamps it to 0 to 2^w - 1.
``wrap(a, w)`` reduces a modulo 2^w into the signed range of w bits. Register fields are taken from
``cfg.bank[b]``, where b is ``lane.bank`` of the hit's cycle. Intermediate values never overflow the widths
given, whatever the table and register contents.

Global position
~~~~~~~~~~~~~~~

The hit position in the quadrant frame, with LSB 2^-13 mm, is

   x0 = 4 * xc + ((u * cu + 2^8) >> 9)

   y0 = 4 * yc + ((u * su + 2^8) >> 9)

and z, with s = -1 when ``v_flip`` is set and +1 otherwise, is

   z = sat(zc + ((s * v + 2) >> 2), 18).

CORDIC
~~~~~~

The vectoring CORDIC runs 20 iterations on signed 28-bit x and y and a 24-bit angle a, where 2^24 is a full
turn. The angle starts at

   a0 = wrap(quad * 2^22 - SECTOR_PHI * 2^4 + 8, 24)

where the 8 is the rounding constant of the final truncation to 20 bits. For i = 0 to 19:

* if y_i >= 0: x_(i+1) = x_i + (y_i >> i), y_(i+1) = y_i - (x_i >> i), a_(i+1) = wrap(a_i + A_i, 24)
* otherwise: x_(i+1) = x_i - (y_i >> i), y_(i+1) = y_i + (x_i >> i), a_(i+1) = wrap(a_i - A_i, 24)

A_i = floor(atan(2^-i) * 2^24 / (2 pi) + 0.5), which gives:

.. list-table::
   :header-rows: 1

   * - i
     - A_i
     - i
     - A_i
     - i
     - A_i
     - i
     - A_i
   * - 0
     - 2097152
     - 5
     - 83416
     - 10
     - 2608
     - 15
     - 81
   * - 1
     - 1238021
     - 6
     - 41718
     - 11
     - 1304
     - 16
     - 41
   * - 2
     - 654136
     - 7
     - 20860
     - 12
     - 652
     - 17
     - 20
   * - 3
     - 332050
     - 8
     - 10430
     - 13
     - 326
     - 18
     - 10
   * - 4
     - 166669
     - 9
     - 5215
     - 14
     - 163
     - 19
     - 5

After the last iteration x_20 is the hit radius times the CORDIC gain K = 1.6467602581. The gain is removed
with the constant G = round(2^16 / K) = 39797:

   phi = wrap(a_20 >> 4, 20)

   xs = 0 if x_20 < 0, otherwise x_20 >> 4

   r = usat((xs * G + 2^19) >> 20, 16)

Over the hits on physical modules in the unit testbench, the error against the exact position given by the
entry stays below 1 LSB in phi and below 0.6 LSB in r.

Hough inputs
~~~~~~~~~~~~

   s = ((r - REF_RADIUS) * COL_STEP_SCALE + 2^15) >> 16

   step = min(max(s, -4095), 4095)

   poff = (phi * PHI_ROW_SCALE + 2^29 + 2^11) >> 12

   phit = sat(poff - 16 * step, 21)

``poff`` is phi in row units with 2^-12 row LSB, shifted by the 32 rows between the sector centre and row 0.
Subtracting 16 steps moves it from column 16 (q/pT = 0) to the left edge of column 0.

The step is clamped to 4,095, just under one row, rather than to the width of its field. The Hough array
marks at most two rows per column and asserts this bound, so it must hold for every register setting. The
step limit under Registers lists the settings that never clamp.

Bend window
~~~~~~~~~~~

   c = (bend * bend_scale + 2^15) >> 11

   lo = c - BEND_TOL, hi = c + BEND_TOL

   win_valid = (hi >= 0) and (lo <= 31)

   col_lo = min(max(lo, 0), 31), col_hi = min(max(hi, 0), 31)

``c`` is the column that contains the q/pT estimate of the bend. ``col_lo`` and ``col_hi`` are the clamped
values whether or not the window is valid.

Registers
---------

The registers below belong to the banked configuration. Their addresses are in the register map.

.. list-table::
   :header-rows: 1
   :widths: 18 10 40 16 16

   * - Register
     - Bits
     - Meaning
     - Default
     - Default value
   * - SECTOR_PHI
     - u20
     - Sector centre, binary angle (2^20 = 2 pi)
     - 0 degrees
     - 0x00000
   * - REF_RADIUS
     - u16
     - rT, LSB 2^-5 mm (the LSB of r)
     - 650 mm
     - 0x5140
   * - PHI_ROW_SCALE
     - u16
     - Rows per phi LSB, LSB 2^-24 row, equal to 2^10 * 2 pi / sector width
     - 20 degree sector
     - 0x4800
   * - COL_STEP_SCALE
     - u16
     - phiT step per column per r LSB, LSB 2^-28 row
     - 3.8 T
     - 0x474B
   * - BEND_TOL
     - u3
     - Half width of the bend window in columns
     - 2 columns
     - 2

COL_STEP_SCALE is round(2^28 * (2^-5 / 1000) * 0.299792458 * B / 2 / 48 / (sector width / 64)) with the
sector width in radians, which is 18251 for 3.8 T and 20 degrees. The step of a hit at 1,100 mm is then
0.98 row.

Step limit
~~~~~~~~~~

REF_RADIUS is clamped to its accepted range in the register map, and every value of COL_STEP_SCALE is legal,
but only some pairs of REF_RADIUS and COL_STEP_SCALE keep the step of every hit below the clamp. If your hits
lie between r_min and r_max (in r LSBs), no step is clamped when

   (r_max - REF_RADIUS) * COL_STEP_SCALE < 2^28 - 2^15 and (REF_RADIUS - r_min) * COL_STEP_SCALE <= 2^28 - 2^15.

For the default layers, with every hit between 250 and 1,100 mm, this gives the following ranges.

.. list-table::
   :header-rows: 1
   :widths: 25 25 50

   * - COL_STEP_SCALE
     - Field (20 degree sector)
     - REF_RADIUS without clamping
   * - 4,600
     - 0.96 T
     - Any accepted value
   * - 7,600
     - 1.58 T
     - Any accepted value
   * - 8,800
     - 1.83 T
     - Any accepted value
   * - 18,251 (default)
     - 3.8 T
     - 20,494 to 22,706 (640.4 to 709.6 mm)
   * - 19,735
     - 4.11 T
     - 21,600 (675 mm) only

With the default REF_RADIUS of 650 mm, COL_STEP_SCALE can go up to 18,639. Above 19,735 every REF_RADIUS
clamps some layer.

Outside these ranges the block keeps working and its invariants hold, but tracking suffers on the layers
whose steps are clamped. A clamped hit marks the line through its own phiT at the left edge of column 16
(q/pT = 0) with a slope of 4,095, so it drifts from its true line by (\|s\| - 4095) / 4096 rows per column
away from column 16. Tracks close to column 16 (high pT) keep the hit in their bin, while tracks further away
lose that layer or are not found at all. REF_RADIUS = 8,000 (250 mm) with the default scale, for example,
gives s = 7,397 at 1,080 mm.

The top-level case ``kf_ref_radius`` shows the effect with 20 tracks per event and the default scale. Its
writes of 0 and 150 mm are stored as 250 mm, and its write of 0xFFFF as 1,080 mm. At 600 mm only layer 5 is
clamped, by up to 7%, and its two events give 8 and 3 tracks. At 250 mm, which clamps layers 4 and 5, no
track is found in four events, and at 1,080 mm, which clamps layers 0 to 2, the two events give one track and
none.

The BEND_TOL default comes from the project's generator. ``scripts/geom_defaults.py --bend-check`` runs
3,000 tracks from 3 to 100 GeV through it and finds no hit outside a window of 2 columns either side, against
1 to 2% of the hits of each layer for 1 column.

Default module constants
------------------------

The bend of the project's generator is bend = -g_l * tan(alpha) where sin(alpha) = 0.5 * kappa * r, with
kappa = 0.299792458e-3 * B * q/pT per mm and a per-layer gain g_l. To first order the q/pT column offset
is 48 * q/pT = F * bend, so F = -48 / (g_l * 0.5 * 0.299792458e-3 * B * r) with r in mm, evaluated at the
module radius. The script ``scripts/geom_defaults.py`` prints the register defaults, the CORDIC constants and
F for each layer of the default geometry.

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Cycles after the input
     - Work
   * - 0
     - Hit registered
   * - 1
     - Table block read
   * - 2
     - Entry selected and registered
   * - 3, 4
     - u * cu, u * su and bend * bend_scale, each with its addend. z and a0
   * - 5 to 24
     - CORDIC iterations 0 to 19. Bend window
   * - 25, 26
     - xs * G and phi * PHI_ROW_SCALE
   * - 27
     - r saturated, r - REF_RADIUS
   * - 28, 29
     - (r - REF_RADIUS) * COL_STEP_SCALE
   * - 30
     - step clamped, phit saturated
   * - 31
     - Output

Each lane reads only blocks that its layer owns, so the sixteen single-port blocks serve six hits per cycle
without conflict. Each multiply is split over two cycles: the first forms two partial products of 8 bits of
one operand, the second adds them with the addend. The register fields are read in the cycle where they are
used, through a copy of ``lane.bank`` that travels with the hit.

Special cases
-------------

A lane hit whose block is owned by another lane never reaches geom, because ingress discards it. If one
did, the block port would not serve it, its own results would be undefined, the other lanes would be
unaffected, and the bound checker would report it. A table access during traffic is
likewise reported by the checker, and its effect on hits in flight is undefined.

A configuration bank must not change while a hit stamped with it is in the pipeline. otf_cfg commits into a
bank only when no event stamped with that bank is in flight, which covers the 31 cycles of geom.

Verification
------------

``make unit-geom`` runs the unit testbench. Its vectors come from ``dv/unit/geom/gen_vectors.py``, an
independent model of this section that also checks the CORDIC constants against their formulas. The table
is loaded through ``geotab`` with sixteen blocks split unevenly over the six layers (one to four blocks per
layer, one block unowned), and about a third of the entries are read back. Two banks are used, with sector
centres at 178 and -176.5 degrees, so about half of the hits lie across the pi wrap from their sector
centre. Bank 1 has random scales and BEND_TOL = 7. Entries with random contents and a few extreme entries
drive every saturation and clamp. The testbench compares every output field of every lane in the exact
output cycle, the end-of-event tokens, ``idle`` and the read-back data, with the bound checks enabled.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Case
     - Covered by
   * - Hits on physical modules in all four quadrant frames, both ``v_flip`` values
     - Random traffic, about 1,400 hits checked
   * - r, z, step and phit saturated at both ends, r = 0
     - Random and extreme entries
   * - Step clamped at both signs, s beyond the s15 range at both signs, s at and one LSB past each clamp
     - Eight directed register settings with one hit per lane each
   * - Bend window below, above, clamped at either end and inside the array
     - Random entries and both banks
   * - Reset in mid-event, then traffic in the first cycle after it
     - Directed
   * - Reset while idle, then a table read in the first cycle after it
     - Directed
   * - Table write followed at once by a read of the same entry
     - Directed
   * - Accesses to the unowned block
     - Directed

The generator script fails when any of these cases is missing from its vectors.

The unit with its step clamp meets the clock at the slow corner before placement, against its own port
budgets (``scripts/syn.sh synth otf_geom``, run by ``make synth``).

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Measure
     - Result
   * - Cells
     - 166,586, the 16 table macros included
   * - Worst setup slack
     - 470 ps, from ``cfg_ref_radius`` into the radius difference of a lane

The worst slack covers every path, the stage that clamps the step and saturates phit included.
