Coverage
========

Code coverage is measured on the tests of ``make test``. You run it with::

    make coverage

The builds of ``make test`` carry Verilator's ``--coverage-line`` and ``--coverage-user`` options, so every
unit and top-level run leaves its points in ``build/``. ``make coverage`` sums the points of those runs with
``scripts/coverage.py``, and runs ``make test`` first when it finds no results. Runs of the mutation copies
are not counted. The summary closes with ``1 passed, 0 failed`` when the targets below are met and with
``0 passed, 1 failed`` otherwise. A miss listed in ``dv/tests/known_failures.txt`` is reported as a known
issue and does not fail CI.

What is measured
----------------

.. csv-table::
   :header: "Kind", "Point and target"
   :widths: 20, 80

   Line, "One point per block of statements that Verilator instruments, at least 90 % hit"
   Branch, "One point per arm of every ``if``, ``case`` and ``?:``, at least 90 % hit"
   Cover point, "Every ``cover property`` of the checker modules and of ``dv/checkers/otf_cover_points.sv``, which holds the cover points of the verification plan, hit at least once"

Points are merged by file, line and kind over every instance and every run, so a point counts as hit when any
instance reaches it in any test. Line and branch points are counted in every file under ``rtl/`` except the
bound checker modules (``*_checks.sv``). Testbench files are not counted. The script
prints the figures by unit, that is by folder of ``rtl/``, and lists every point not hit in
``build/missed.txt`` as file, line, kind and Verilator's name for the point.

Verilator gives no expression, toggle or state-machine coverage here, so the figures say only that each
block and each arm was entered. Note that Verilator 5.052 never counts a branch of a function that ends in
``return``, although the branch is taken.

Sideband cover points
---------------------

The cover points of the sideband unit in ``dv/checkers/otf_cover_points.sv`` watch the top-level ports and
the stat bus. Four of them need more than one cycle of the ports, so the top-level testbench finds those
outcomes at each output trailer and passes a pulse through ``tb_top_pkg``, which the cover point samples.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Cover point
     - Hit when
   * - ``c_sb_removed_lo``, ``c_sb_removed_hi``
     - A trailer leaves whose event sent a track on that side that is absent from the event's output
   * - ``c_sb_missing_timeout``
     - A trailer leaves with a missing flag, and no neighbour marker of its tag or of a newer tag was
       driven on that side before it left, so only the deadline can have ended the wait
   * - ``c_sb_missing_newer``
     - A trailer leaves with a missing flag, no neighbour marker of its tag was driven on that side, and a
       marker of a newer tag (1 to 64 tags ahead) was driven there no later than the event's own marker on
       that side
   * - ``c_sb_rx_bad``
     - ``stat.sb_rx_bad`` pulses on either side
   * - ``c_sb_rx_lost``
     - ``stat.sb_rx_lost`` pulses on either side
   * - ``c_sb_cap``
     - A marker with a count of 32 is sent on either side
   * - ``c_sb_dropped_marker``
     - A marker with the dropped bit set is sent on either side

A missing side that fits neither rule, such as a marker of the same tag that arrives late or one whose event
is bad, hits neither missing point.

The eight points were counted on the sideband cases alone, one at a time on a top-level build with the
coverage options of ``make test``, and not in a ``make coverage`` run. ``sb_bad_events`` fails (see
``dv/tests/known_failures.txt``), and a failing run writes no coverage, so it was run again from a copy of its
folder with the SB_RX_LOST read unchecked. Every point was hit, ``c_sb_rx_bad`` and ``c_sb_rx_lost`` only in
that copy. Since that count, ``stat.sb_rx_bad`` also pulses for a stale neighbour event, which ``sb_stale_tags``
releases eight times, and the points have not been counted again.

.. csv-table:: Hits over the nine sideband cases and the copy
   :header: "Cover point", "Hits"
   :widths: 50, 50

   ``c_sb_removed_lo``, 21
   ``c_sb_removed_hi``, 28
   ``c_sb_missing_timeout``, 4
   ``c_sb_missing_newer``, 4
   ``c_sb_rx_bad``, 3
   ``c_sb_rx_lost``, 31
   ``c_sb_cap``, 3
   ``c_sb_dropped_marker``, 3

Exclusions
----------

A point that no legal stimulus can reach is excluded in ``dv/coverage/waivers.txt``. Each line names the
file, the first and last line of the excluded range (or a single line), and the reason, for example::

    rtl/scan/otf_scan.sv:94 Default of the front sequence, no transition leads to the unused fourth state code

Only three kinds of point are excluded:

* the default arm of a ``case`` whose selector never takes another value, such as a state register;
* code that depends on a parameter value that no build uses;
* a point that is reached but that Verilator does not count, with the test that reaches it.

A waiver excludes every point on its lines, including an arm of the same ``if`` that is hit. A point that a
legal input can reach needs a test, never an exclusion. A waiver that matches no point fails the run, so a
waiver left behind by a change of the RTL is found at once.

Results
-------

.. csv-table:: Last run (``make coverage`` in ``.ci/run`` of the release)
   :header: "Kind", "Result", "Target"
   :widths: 40, 30, 30

   Lines, 99.6 %, 90 %
   Branches, 98.7 %, 90 %
   Cover points, 50 of 50, every one

That run was made before the sideband unit and its eight cover points, and ``make coverage`` has not
been run with them. That run had the two known failures of ``make test`` (``unit-kfsched-refitload`` and
``unit-kfsched-refitqueue``) and one failure of ``pv_reset_search``, whose reset had moved out of the
vertex search with the 46-stage worker and which was placed again afterwards. Seven waivers excluded nine
points. The top row counts the few points of ``otf_top`` itself. Excluded points are left out of both
columns.

.. csv-table:: By unit, last run
   :header: "Unit", "Lines hit", "Branches hit"
   :widths: 20, 40, 40

   cfg, 99 of 99 (100 %), 52 of 52 (100 %)
   common, 15 of 15 (100 %), 10 of 10 (100 %)
   egress, 53 of 53 (100 %), 92 of 92 (100 %)
   geom, 35 of 35 (100 %), 18 of 18 (100 %)
   hitstore, 10 of 10 (100 %), 6 of 6 (100 %)
   hough, 45 of 45 (100 %), 76 of 76 (100 %)
   ingress, 104 of 104 (100 %), 152 of 152 (100 %)
   kfsched, 135 of 135 (100 %), 188 of 190 (98.9 %)
   kfupd, 305 of 306 (99.7 %), 152 of 160 (95.0 %)
   pvfind, 67 of 68 (98.5 %), 76 of 76 (100 %)
   refit, 60 of 62 (96.8 %), 55 of 58 (94.8 %)
   scan, 74 of 74 (100 %), 110 of 110 (100 %)
   select, 11 of 11 (100 %), 20 of 20 (100 %)
   top, 2 of 2 (100 %), 4 of 4 (100 %)
   Total, 99.6 %, 98.7 %

The one line of ``otf_pvfind`` that is not hit is the upper clamp of the vertex z0
(``otf_pvfind_mean.sv``). The mean lies inside its window, so the clamp cannot be reached, and it is kept as
a guard of the 16-bit field.

Points not hit
--------------

The points below were not hit in an earlier run, before the vertex finder. ``make coverage`` writes the
points missed by each run to ``build/missed.txt``, and the last run missed 17, the vertex clamp above among
them.

.. csv-table::
   :header: "Point", "State"
   :widths: 36, 64

   "``otf_kfsched_best4.sv`` line 90, ``if``", "Clear of the best four by a first child without a keep, not reached by ``unit-kfsched``"
   "``otf_kfsched_ctx.sv`` line 178, ``?:`` true arm", "Commit of a context with no layer steps left, not reached"
   "``otf_kf_chi2.sv`` line 162, ``otf_kf_innov.sv`` line 185, ``otf_kf_pkg.sv`` lines 90, 91, 98 and 99", "Function branches that end in ``return`` and one ``else`` block of the worker, not counted as hit"
   "``otf_refit_radian.sv`` lines 23 and 25, ``otf_refit_recip.sv`` lines 16 to 23", "Blocks and branches of the refit's table-building functions, which run at elaboration, not counted as hit"

Function branches that end in ``return`` are never counted by Verilator 5.052, so each of them needs a test
that is shown to reach it before it can be excluded.

