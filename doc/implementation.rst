Implementation
==============

Otoro-TF is implemented on ASAP7 with the stock OpenROAD flow scripts, one unit
at a time, at the single 480 MHz clock (2083 ps). Every unit is synthesized and
timed from the same flow configuration (``syn/config.mk``) and the same
constraints (``syn/constraints.sdc``). The unit is chosen by the ``UNIT``
variable. The Hough array and the scan are built with ``NUM_COLS`` = 8, and
every other unit with the parameters of the full build.

Several units alone exceed 40,000 cells (see the results below), so layout runs
unit by unit. Each unit is built through a thin wrapper
(``syn/wrappers/otf_syn_<unit>.sv``) that turns its SystemVerilog interfaces
into flat ports. A unit that reads the configuration banks only sees the bank
fields it uses as wrapper ports. The other fields are tied to zero in the
wrapper, so the block has pins only for the signals the unit uses.

Running the flow
----------------

You need the OpenROAD flow scripts with the ASAP7 platform, and ``FLOW_HOME``
must point to their ``flow`` folder. Every run writes to ``build/syn/<unit>``.

.. list-table:: Entry points
   :header-rows: 1

   * - Command
     - Result
   * - ``scripts/syn.sh synth <unit>``
     - Synthesis, then slow-corner timing of the netlist
       (``timing.rpt``, ``summary.txt``)
   * - ``scripts/syn.sh synth all``
     - The same for all ten units in turn
   * - ``scripts/syn.sh pnr <unit>``
     - The whole flow to a routed and finished block, then the checks in
       ``signoff.rpt``

``<unit>`` is one of ``otf_ingress``, ``otf_geom``, ``otf_hitstore``,
``otf_hough``, ``otf_scan``, ``otf_kfupd``, ``otf_kfsched``, ``otf_select``,
``otf_egress`` and ``otf_cfg``. The script prints one line per step and ends
with a ``FAIL`` line and a non-zero exit code when a step fails, times out or
leaves no result. ``SYNTH_TIMEOUT`` (default 3600 s) and ``PNR_TIMEOUT``
(default 14400 s) bound each run.

A place-and-route run passes when every signal net is routed, the detailed
router leaves no DRC violation, and the worst setup and hold slack are not
negative at both the slow (WC) and the fast (BC) corner.

Flow settings
-------------

.. list-table:: Flow configuration
   :header-rows: 1

   * - Setting
     - Value
   * - HDL front end
     - slang (``SYNTH_HDL_FRONTEND``), all files of ``rtl/otf.f`` plus the wrapper
   * - ``SYNTH_ARGS``
     - ``-noabc`` (the flow maps with its own ABC pass afterwards)
   * - Define
     - ``OTF_ASAP7_MACROS``, so the RAM wrappers instantiate macros
   * - Macros
     - ``fakeregfile_32x46``, ``fakeregfile_64x64``, ``fakeregfile_128x64``,
       ``fakeram7_128x64``, ``fakeram_256x128``
   * - Corners
     - WC for optimization (``CORNER``), WC and BC for analysis (``CORNERS``)
   * - ``ADDER_MAP_FILE``
     - empty
   * - Floorplan
     - ``CORE_UTILIZATION`` 40, ``PLACE_DENSITY`` 0.60, ``MACRO_PLACE_HALO`` 2 2
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*`` (the macros have no layout)
   * - ``SYNTH_MEMORY_MAX_BITS``
     - 8192 for ``otf_cfg`` only

The flow checks that no inferred memory above 4096 bits is left to flops. The
two configuration banks of ``otf_cfg`` are read whole every cycle, so they must
be flops, and the check sees them as one 2 x 3565 array. The limit is raised for
that unit alone.

The liberty views of the macros are enough for the flow, which treats the macros
as black boxes. ``syn/models`` contains simulation models of the five macros
(one-cycle read, old data on a read of the address being written) for simulating
a netlist.

Constraints
-----------

.. list-table:: Clock and port budgets (ps)
   :header-rows: 1

   * - Item
     - Value
   * - Clock ``clk``
     - 2083
   * - Input delay, maximum
     - 625 (30 % of the period)
   * - Input delay, minimum
     - 50
   * - Output delay, maximum
     - 625
   * - Output delay, minimum
     - 0

Every input other than the clock, resets included, carries the input budget.
The resets are synchronous and come from a leaf register of the reset tree, so
they are data inputs of the unit. Before placement their nets are not yet
buffered, so the synthesis-stage report (``syn/sta_synth.tcl``) removes the paths
from ``rst_n`` and ``presetn`` and times the data pins only. Placement and
every later stage time all ports.

Note that a unit run limits the logic on its own side of a port to 1458 ps. A
path that crosses a unit boundary is met at the top level only when the logic on
both sides together fits in 2083 ps, which the unit runs do not check.

Synthesis results
-----------------

Each row was measured with ``scripts/syn.sh synth <unit>``. The cell count
includes the macros, the area is the Yosys cell area, and the slack is the worst
setup slack at the slow corner (SS, 0.63 V, 100 C) on the synthesized netlist
without wires.

.. list-table:: Synthesis and slow-corner timing at 480 MHz
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Worst setup slack (ps)
     - Worst path
   * - ``otf_ingress``
     - 27,348
     - 10,553
     - 857
     - ``cfg_active_bank`` to ``u_align.mode``
   * - ``otf_geom``
     - 175,586
     - 46,713
     - 76
     - ``cfg_phi_row_scale`` to ``u_lane.u_row_mul.prod_low``
   * - ``otf_hitstore``
     - 15,654
     - 12,768
     - 1019
     - ``geo_idx`` to ``wr_data_q``
   * - ``otf_hough`` (8 columns)
     - 94,847
     - 37,763
     - 999
     - ``geo_eoe`` to ``u_lane.u_fifo.ram_count_q``
   * - ``otf_scan`` (8 columns)
     - 90,350
     - 11,408
     - 741
     - ``slot_start_ready`` to ``ev_ready`` (combinational)
   * - ``otf_select``
     - 57,453
     - 8,530
     - 398
     - ``u_export.u_predict.rp`` to ``u_export.u_phi0.part_q``
   * - ``otf_egress``
     - 22,267
     - 7,364
     - 942
     - ``slot_start_rec`` to ``u_queue.entry_q``
   * - ``otf_cfg``
     - 48,451
     - 7,991
     - 483
     - ``paddr`` to ``u_bank.shadow_q``

The macro count is part of the cell count: 24 ``fakeregfile_128x64`` in
``otf_ingress``, 16 ``fakeram_256x128`` in ``otf_geom``, 96 ``fakeregfile_64x64`` and 6
``fakeregfile_128x64`` in ``otf_hough``, 32 ``fakeram7_128x64`` in ``otf_hitstore`` and 16
``fakeregfile_128x64`` in ``otf_egress``. Every unit above meets 480 MHz at the
slow corner before placement.

Two paths have little margin left for wires. In geom, the bank-selected
``phi_row_scale`` goes from the configuration port through the bank multiplexer
straight into the low partial product of the row multiplier, 1363 ps of logic
after the 625 ps input budget, and 76 ps of slack remain. In select, a
register-to-register step of the track export (``u_phi0``, the phi0 partial
product) takes 1666 ps of the 2064 ps available after setup.

The scan has a combinational path from ``slot.start_ready`` to ``ev.ready``. It
takes only 92 ps inside the scan, but at the top it joins the ready logic of
egress and ingress in one cycle, so it has to be timed again on the assembled
design.

Place and route
---------------

One layout was run, on ``otf_egress`` with
``PNR_TIMEOUT=5400 scripts/syn.sh pnr otf_egress``. It passed floorplan, placement, clock tree synthesis and global routing. The
table gives the state after global routing, with parasitics estimated from the
global routes.

.. list-table:: ``otf_egress`` after global routing
   :header-rows: 1

   * - Item
     - Value
   * - Cell area
     - 7917 um2 at 43 % utilization
   * - Routed nets (global)
     - 27,537, no overflow on any layer
   * - Worst setup slack, WC
     - 396 ps
   * - Worst hold slack, BC
     - 0.01 ps, after 85 hold buffers
   * - Hold buffers inserted after clock tree synthesis
     - 3246

The run was stopped by its 90-minute time-out in the second pass of detailed
routing, so it counts as a failure. The first pass took 21 minutes and left 6432
violations, and the second pass had brought them to 3507 at 70 % of the block.
There is no result for routed nets, router DRC violations or the slack on
extracted parasitics. The layout does not pass until ``signoff.rpt`` ends with
``signoff: PASS``.

Not run
-------

The following checks were not run:

* Synthesis of ``otf_kfsched``. It has no result in the table above.
* A complete synthesis of ``otf_kfupd``. The run of ``scripts/syn.sh synth
  otf_kfupd`` (the wrapper builds ``FIT_D0`` = 1) passed the flow's memory check
  and was stopped in the ABC mapping after 55 minutes, so the worker has no
  cell count or slack in the table above. The
  single-cycle steps that its 42-stage plan merges were timed alone, as listed
  in the Kalman worker notes.
* Layout of every unit other than ``otf_egress``, and the layout of
  ``otf_egress`` beyond global routing.
* Timing of the assembled design. The unit runs do not cover paths that cross a
  unit boundary (see Constraints).
* Simulation of a synthesized netlist with the macro models, and the start
  from X in Icarus.
