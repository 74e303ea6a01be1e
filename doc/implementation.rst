Implementation
==============

Otoro-TF is implemented on ASAP7 with the stock OpenROAD flow scripts, one unit
at a time, at the single 480 MHz clock (2083 ps). Every unit is synthesized and
timed from one flow configuration (``syn/config.mk``), which includes the
unit's own settings (``syn/units/<unit>.mk``) and takes the unit's own
constraints (``syn/sdc/<unit>.sdc``). The unit is chosen by the ``UNIT``
variable. The Hough array and the scan are synthesized at 32 columns, the size
of the full build, and at 8 columns, the size used for layout. Every other unit
is built with the parameters of the full build. The whole block
(``otf_top``) has a full-size run of its own, which times the paths between
units as well (see Whole block).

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
   * - ``NUM_COLS=32 scripts/syn.sh synth otf_hough``
     - The same for the Hough array or the scan at another column count, in
       ``build/syn/<unit>_<columns>``
   * - ``scripts/syn.sh synth all`` (``make synth``)
     - The same for all eleven units in turn, with the Hough array and the
       scan at both 8 and 32 columns
   * - ``scripts/syn.sh time <unit>``
     - Slow-corner timing of a finished synthesis run alone
   * - ``make synth-top``
     - Synthesis and timing of the whole block at full size
       (``scripts/syn.sh synth otf_top``)
   * - ``scripts/syn.sh pnr <unit>``
     - The whole flow to a routed and finished block, then the checks in
       ``signoff.rpt``
   * - ``scripts/syn.sh ports <unit>``
     - Setup and hold of the routed block at WC and BC against the current
       unit file, for the inputs, the outputs and the paths between
       registers (``ports.rpt``)

``<unit>`` is one of ``otf_ingress``, ``otf_geom``, ``otf_hitstore``,
``otf_hough``, ``otf_scan``, ``otf_kfupd``, ``otf_kfsched``, ``otf_refit``,
``otf_select``, ``otf_egress`` and ``otf_cfg``. ``NUM_COLS`` (default 8) applies
to ``otf_hough`` and ``otf_scan`` only, and the 8-column runs keep the folder
``build/syn/<unit>`` that layout and the gate-level checks use. The script
prints one line per step and ends
with a ``FAIL`` line and a non-zero exit code when a step fails, times out or
leaves no result. The last line of a synthesis run gives the cells, the RAM
macros, the area and the worst setup slack, with the worst slack of the paths
from the inputs and of the paths to the outputs in parentheses.
``SYNTH_TIMEOUT`` (default 3600 s), ``STA_TIMEOUT`` (default 3600 s) and
``PNR_TIMEOUT`` (default 14400 s) bound each step.

Besides the three slacks, ``timing.rpt`` lists the ten worst paths with a
distinct start and end (bit indices dropped), then the worst path of each path
group, the worst path from an input and the worst path to an output. A
register that Yosys has merged or renamed is listed by its cell name (such as
``_153883_``). The timing run prints the time of each of its steps to
``sta.log``.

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
   * - Floorplan and routing
     - Set per unit, see Layout settings
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*`` (the macros have no layout)
   * - ``SYNTH_MEMORY_MAX_BITS``
     - 8192 for ``otf_cfg`` and ``otf_top``
   * - Hierarchy
     - Flattened, except in ``otf_kfsched``, ``otf_kfupd``, ``otf_refit`` and
       ``otf_top``, which keep every module (``SYNTH_HIERARCHICAL`` = 1,
       ``SYNTH_MINIMUM_KEEP_SIZE`` = 0)

The flow checks that no inferred memory above 4096 bits is left to flops. The
two configuration banks of ``otf_cfg`` are read whole every cycle, so they must
be flops, and the check sees them as one 2 x 3565 array. The limit is raised for
that unit and for the whole block.

The liberty views of the macros are enough for the flow, which treats the macros
as black boxes. ``syn/models`` contains simulation models of the five macros
(one-cycle read, old data on a read of the address being written) for simulating
a netlist.

Constraints
-----------

Every unit has its own constraint file, ``syn/sdc/<unit>.sdc``, and the whole
block has ``syn/sdc/otf_top.sdc``. Each file sets the clock insertion of its
unit, sources the clock file ``syn/sdc/otf_clock.sdc`` and then gives every
port a maximum delay from the budget of its connection (see Paths between
units). The clock file holds what every unit shares.

.. list-table:: Shared constraints (``syn/sdc/otf_clock.sdc``)
   :header-rows: 1

   * - Item
     - Value
   * - Clock ``clk``
     - 2083 ps, on port ``clk``
   * - Port clock ``clk_io``
     - 2083 ps, virtual, with the unit's clock insertion as source latency,
       for the maximum port delays
   * - Minimum input delay
     - 25 ps after the clock edge
   * - Minimum output delay
     - -25 ps, the negative of the minimum input delay
   * - Hold check of an input
     - On the data path alone, against the unit's insertion spread
       (``set_min_delay -ignore_clock_latency``)
   * - Hold check of an output
     - On the data path alone, against 0 ps

The maximum delay of every input and output is timed against ``clk_io``, resets
included. The resets are synchronous and come from a leaf register of the reset
tree, so they are data inputs of the unit. Before placement their nets are not
yet buffered, so the synthesis-stage report (``syn/sta_synth.tcl``) removes the
paths from ``rst_n`` and ``presetn`` and times the data pins only. Placement
and every later stage time all ports. Paths inside a unit see only ``clk`` and
keep the full period.

The minimum input delay stands for the fastest clock-to-output of a
neighbouring register at the fast corner plus a short wire. Every output must
hold at least that long after the clock, because the receiving unit's own
hold checks assume it, so the minimum output delay is its negative.

Clock insertion
~~~~~~~~~~~~~~~

The registers that launch the inputs of a unit and capture its outputs sit in
the neighbouring units. The top-level clock tree balances the units, so those
registers are clocked about as late as the unit's own. ``clk_io`` therefore
carries the insertion delay that the unit's tree is expected to have at WC
after clock tree synthesis, as a source latency, and the maximum port delays
count from it. Until clock tree synthesis, ``clk`` carries the same figure as
an ideal network latency, so the port budgets before the tree are exact.
After clock tree synthesis, ``clk`` is propagated through the unit's own tree.

.. list-table:: Clock insertion per unit (ps)
   :header-rows: 1

   * - Unit
     - Insertion (WC)
     - Spread to BC
     - Basis
   * - ``otf_egress``
     - 360
     - 135
     - Its registers were clocked 349 to 379 ps after the port at WC and 218
       to 233 ps at BC in its layouts
   * - ``otf_hitstore``
     - 550
     - 155
     - Its registers were clocked up to 546 ps after the port at WC in the
       last layout, and at 598 (WC) and 443 ps (BC) in the one before
   * - Every other unit and ``otf_top``
     - 400
     - 140
     - Assumed. The figure lies within the 350 to 600 ps of the two units laid
       out, and the spread is 35 % of it, between the 37 % of ``otf_egress``
       and the 26 % of ``otf_hitstore``

Hold at the ports
~~~~~~~~~~~~~~~~~

A latency for the neighbouring registers cannot serve hold, because the
unit's tree is faster at BC than at WC while the flow times both corners in
one run from one constraint file. Every port therefore has a minimum delay
with ``-ignore_clock_latency``, which removes the clock latency at both ends
of its paths, so that the hold check depends only on the cells and wires of
each corner. It is the same check before and after clock tree synthesis.

The check assumes that the top-level tree clocks every register of a
neighbouring unit within the unit's insertion spread of the register at this
end of the path, at WC and at BC alike. The receiving end of a connection takes
that skew. A path from an input must therefore take at least the spread plus
the hold time of its register or macro, and the 25 ps of the minimum input
delay count towards it. The 25 ps are a BC figure and count at WC as well. An
output must only hold 25 ps after its own clock, because that is what the
receiving unit assumes. Each path between two units is then checked once with
the whole skew.

The setup budgets do not depend on these checks. The synthesized
``otf_ingress`` gives the same report from ``scripts/syn.sh time otf_ingress``
with the current and the earlier constraints (worst setup slack 679 ps, input
side 688 ps, output side 679 ps). Note that the script reads the constraints
that the flow wrote at synthesis (``1_synth.sdc``), so that file was written
again from the current unit file for that run.

Port budgets
~~~~~~~~~~~~

A path from a register in unit A to a register in unit B has three parts: the
logic of A from its clock to its port, the wire between the units, and the
logic of B from its port to the register, setup included. Each connection
splits the period into a share for A, a wire allowance and a share for B.
The maximum input delay of the port of B is A's share plus the wire, and the
maximum output delay of the port of A is the wire plus B's share. Because the
shares and the wire add up to 2083 ps, a path between two units meets the
clock at the top level when each unit meets its own constraints.

The wire allowance is 50 ps. The status and idle flags pass through the
top-level gates that combine them for ``otf_cfg``, and their connection
allows 100 ps.

Each share starts from what the unit's logic needed on that side in earlier
synthesis runs with 625 ps on every port. The need of an output side is 2083 -
625 - the output-side slack, and the need of an input side is 2083 - 625 - the
input-side slack. The margin left after both needs and the wire is split evenly
between the two units. A unit with several receivers on one port takes the most
demanding receiver. The worst path of a side is used for every port of that
side, which is pessimistic for a unit whose worst path on that side goes
elsewhere. The connections between the scan and the scheduler and between the
scheduler and the refit stage take the needs of their own ports instead (see
Paths between units).

Synthesis results
-----------------

Each row was measured with ``scripts/syn.sh synth <unit>``, which ``make synth``
runs for every unit, on the ``rtl`` and ``syn/wrappers`` folders of this
release and against the unit's own constraint file. Every unit is built with
the parameters of the default block (FIT_D0 = 1, six workers), and the Hough
array and the scan at both column counts. The cell count includes the RAM
macros, which are also given on their own. The area is the Yosys cell area.
The slacks are setup slacks at the slow corner (SS, 0.63 V, 100 C) on the
synthesized netlist without wires: the worst of all paths, of the paths that
start at an input and of the paths that end at an output. A positive input or
output side means that the unit fits its share of every connection on that
side, so with the budgets of Paths between units every path between two units
meets the clock at the top level as well.

The netlists of the flat units were synthesized with the earlier shared
constraint file and then timed against their unit files with
``scripts/syn.sh time <unit>``. The constraints do not change their mapping,
because ABC takes only the clock period from them. ``otf_kfupd`` and
``otf_refit`` were timed the same way. ``otf_cfg``, ``otf_select`` and
``otf_kfsched`` were synthesized with their unit files. Since these runs, the
index that closes an egress drop record has been written as an expression of
the tag width, with the same value. The worker's row was measured on the
release. Its result carries the r-z minor only when the six covariances
between the r-phi and the r-z parameters are zero. A first run with that zero
test on the result path, after the covariance registers, gave 869,293 cells
and failed at the output (-87 ps at ``kf_res``, through a 162-bit OR tree into
the minor field). The test is now made in the apply stage beside the
covariance sums and registered with them. The last apply stage had 710 ps of
slack in the netlist of the first run (a probe that no make target repeats),
and none of the ten worst paths of the release runs through it. The worker at
2051ace, without the minor rule, gave 869,163 cells and 27 ps, and before the
symmetric update (97e62b1) 851,525 cells and 96 ps, each on the same worst
path.

.. list-table:: Synthesis and slow-corner timing at 480 MHz against the unit budgets
   :header-rows: 1

   * - Unit
     - Cells
     - RAM macros
     - Area (um2)
     - Worst slack (ps)
     - Input side (ps)
     - Output side (ps)
     - Worst path
   * - ``otf_ingress``
     - 26,873
     - 24
     - 10,513
     - 679
     - 688
     - 679
     - ``u_merge.g_lane[3].u_zipper.stage_count`` to ``idle``
   * - ``otf_geom``
     - 166,586
     - 16
     - 45,875
     - 470
     - 470
     - 697
     - ``cfg_ref_radius`` to ``g_lane[1].u_lane.radius_diff_s28``
   * - ``otf_hitstore``
     - 13,881
     - 32
     - 12,743
     - 483
     - 634
     - 483
     - ``rd_buf_qq`` to ``hs_data``
   * - ``otf_hough`` (8 columns)
     - 94,849
     - 102
     - 37,763
     - 484
     - 568
     - 484
     - ``u_cell.rd_hbuf_q`` to ``bin_rd_data``
   * - ``otf_hough`` (32 columns)
     - 362,538
     - 390
     - 143,722
     - 437
     - 566
     - 437
     - ``u_cell.rd_hbuf_q`` to ``bin_rd_data``
   * - ``otf_scan`` (8 columns)
     - 88,723
     - 0
     - 11,196
     - 146
     - 146
     - 146
     - ``slot_start_ready`` to ``ev_ready`` (combinational)
   * - ``otf_scan`` (32 columns)
     - 128,603
     - 0
     - 16,511
     - 100
     - 100
     - 100
     - ``slot_start_ready`` to ``ev_ready`` (combinational)
   * - ``otf_kfsched``
     - 388,517
     - 342
     - 139,482
     - 145
     - 164
     - 180
     - ``u_admit.counts_q`` to ``u_admit.lane_work``
   * - ``otf_kfupd``
     - 873,722
     - 24
     - 110,397
     - 44
     - 277
     - 145
     - ``hit_q`` to ``u_predict.u_e.part_q``
   * - ``otf_refit``
     - 203,222
     - 45
     - 31,246
     - 25
     - 25
     - 586
     - ``cfg_chi2_cut_rz`` to ``u_feed.u_queue.unread_q``
   * - ``otf_select``
     - 69,885
     - 0
     - 10,253
     - 320
     - 680
     - 320
     - ``count_q`` to ``track_ready``
   * - ``otf_egress``
     - 22,269
     - 16
     - 7,365
     - 400
     - 400
     - 484
     - ``slot_start_rec`` to ``u_queue.entry_q``
   * - ``otf_cfg``
     - 64,484
     - 0
     - 9,043
     - 277
     - 277
     - 580
     - ``cfg_dp_idle`` to ``u_bank.shadow_q``

The macros are 24 ``fakeregfile_128x64`` in ``otf_ingress``, 16
``fakeram_256x128`` in ``otf_geom``, 32 ``fakeram7_128x64`` in ``otf_hitstore``,
96 ``fakeregfile_64x64`` and 6 ``fakeregfile_128x64`` in ``otf_hough`` at 8
columns (384 and 6 at 32 columns), 198 ``fakeregfile_64x64`` and 144
``fakeregfile_128x64`` in ``otf_kfsched``, 16 ``fakeregfile_128x64`` in
``otf_egress``, 15 ``fakeregfile_32x46`` and 9 ``fakeregfile_64x64`` in
``otf_kfupd``, and 27 ``fakeregfile_32x46`` and 18 ``fakeregfile_64x64`` in
``otf_refit``. Every unit meets 480 MHz at the slow corner before placement,
with the port budgets of its constraint file.

Hierarchical units
~~~~~~~~~~~~~~~~~~

``otf_kfsched``, ``otf_kfupd`` and ``otf_refit`` keep every module (see Flow
settings), because their flat mapping does not finish within the synthesis
limit. The flow maps the modules one by one with ABC, which took the worker
more than three hours on a loaded machine. ``syn/synth_parallel.tcl`` therefore replaces the
flow's ``abc`` command for these units. It writes the design before mapping,
splits its modules into parts by size, maps the parts in ``SYNTH_ABC_JOBS``
processes (4 by default) with the flow's own ABC arguments, and reads the
mapped modules back, after which the flow's script goes on as usual and checks
that every cell is mapped. The mapping of each module is that of the flow.
Timing runs across every module boundary, but logic is not optimized across
them.

.. list-table:: Run times of the hierarchical units
   :header-rows: 1

   * - Unit
     - Synthesis
     - Mapping processes
     - Peak memory
     - Load average of the machine
   * - ``otf_kfupd``
     - 2 h 8 min (97e62b1), of which 71 min in parallel mapping, 1 h 13 min
       (2051ace) and 34 min (the release, 4 processes) beside other runs
     - 5, 5 and 4
     - 3.0, 3.3 and 3.3 GB
     - 5 to 25
   * - ``otf_kfsched``
     - about 35 min
     - 3
     - below 3 GB
     - 10 to 25
   * - ``otf_refit``
     - about 35 min
     - 3
     - below 3 GB
     - 10 to 25

The worker's mapping time is set by its largest module, the state and
covariance update (``u_apply``, 1.5 million lines of RTLIL before mapping),
whose ABC run alone took 75 minutes on the loaded machine. Resource sharing
(``share``) took another 13 minutes of the coarse passes.

The worker's worst path starts at the captured hit (``hit_q``), runs through a
ripple-carry subtraction in the prediction (sixteen majority gates) and ends in
the first partial product of the multiplier ``u_predict.u_e``, with 44 ps of
slack before wires. The same path had 27 ps at 2051ace and 12 ps in the run with
the zero test on the result path, whose prediction RTL is the same, so ABC's
mapping of this path varies by about 30 ps from run to run. The
next paths, with 125 to 160 ps, are steps of the prior regime's identities in
``u_minor`` and the shift and sum of the gain terms (``u_gain.gain_q``). The
output side ends at ``kf_res`` through the select of the prior regime's r-z
block. Layout will need the subtraction registered or mapped to a faster adder.

The refit stage at 203,222 cells is 22% of the 914,320 cells of the stage with
six ranking layers. Its worst path runs from the chi-square cut of the bank
(``cfg_chi2_cut_rz``) through the comparison of the offered track into the
write of the queue of failing tracks, with 25 ps of slack. The path from the
offered track itself (``track_in_trk``) to the same register needs 1383 ps.

The scheduler's worst path runs from the per-lane counts of the admission
(``u_admit.counts_q``) into the lane choice by remaining work
(``u_admit.lane_work``), with 145 ps. The path from ``cand_beat`` through the
ranking of the hits of a beat into ``u_admit.counts_q`` needs 1316 ps and keeps
164 ps of its share. The commit enable of every lane and of every entry is a
register, so the lane chosen at admission never drives the entry table of a
lane through one gate. The scheduler is synthesized with its refit path, and
the wrapper brings the decision port out as the inputs ``refit_valid`` and
``refit_cmd``.

Flat units
~~~~~~~~~~

In ``otf_scan`` the worst path runs straight from ``slot_start_ready`` to
``ev_ready``, so it carries both port budgets. It takes 46 ps at 8 columns and
92 ps at 32 columns, where synthesis places a buffer on the path for its larger
fanout. In ``otf_cfg`` the worst path is the idle flag, which arrives through
the top-level gates and takes about 650 ps of logic through the shadow bank's
write enables. The outputs to the other units come straight from registers. In
``otf_select`` the worst path ends at ``track_ready``, from the track count
(``count_q``). The worst register-to-register path of select is the export's
step from ``u_export.rt_q`` into the multiplier ``u_e``.

In geom, the worst path runs from ``cfg_ref_radius`` into the radius
difference of a lane. The bank-selected scales of the row and column
multipliers are taken from the bank one stage early and registered, so each
multiplier stage starts at a register.

In ``otf_select`` the retirement FIFO (32 entries of 137 bits in the
five-parameter build) stays in flops above the flow's memory limit, because it
is read in the cycle its pointer points at the entry.

Paths between units
~~~~~~~~~~~~~~~~~~~

The table gives the budget of every connection of ``otf_top`` (see Port
budgets). The needs come from earlier synthesis runs with 625 ps on every port,
except where the text below gives a port's own need. The scan enters with its
32-column run, the size of ``otf_top``, and the Hough array with its 8-column
run. In every row the driver's share, the wire and the
receiver's share add up to 2083 ps, so the output delay at the driver and the
input delay at the receiver add up to 2083 ps plus the wire.

.. list-table:: Path budgets between units (ps)
   :header-rows: 1

   * - From
     - To
     - Ports
     - Needs (driver, receiver)
     - Shares (driver, receiver)
     - Output delay at driver
     - Input delay at receiver
   * - ``otf_cfg``
     - Every unit that reads the banks
     - ``cfg_enable``, ``cfg_active_bank``, bank fields, ``cfg_blk_layer``
     - 652, 1316 (``otf_kfsched``)
     - 684, 1349
     - 1399
     - 734
   * - ``otf_cfg``
     - ``otf_geom``
     - ``geotab_req``, ``geotab_we``, ``geotab_addr``, ``geotab_wdata``
     - 652, 879
     - 903, 1130
     - 1180
     - 953
   * - ``otf_geom``
     - ``otf_cfg``
     - ``geotab_rvalid``, ``geotab_rdata``
     - 438, 652
     - 909, 1124
     - 1174
     - 959
   * - Every unit with status
     - ``otf_cfg``
     - ``stat``, ``idle`` (100 ps wire)
     - 940 (``otf_kfsched``), 652
     - 1135, 848
     - 948
     - 1235
   * - ``otf_ingress``
     - ``otf_geom``
     - ``lane_*``
     - 459, 879
     - 806, 1227
     - 1277
     - 856
   * - ``otf_ingress``
     - ``otf_scan``
     - ``ev_valid``, ``ev_rec``
     - 459, 717
     - 887, 1146
     - 1196
     - 937
   * - ``otf_scan``
     - ``otf_ingress``
     - ``ev_ready``, ``fill_release_*``
     - 717, 601
     - 1074, 959
     - 1009
     - 1124
   * - ``otf_hough``
     - ``otf_ingress``
     - ``fill_hold``, ``fill_ready``
     - 348, 601
     - 890, 1143
     - 1193
     - 940
   * - ``otf_geom``
     - ``otf_hitstore``, ``otf_hough``
     - ``geo_*``
     - 438, 459 (``otf_hough``)
     - 1006, 1027
     - 1077
     - 1056
   * - ``otf_hough``
     - ``otf_scan``
     - ``bin_fill_*``, ``bin_rd_data``
     - 348, 717
     - 832, 1201
     - 1251
     - 882
   * - ``otf_scan``
     - ``otf_hough``
     - ``bin_rd_en``, ``bin_rd_buf``, ``bin_rd_row``, ``bin_clr_*``
     - 717, 459
     - 1145, 888
     - 938
     - 1195
   * - ``otf_scan``
     - ``otf_hitstore``
     - ``hs_en``, ``hs_hbuf``, ``hs_addr``
     - 717, 392
     - 1179, 854
     - 904
     - 1229
   * - ``otf_hitstore``
     - ``otf_scan``
     - ``hs_data``
     - 350, 717
     - 833, 1200
     - 1250
     - 883
   * - ``otf_scan``
     - ``otf_egress``
     - ``slot_start_valid``, ``slot_start_rec``, ``slot_done_valid``,
       ``slot_done_slot``, ``slot_done_count``, ``slot_done_flags``
     - 717, 516
     - 1117, 916
     - 966
     - 1167
   * - ``otf_egress``
     - ``otf_scan``
     - ``slot_start_ready``, ``slot_start_drop``, ``slot_start_slot``,
       ``slot_done_ready``
     - 348, 717
     - 832, 1201
     - 1251
     - 882
   * - ``otf_scan``
     - ``otf_kfsched``
     - ``cand_valid``, ``cand_beat``
     - 440, 1316
     - 553, 1430
     - 1480
     - 603
   * - ``otf_kfsched``
     - ``otf_scan``
     - ``cand_ready``
     - 940, 717
     - 1128, 905
     - 955
     - 1178
   * - ``otf_kfsched``
     - ``otf_kfupd``
     - ``kf_req_valid``, ``kf_req``
     - 940, 629
     - 1172, 861
     - 911
     - 1222
   * - ``otf_kfupd``
     - ``otf_kfsched``
     - ``kf_res_valid``, ``kf_res``
     - 154, 1316
     - 435, 1598
     - 1648
     - 485
   * - ``otf_kfsched``
     - ``otf_refit``
     - ``track_valid``, ``track_trk``
     - 289, 1383
     - 469, 1564
     - 1614
     - 519
   * - ``otf_refit``
     - ``otf_kfsched``
     - ``track_in_ready``
     - 150 (estimate), 148
     - 1017, 1016
     - 1066
     - 1067
   * - ``otf_refit``
     - ``otf_kfsched``
     - ``refit_valid``, ``refit_cmd``
     - 655, 1316
     - 686, 1347
     - 1397
     - 736
   * - ``otf_refit``
     - ``otf_select``
     - ``track_out_valid``, ``track_out_trk``
     - 655, 598
     - 1045, 988
     - 1038
     - 1095
   * - ``otf_select``
     - ``otf_refit``
     - ``track_ready``
     - 521, 1086
     - 734, 1299
     - 1349
     - 784
   * - ``otf_select``
     - ``otf_egress``
     - ``ret_valid``, ``ret_ret``
     - 521, 516
     - 1019, 1014
     - 1064
     - 1069
   * - ``otf_egress``
     - ``otf_select``
     - ``ret_ready``
     - 348, 598
     - 891, 1142
     - 1192
     - 941
   * - Link registers of ``otf_top``
     - ``otf_ingress``
     - ``link_tdata``, ``link_valid``, ``link_tlast``
     - 80, 601
     - 756, 1277
     - (register)
     - 806
   * - Reset trees of ``otf_top``
     - Every unit
     - ``rst_n``, ``presetn``, ``apb_rst_done``, ``dp_rst_done``
     - 80, 1316 (``otf_kfsched``)
     - 398, 1635
     - (register)
     - 448

A register of ``otf_top`` needs 80 ps, the clock-to-output of an ASAP7 flop
and its output inverter at WC. The scan to scheduler connection is the
tightest. The scheduler's worst input path (``cand_beat`` to
``u_admit.counts_q``) needs 1316 ps of the 2033 ps left after the wire, and the
32-column scan drives ``cand_beat`` from its registers in 440 ps, so the
connection keeps 277 ps of margin. Its needs were taken port by port, where the
other rows take the worst side of each unit.

The ports of the block keep 625 ps outside the block. The APB ports of
``otf_cfg`` add the 50 ps wire inside the block, so their delay at the unit is
675 ps. The word port of ``otf_egress`` (``out_valid``, ``out_word``,
``out_bank`` and ``out_ready``), which was the track stream before
``otf_pvfind`` took the block port, keeps the same 675 ps until ``otf_pvfind``
has been timed. These ports are not registered at the top, and the link inputs
are. The whole block
(``syn/sdc/otf_top.sdc``) has 625 ps on each of its ports.

A path that runs through a unit without a register gets what the two port
delays of that unit leave of the period. The ready path from egress through
the scan to ingress has 882 ps at ``slot_start_ready`` and 1009 ps at
``ev_ready``, which leaves 192 ps for the scan's 92 ps at 32 columns. The APB
path of ``otf_cfg`` from ``apb_rst_done`` to ``pslverr`` has 960 ps for its
27 ps.

The refit stage takes the scheduler's tracks into its chi-square comparison and
the write of its queue of failing tracks in the same cycle, which needs 1383 ps
after the port (``track_in_trk`` to ``u_feed.u_queue.unread_q``). The
scheduler drives ``track_trk`` from the registers of its output FIFO through
the read multiplexer in 289 ps (measured on the netlist of the four-parameter
scheduler, whose FIFO is narrower but has the same depth). The refit stage
drives ``track_in.ready`` from compares of the registered counts of its two
queues, so no path runs from the offered track back into the scheduler, and
the scheduler's pop logic needs 148 ps after ``track_ready``. The 150 ps given
for the refit stage's side of the ready is an estimate of its count compares.

The scheduler's tracks go to ``otf_select`` directly only in the builds without
the refit stage. The budgets are those of the default build, in which they
pass through ``otf_refit``.

Whole block
~~~~~~~~~~~

``make synth-top`` builds ``otf_top`` at full size with its default
parameters (32 columns, six workers, FIT_D0 = 1, HIT_DROP_REFIT = 1), every
module kept. The last run was stopped after 2 hours 48 minutes, before
technology mapping. The first coarse pass, whose SAT-based resource sharing
(``share``) alone took about 47 minutes, ended after about 90 minutes. The
second coarse pass spent another 60 minutes in ``share`` and was in memory
mapping when the run was stopped. Its memory stayed below 1 GB. That run mapped
its modules one by one, before the parallel mapping of Hierarchical units,
and has not been repeated with it. The worker alone now takes 34 minutes to
2 hours, depending on the load (see Hierarchical units).
The whole block has no result, and its timing is covered only by the unit runs
and the boundary budgets above. Note that ``share`` runs in both coarse passes
of a module-by-module run, and only the second one takes ``SYNTH_ARGS``, so
``-noshare`` there would shorten the run by about an hour at most.

Place and route
---------------

You start a unit layout with ``scripts/syn.sh pnr <unit>``, and ``make pnr`` runs
every unit in turn. After the flow's ``finish`` step, ``syn/signoff.tcl`` loads
the final database, extracts parasitics with the platform's RCX rules and
writes ``signoff.rpt``. The run passes only when that report ends with
``signoff: PASS``.

.. list-table:: Lines of ``signoff.rpt``
   :header-rows: 1

   * - Line
     - Passes when
   * - ``routed nets``
     - (count only)
   * - ``unrouted nets``
     - 0
   * - ``router DRC violations``
     - 0, taken from the router's metrics (``5_2_route.json``), or counted in
       ``5_route_drc.rpt`` when the metrics are missing. The check fails when
       neither exists.
   * - ``WC setup``, ``WC hold``, ``BC setup``, ``BC hold``
     - Worst slack of 0 ps or more

``scripts/syn.sh ports <unit>`` times the routed database again against the
current unit file, with parasitics extracted in the same way, and writes
``ports.rpt``. Each of its first lines gives a corner, a check and a group of
paths (all paths, from the inputs, to the outputs, between registers, and from
the inputs to flops, to RAM macros and to outputs) with the worst slack, the
number of failing endpoints and the ends of the worst path. The run passes when
these lines are followed by ``ports: PASS``, which needs every slack to be 0 ps
or more and the worst path of all to match the tool's own worst slack. The
worst paths follow.

The flow runs every step with ``NUM_CORES`` threads, or with one thread per
core when the variable is not set, so set it on a shared machine. The run is
stopped after ``PNR_TIMEOUT`` seconds. The script prints both at the start and
the elapsed time at the end, for example::

   NUM_CORES=3 PNR_TIMEOUT=6000 scripts/syn.sh pnr otf_hitstore

The detailed router is asked for its DRC report after every pass
(``DETAILED_ROUTE_ARGS``) instead of every fifth, so that a run that is stopped
still shows where its violations are. Note that the first pass writes none.
Setting ``DETAILED_ROUTE_ARGS`` replaces the arguments that the flow would
build itself, so ``syn/config.mk`` passes them again: the end iteration
(``DETAILED_ROUTE_END_ITERATION``, 64) always, and the seed, the via-in-pin
layers, the via generation and the PDN via repair when their variables are
set. None of the latter is set on ASAP7.

Layout settings
~~~~~~~~~~~~~~~

Each unit that is laid out sets its floorplan, placement and pin sides in
``syn/units/<unit>.mk``. The settings shared by every unit are defaults in
``syn/config.mk``.

.. list-table:: Layout settings
   :header-rows: 1

   * - Unit
     - ``CORE_UTILIZATION``
     - ``MACRO_PLACE_HALO``
     - M2 and M3 layer adjustment
     - Pin layers
   * - ``otf_ingress``, ``otf_egress``
     - 30
     - 5 5
     - 0.5, 0.35
     - M4, M5
   * - ``otf_hitstore``
     - 30
     - 5 5
     - 0.6, 0.35
     - M4, M5
   * - ``otf_hough`` (8 columns)
     - 25
     - 5 5
     - 0.5, 0.35
     - M4, M5
   * - ``otf_scan`` (8 columns), ``otf_select``
     - 30
     - (no macros)
     - 0.5, 0.35
     - M4, M5
   * - ``otf_cfg``
     - 30
     - (no macros)
     - 0.5, 0.35
     - M4 and M6, M5 and M7

.. list-table:: Settings shared by the units
   :header-rows: 1

   * - Setting
     - Value
   * - ``PLACE_DENSITY_LB_ADDON``
     - 0.20
   * - ``CELL_PAD_IN_SITES_GLOBAL_PLACEMENT``
     - 2
   * - ``CELL_PAD_IN_SITES_DETAIL_PLACEMENT``
     - 1
   * - ``FASTROUTE_TCL``
     - ``syn/fastroute.tcl``
   * - ``ROUTING_LAYER_ADJUSTMENT``
     - 0.25 on M2 to M7, before the M2 and M3 values of the unit
   * - Routing layers
     - M2 to M7 for signals, M4 to M7 for the clock (the platform's)
   * - ``IO_CONSTRAINTS``
     - ``syn/pins.tcl``, with the sides in ``OTF_PINS_LEFT``,
       ``OTF_PINS_RIGHT``, ``OTF_PINS_TOP`` and ``OTF_PINS_BOTTOM``

The first routing passes of ``otf_egress`` and ``otf_hitstore`` left three
quarters of their violations on M2 among the standard cells, mostly of the
end-of-line rules (see Layout results). An ASAP7 cell pin is a short M1 shape
that the router reaches with a via and an M2 stub, and the stubs of pins in
abutting cells end within the end-of-line keep-out of each other. The settings
act on that in three ways.

* Every cell keeps one free site on each side in detailed placement and two in
  global placement, so that pins of neighbouring cells lie at least two sites
  (108 nm) apart, beyond the M2 end-of-line rules.
* The placement density is set from the lower bound that the flow computes
  for the unit, padding included, plus a fifth of the remaining free space.
  The cells are then spread over most of the core instead of being packed to a
  fixed density, which leaves M2 tracks free around them. A fixed
  ``PLACE_DENSITY`` is not used, because the padding raises the lower bound
  by an amount that depends on the cell mix of each unit, and a fixed value
  could fall below it.
* Global routing may use only half of M2 (0.4 on ``otf_hitstore``, whose
  channels between macros carry the read and write buses) and 65 % of M3, so
  that the detailed router finds M2 free for pin access and M3 for the vias
  above it. The platform's script sets 0.25 on every layer, and its routes had
  no overflow on either unit, so the upper layers have room for what moves up.

The RAM macros keep a 5 um halo on every side. The fake macros bring all their
signal pins out on M4 along one edge (212 pins over 33.6 um on
``fakeregfile_128x64``), and the halo leaves every pin edge a channel of at
least 10 um to the next macro. Only 4 to 6 % of the violations were on M4, with a
5 um halo as with 2 um, so the halo is not what limits routing. The platform's
default halo of 10 um was tried at 40 % utilization, and the macro placer
stopped on both ``otf_egress`` and ``otf_hitstore`` because the standard cells
did not fit. The utilization counts the macros but not their halos. The Hough
array has 102 macros and gets a larger core (25 %).

The ports of each unit are placed on the side of the die that faces their
neighbour, in the order of the data path: upstream ports on the left,
downstream ports on the right, the bins of the Hough array on the top of the
scan, and the configuration, status and reset ports on the bottom. Ports that
are not named stay free. ``otf_cfg`` drives both configuration banks as
ports, about 7,600 pins, more than one layer per side can hold at its size
(the pin placer found 6,588 slots on M4 and M5 around the 160 um die of
``otf_egress``), so its pins use two layers in each direction and only its APB
ports are fixed.
``syn/pins.tcl`` fails when a unit file names a port that the unit does not
have.

The detailed router of ``otf_hitstore`` peaked at 16.7 GB with
``NUM_CORES=3``, and that of ``otf_egress`` at 11.8 GB. A run must stay under
20 GB, so it needs the machine to itself. Whether the new settings change the
router's memory is not known.

No unit has been taken through clock tree synthesis or routing on these
settings and constraints, and only ``otf_egress`` has been placed with them
(see Placement of ``otf_egress`` on the unit settings). The layout results
below were run with the earlier shared constraint file (625 ps on every port)
and the shared settings (``PLACE_DENSITY`` 0.60, no cell padding, the
platform's layer adjustment of 0.25 and free pin placement).

Placement of ``otf_egress`` on the unit settings
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``otf_egress`` was taken through the flow's ``place`` target (floorplan, macro
placement, power grid, pin placement, global and detailed placement) with its
unit constraints and settings, from its netlist of Synthesis results,
with ``NUM_CORES=2`` on the shared machine. Clock tree synthesis and routing
were not run. The figures come from the flow's logs and
``3_detailed_place.rpt``, and the layer settings from ``3_place.odb``. The run
had a minimum output delay of 0 ps, so the hold figures were taken again on
``3_place.odb`` with the final constraint file (-25 ps), which placement does
not depend on.

.. list-table:: Floorplan and placement of ``otf_egress``
   :header-rows: 1

   * - Item
     - Result
   * - Core area
     - 24,803 um2, effective utilization 0.301
   * - Pins
     - 226 on the left, 131 on the right and 66 on the bottom, as named in
       the unit file, of 6,588 slots on M4 and M5
   * - Layer adjustment stored for global routing
     - M2 0.5, M3 0.35, M4 to M7 0.25, signals on M2 to M7, clock on M4 to M7
   * - Placement density
     - Lower bound 0.40 with the padding, target 0.53, raised to 0.55 by the
       timing-driven placement
   * - Detailed placement
     - 0 padding violations, cell area 7690 um2 (31 %)
   * - Worst setup slack, WC
     - 137 ps (``slot_start_rec`` to ``u_egress.u_queue.entry_q``), no violation
   * - Hold before clock tree synthesis (ideal clocks)
     - 1066 endpoints at BC and 584 at WC, every one on a path from an input,
       worst -85 ps at BC (``ret_ret`` to ``ret_q``). The outputs meet hold
       with 31 ps at BC
   * - Time and memory
     - About 25 minutes, 13 of them in macro placement under a load average
       of about 22, peak 0.85 GB
   * - Power grid
     - 88 ``PDN-0110`` warnings (no via between M4 and M5 at a macro edge)

Before clock tree synthesis both ends of a port path have the same ideal
latency, so the hold checks of the current constraints give these same figures.
After it the inputs keep the 135 ps spread as skew at both corners (see Hold at
the ports), so they will need hold buffers at WC and BC. Whether the earlier
runs had the same power grid warnings is not known, because their logs were not
kept.

Layout results
~~~~~~~~~~~~~~

``otf_egress`` and ``otf_hitstore`` were run together with the constraints of
Clock latency and hold on inputs, each with ``NUM_CORES=3`` and a limit that
ended both runs at the same time, on a shared machine with a load average of
10 to 30. Both runs were interrupted once (``otf_egress`` in macro placement,
``otf_hitstore`` in power grid generation) and resumed from the last finished
step. The times are wall-clock times
of the steps on that machine. The hold slacks before global routing are
estimated from placement, and those after it from the global routes.

.. list-table:: Unit layouts
   :header-rows: 1

   * - Item
     - ``otf_egress``
     - ``otf_hitstore``
   * - Die (square side) and core area
     - 159.6 um, 24,803 um2
     - 212.5 um, 44,261 um2
   * - Cell area after placement
     - 7678 um2 (31 %)
     - 13,768 um2 (31 %)
   * - Clock skew after clock tree synthesis, WC
     - 71 ps
     - 250 ps
   * - Hold endpoints and worst hold slack before repair
     - 356, -109 ps (``out_tdata``)
     - 647, -133 ps (``rd_addr_q``)
   * - Hold buffers
     - 1371 in clock tree synthesis and 250 after global routing (+1.7 % area)
     - 1554 in clock tree synthesis, none after global routing (+0.8 % area)
   * - Worst setup slack after global routing, WC
     - 365 ps
     - 530 ps
   * - Worst hold slack after global routing
     - -0.5 ps
     - 2.9 ps
   * - Global routing overflow
     - 0 on every layer
     - 0 on every layer
   * - Routed nets
     - not reached
     - not reached
   * - Router DRC violations
     - not reached
     - 11,295 after the first pass
   * - WC and BC setup and hold on extracted parasitics
     - not reached
     - not reached
   * - Synthesis to the end of global routing
     - 57 min, of which about 20 min were lost in the interrupted macro placement
     - 45 min
   * - Detailed routing
     - stopped after 10 min of pin access
     - 55 min for the first pass (peak 16.7 GB), stopped by the limit at the
       start of the second
   * - Result
     - FAIL, not finished (detailed routing)
     - FAIL, not finished (detailed routing)

Both units now pass clock tree synthesis and global routing with setup and
hold met. Clock tree synthesis of ``otf_hitstore`` builds one tree for the 32
macros and one for its 1198 registers and leaves the registers up to 546 ps
behind the clock port and 250 ps behind the latest macro. Its balancing step
inserts no delay buffers, because it balances the two trees with ideal clocks,
a known limitation of the tool that leaves the macro tree early.

The ``otf_egress`` run was stopped in pin access of detailed routing, because
its router needs 10 to 12 GB (11.8 GB at the peak of the earlier run) and the
``otf_hitstore`` router had already reached 13.8 GB on the shared 24 GB
machine. Its earlier run, with ideal port clocks, 3328 hold buffers and a 5 um
halo, took 34 minutes for the first pass and left 6316 violations, three
quarters of them on M2 (end-of-line keep-out 2679, recheck 1016, end-of-line
spacing 470, shorts 398) and 266 on M4, the pin layer of the macros.

The first pass of ``otf_hitstore`` shows the same pattern. Of its 11,295
violations, 8233 (73 %) are on M2 (end-of-line keep-out 5061, shorts 1114,
end-of-line spacing 989, recheck 709, metal spacing 360) and 633 on M4. Two
units with different macros and cell mixes therefore fail in the same way, in
standard-cell pin access on M2, where the router is known to handle the ASAP7
end-of-line keep-out rule poorly. On other ASAP7 designs such counts fall to a
few tens within about twenty passes, so no routing setting was changed for
these runs. The unit files have changed them since (see Layout settings). No
report with locations exists yet, because neither run finished a second pass.
The next run of either unit needs several hours and about 17 GB for its router,
alone on the machine.

A later run of ``otf_egress`` with ``NUM_CORES=6`` and the same settings
reached detailed routing 75 minutes after it started, with no setup violation
and 250 hold buffers inserted after global routing. Its router was ended by the
kernel for lack of memory at 40 % of the first pass (9.6 GB), while other
builds shared the machine. Resumed from global routing, the first pass reached
80 % with 3,533 violations in 39 minutes at 10.7 GB, and the run was then
stopped so that the release checks could have the machine. No pass finished, so
this run also leaves no report with locations.

The first run of ``otf_ingress``, on the same shared settings and constraint
file with ``NUM_CORES=6`` on the shared machine, reached detailed routing after
1 hour 50 minutes: floorplan 5 minutes on a 190 x 190 um die, placement 20
minutes, clock tree synthesis 3 minutes and global routing 72 minutes, of which
36 minutes went into pin access and 29 minutes into timing repair. After global
routing no setup path failed. Hold repair found 494 endpoints, inserted 125
buffers and left 4 ps of hold violation (16.7 ps in total) on the ``lane_hit``
outputs, whose minimum output delay of the shared file was 0 ps. The first
pass of the router reached 30 % with 1,324 violations in 12 minutes at
12.8 GB and was then stopped, so that the synthesis of the worker could have
the memory. No pass finished, so this run leaves no report with locations
either.

The second run of ``otf_ingress`` is the first with a unit's own constraint
file (``syn/sdc/otf_ingress.sdc``) and layout settings (``syn/units/otf_ingress.mk``
and the M2 and M3 adjustments of ``syn/config.mk``). It ran with
``NUM_CORES=3`` beside a worker synthesis and was routed to the end in 74
minutes (``make pnr``, 4,438 s from synthesis to the final report).

.. list-table:: ``otf_ingress``, second run
   :header-rows: 1

   * - Item
     - Result
   * - Hold buffers
     - 562 in clock tree synthesis and 1,591 after global routing
   * - Worst hold slack at WC after global routing
     - 0.03 ps, from -41 ps on ``lane_hit``, ``ev_rec`` and ``stat``
   * - Router violations after each pass
     - 5,778, 518, 180, then 0
   * - Detailed routing
     - 49 minutes, peak 18.0 GB
   * - Routed nets, router DRC violations
     - 38,886 and 0
   * - WC setup and hold on extracted parasitics
     - 286.7 ps and 52.7 ps
   * - BC setup and hold on extracted parasitics
     - 513.2 ps and -179.7 ps
   * - Design area and utilization
     - 11,800 um2, 33.3 %
   * - Result
     - FAIL on BC hold only

The M2 settings cleared the router's violations in four passes, where the
earlier runs stalled at thousands in the first. The run fails only on hold at
BC, on outputs such as ``idle``. The output ports were checked against
``clk_io``, whose 400 ps source latency is the slow-corner insertion at both
corners, while the unit's own tree reaches its registers in about 135 ps at
BC. A register that launches through two buffers to ``idle`` at 245 ps is
therefore held against a capture at 425 ps. The neighbouring unit's tree is
just as fast at BC, so the check is pessimistic by about the difference
between the two corners' insertions, less the spread of 140 ps. The same
pessimism at WC (a tree of about 250 ps against 400 ps) is what the 1,591 hold
buffers after global routing pay for. Lowering the latency of ``clk_io`` in
the final timing alone moved the failure to the inputs (-10 ps at 275 ps and
-70 ps at 215 ps), because the inputs are launched by the same virtual clock.

The routed database was timed again with the current constraints (see Hold at
the ports) by ``scripts/syn.sh ports otf_ingress``. The same script
(``syn/port_timing.tcl``) was run on it with copies of the constraint files of
05ee2f7, named by ``OTF_SDC_DIR`` and ``SDC_FILE`` on the flow's make command
line, and gave the figures of ``signoff.rpt``. Both runs extract the parasitics
as ``signoff.rpt`` does.

.. list-table:: ``otf_ingress``, worst slack of the routed database (ps)
   :header-rows: 1

   * - Check
     - Paths
     - 05ee2f7, WC
     - 05ee2f7, BC
     - Current, WC
     - Current, BC
   * - Setup
     - From inputs
     - 286.7
     - 513.2
     - 286.7
     - 513.2
   * - Setup
     - To outputs
     - 543.5
     - 878.4
     - 543.5
     - 878.4
   * - Setup
     - Between registers
     - 1183.7
     - 1653.3
     - 1183.7
     - 1653.3
   * - Hold
     - From inputs
     - 103.5
     - 160.3
     - -81.1 (1,240 endpoints)
     - -123.9 (1,923 endpoints)
   * - Hold
     - To outputs
     - 52.9
     - -179.7 (494 endpoints)
     - 207.1
     - 85.4
   * - Hold
     - Between registers
     - 52.7
     - 19.5
     - 52.7
     - 19.5

Setup is unchanged. The outputs now meet hold at both corners, and the inputs
fail at both. At BC, 1,344 of the failing endpoints are write data pins of the
link FIFO macros, whose library hold time is 50 ps (``link_tdata`` to
``wdata_in``), and 579 are flops (``link_valid`` to ``stat``, worst -80 ps).
The earlier constraints in effect launched every input 260 ps after the clock
edge at both corners (the 400 ps of ``clk_io`` less the 140 ps hold
uncertainty), while the macro that captures ``link_tdata`` is clocked at 116 ps
at BC, so they hid these paths. The next layout of the unit will have to place
its hold buffers on the inputs.

Clock latency and hold on inputs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The layout runs of ``otf_egress`` and ``otf_hitstore`` above used the earlier
shared constraint file, in which the ports of every unit were timed against
``clk_io`` with one source latency of 400 ps, and ``clk`` carried the same
400 ps as an ideal network latency until clock tree synthesis. The unit files
then set the latency of each unit from the figures below, and took its spread
off the hold margin of every input as a hold uncertainty from ``clk_io`` to
``clk``. The second run of ``otf_ingress`` used them. The latency now serves
the setup budgets only, and the spread is the skew of the hold checks of the
inputs, which no longer depend on a latency (see Hold at the ports).

The latency of ``clk_io`` must be a source latency. Clock tree synthesis marks
every clock propagated, the virtual one included, and that removes an ideal
network latency. The first run with a port clock gave ``clk_io`` a network
latency, which was gone from ``4_cts.sdc``, and ``otf_egress`` again needed
3368 hold buffers (worst hold slack -293 ps at ``ret.ready``).

Before the change, every input was launched from the ideal clock edge with
50 ps of minimum input delay, and most of the hold repair of both units was
spent on paths from an input to its first register.

.. list-table:: Register clock latency after clock tree synthesis, ideal port clock (ps)
   :header-rows: 1

   * - Unit
     - WC
     - BC
     - Worst hold slack before repair
   * - ``otf_egress``
     - 349 to 379
     - 218 to 233
     - -284 (at ``ret.ready``)
   * - ``otf_hitstore``
     - 598
     - 443
     - -556 (at ``rd_addr_q``)

In ``otf_egress`` the repair then met hold with chains of more than ten
buffers on an input. In ``otf_hitstore`` most inputs go straight into a
register (``hs_addr`` into ``rd_addr_q``, for example), 1663 endpoints needed
up to 556 ps, and the repair reached the resizer's buffer limit and stopped
clock tree synthesis.

With 400 ps for both units and both corners, the outputs of ``otf_egress``,
whose output registers are among the earliest of its tree (217 ps at WC),
started hold repair at -109 ps (``out_tdata``). The inputs of
``otf_hitstore``, whose registers are clocked at up to 546 ps at WC, started at
-133 ps (``rd_addr_q``). Both were repaired with far fewer buffers than before
(see Layout results). The unit files set 360 ps for ``otf_egress`` and 550 ps
for ``otf_hitstore``, closer to their own trees, and the spread of each unit.

Gate-level start from X
~~~~~~~~~~~~~~~~~~~~~~~

``scripts/gate.sh <unit>`` simulates a unit netlist in Icarus Verilog, and
``make gate`` runs every unit that has a testbench in ``dv/gate``. The script
takes ``6_final.v`` when a layout exists and ``1_2_yosys.v`` otherwise, and
``scripts/gate.sh <unit> synth`` or ``final`` chooses one. The standard cells
come from the platform's Verilog models (``platforms/asap7/verilog/stdcell``
under ``FLOW_HOME``, RVT, with ``empty.v`` for the physical-only cells), and the
macros from ``syn/models``. The script fails when Icarus, ``FLOW_HOME``, a cell
model, the netlist or the testbench is missing.

Nothing in the netlist or the macro models has an initial value, so every flop
and every macro word starts at X. The testbench holds ``rst_n`` (and
``presetn`` for ``otf_cfg``) low for 16 cycles at 480 MHz, keeps every upstream
handshake idle, releases the resets and then samples the control outputs at
every falling edge for 32 cycles (160 for ``otf_hough``). Any bit that is X or
Z fails the run. For ``otf_cfg`` the testbench also raises ``apb_rst_done`` and ``dp_rst_done`` two
cycles after the resets, as the reset trees of the top level do.

.. list-table:: Control outputs checked
   :header-rows: 1

   * - Unit
     - Outputs
   * - ``otf_egress``
     - ``slot_start_ready``, ``slot_start_drop``, ``slot_done_ready``,
       ``ret_ready``, ``out_valid``, ``stat``, ``idle``
   * - ``otf_ingress``
     - ``lane_valid``, ``lane_eoe``, ``ev_valid``, ``stat``, ``idle``
   * - ``otf_cfg``
     - ``pready``, ``pslverr``, ``cfg_enable``, ``cfg_active_bank``,
       ``cfg_bank``, ``geotab_req``
   * - ``otf_select``
     - ``track_ready``, ``ret_valid``, ``stat``
   * - ``otf_scan``
     - ``ev_ready``, ``bin_rd_en``, ``bin_clr_en``, ``hs_en``,
       ``fill_release_valid``, ``slot_start_valid``, ``slot_done_valid``,
       ``cand_valid``, ``stat``, ``idle``
   * - ``otf_hough``
     - ``fill_hold``, ``fill_ready``, ``bin_fill_done``, ``bin_fill_buf``,
       ``bin_fill_bin_full``, ``stat``, ``idle``
   * - ``otf_geom``
     - ``geotab_rvalid``, ``geo_valid``, ``geo_eoe``, ``idle``
   * - ``otf_kfsched``
     - ``cand_ready``, ``kf_req_valid`` (six lanes), ``track_valid``, ``idle``
   * - ``otf_refit``
     - ``track_in_ready``, ``track_out_valid``, ``refit_valid``, the
       ``refit`` and ``drop_layer`` fields of ``refit_cmd``, ``stat``,
       ``idle``
   * - ``otf_kfupd``
     - ``kf_res_valid``

Two bits of ``stat`` (``event_in_bank`` and ``event_out_bank``) are left out.
They select the bank of a pulse and are only read together with it, and
``otf_egress`` drives ``event_out_bank`` from a data register that is not reset.
The first run found this bit at X, which is how the exclusion was chosen.
``lane_hbuf`` and ``lane_bank`` qualify ``lane_valid`` in the same way. The
``otf_cfg`` check includes both configuration banks, because the power-on reset
loads them with the register reset values. The ``otf_select`` testbench drives
the radius and cut fields of both banks with the same values, and leaves out
``ret_ret`` with its ``accept`` bit. That word is read from the retirement FIFO,
which is not reset, and ``otf_egress`` only takes it together with
``ret_valid``. ``otf_hitstore`` has no control output and has no testbench.

The ``otf_scan`` testbench takes the 8-column netlist, the size at which the
unit is laid out, and stops when ``bin_rd_data`` has another width. Both banks
of ``cfg_majority`` are held at their reset value of 5. The outputs that
travel with an enable or a valid are not checked. The buffer selects, the bin
rows and the hitstore addresses are registers without reset, ``slot_start_rec``
carries the bin-full flag of the held event, and the ``slot_done`` fields and
``cand_beat`` are read from queue entries that are not reset. Each is read only
together with its own enable or valid. The unit drives no bank bit in
``stat``, so ``stat`` is checked whole. A probe that no make target repeats
found every left-out output at X after reset, except ``bin_rd_row``, which is
loaded from the reset sweep row.

The ``otf_hough`` testbench also takes the 8-column netlist and stops on
another width of ``bin_rd_data``. It sends no hits and leaves the bins unread
and uncleared. The unit has no configuration input, and ``stat`` is checked
whole. ``bin_rd_data`` is left out, because each cell selects it from its two
bin memories with ``rd_hbuf_q``, a register without reset that loads only with
``bin_rd_en``, and the scan takes the word only in the cycle after its own
``bin_rd_en``. The reset clear of both bin buffers holds ``fill_ready`` and ``idle`` low
for 66 cycles, so this testbench checks for 160 cycles instead of the default
32 (``OTF_GATE_CHECK_CYCLES``). A probe that no make target repeats found both
outputs high from the 68th falling edge after reset and ``bin_rd_data`` at X
from the first cycle.

The ``otf_geom`` testbench holds both banks of the geometry settings at their
power-on values and leaves every block of the module table unowned, as
``otf_cfg`` does after reset (``NoLayer``). The unit has no ``stat`` output.
``geotab_rdata`` is not checked, because it is a register without reset that
``otf_cfg`` reads only with ``geotab_rvalid``. ``geo_idx``, ``geo_pos`` and
``geo_ht`` (``win_valid`` included) leave delay lines without reset and are
read only with ``geo_valid``. ``geo_hbuf`` leaves such a line as well and is
read only with ``geo_valid`` or ``geo_eoe``. A probe of the same kind found
all five left-out outputs at X in the first cycle after reset.

The ``otf_kfsched`` netlist keeps every module (96 modules, see Hierarchical
units), and Icarus reads it as written, with ``otf_syn_kfsched`` at the top and
escaped names for the others. The check compiled and ran in 97 s with a peak of
4.1 GB. Both banks of ``cfg_seed_cov`` are held at their reset value
(``27'h1000000`` for each parameter). ``cand_beat`` is held at 0, because
``cand_ready`` follows the header bit of the offered beat also while
``cand_valid`` is low. With the header bit at 0, ``cand_ready`` is checked like
any other ready. The testbench leaves out ``kf_req`` and ``track_trk`` with
every flag in them. Each lane registers ``kf_req`` without reset and the worker
reads it only together with ``kf_req_valid``, and ``track_trk`` is read from
the output FIFO, whose words are not reset and which is only taken with
``track_valid``.

The ``otf_refit`` netlist keeps every module of the unit (see Hierarchical
units), and Icarus reads all 88 of them as the flow writes them. Both banks
are driven with their power-on radius, chi-square cuts and hit variances,
because the accepted ranges of the radius and the variances exclude zero, and
the scattering tables are held at zero. ``track_out_trk`` and the ``lane`` and
``entry`` fields of ``refit_cmd`` are not checked. The track word is read from
the queue RAM, which is not reset, and ``otf_select`` takes it only with
``track_out_valid``. The command register has no reset and loads ``lane`` and
``entry`` from the release FIFO, which is not reset either, and the scheduler
takes them only with ``refit_valid``. The ``refit`` flag and ``drop_layer`` are
checked, because the same register loads them with zero while no ranking
finishes. The unit drives only the ``refit`` bit of ``stat``, so ``stat`` is
checked whole. A probe that no make target repeats found ``track_out_trk``,
``lane`` and ``entry`` at X after reset.

The ``otf_kfupd`` netlist keeps every module as well, and Icarus reads all 343
of them as the flow writes them. The check compiled and ran in 162 s with a
peak of 9.1 GB, most of it in the compile. No request is sent. Both banks
take their power-on radius and hit variances, because the accepted ranges of
both exclude zero, and the scattering tables are held at zero. The worker has
one control output, ``kf_res_valid``. ``kf_res`` is left out with the ``sat``
flag in it, because the tag and the state leave delay lines and hold RAMs
without reset, and each scheduler lane takes the word only with
``kf_res_valid``. The pipeline is 42 stages long, but the default 32 cycles
are enough, because ``kf_res_valid`` is the last bit of ``valid_q``, a shift
register that the synchronous reset clears in every stage. A probe that no
make target repeats found 640 of the 645 bits of ``kf_res``, the whole tag
among them, at X in the first cycle after reset.

.. list-table:: Gate-level reset checks
   :header-rows: 1

   * - Unit
     - Netlist
     - Result
   * - ``otf_egress``
     - ``1_2_yosys.v`` of Synthesis results
     - PASS
   * - ``otf_ingress``
     - ``1_2_yosys.v`` of Synthesis results
     - PASS
   * - ``otf_ingress``
     - ``6_final.v`` of its second layout, with 2,153 hold buffers
       (``scripts/gate.sh otf_ingress final``)
     - PASS
   * - ``otf_cfg``
     - ``1_2_yosys.v`` of Synthesis results
     - PASS (64,484 cells)
   * - ``otf_select``
     - ``1_2_yosys.v`` of Synthesis results
     - PASS (69,885 cells)
   * - ``otf_scan``
     - ``1_2_yosys.v`` of Synthesis results at 8 columns
     - PASS (88,723 cells)
   * - ``otf_hough``
     - ``1_2_yosys.v`` of Synthesis results at 8 columns
     - PASS (94,849 cells)
   * - ``otf_geom``
     - ``1_2_yosys.v`` of Synthesis results
     - PASS (166,586 cells)
   * - ``otf_kfsched``
     - ``1_2_yosys.v`` of Synthesis results
     - PASS (388,517 cells)
   * - ``otf_refit``
     - ``1_2_yosys.v`` of Synthesis results, every module kept
     - PASS (203,222 cells)
   * - ``otf_kfupd``
     - ``1_2_yosys.v`` of Synthesis results, every module kept
     - PASS (873,722 cells)

To confirm that the check can fail, a copy of the ``otf_egress`` netlist with
its ``rst_n`` input replaced by a constant 1 was simulated. Five of the seven
outputs were reported at X in the first cycle after reset. The same change to
the ``otf_select`` netlist left all three of its outputs at X in the first
cycle (two bits of ``stat``). On ``otf_scan`` it reported eight of its ten
outputs at X in the first cycle, and only ``ev_ready`` and
``slot_start_valid`` stayed known with ``ev_valid`` low. On ``otf_hough``
all seven outputs were at X in the first cycle. The tied copy of the
``otf_geom`` netlist had ``geo_valid``, ``geo_eoe`` and ``idle`` at X in the
first cycle, and only ``geotab_rvalid`` stayed known, because its two-stage
pipe had been filled from the idle ``geotab_req`` during reset.
The tied ``otf_kfsched`` netlist reported ``kf_req_valid`` (all six bits),
``track_valid`` and ``idle`` at X in the first cycle. ``cand_ready`` stayed
known, because the flop behind it (``run_q`` in ``otf_kfsched_admit``) loads 1
at every edge once ``rst_n`` is high, whatever its start value.
The same change to the ``otf_refit`` netlist left all seven of its checked
outputs at X in the first cycle. In the tied copy of the ``otf_kfupd``
netlist, ``kf_res_valid`` was at X in the first cycle.

Gate-level top-level test
~~~~~~~~~~~~~~~~~~~~~~~~~

``make gate-top`` (``scripts/gate_top.sh``) synthesizes a reduced build of
``otf_top`` to a gate netlist and runs the top-level ``smoke`` case on it with
the unchanged top-level testbench in Verilator. The testbench compares every
output word and every APB read with the vectors written by the model, so the
case passes only when the netlist gives the same track words as the model.
Icarus is not used at this size, and the start from X stays on the unit
netlists (see Gate-level start from X).

.. list-table:: Reduced build
   :header-rows: 1

   * - Parameter
     - Value
   * - ``FIT_D0``, ``HIT_DROP_REFIT``
     - 0 and 0, the shipped four-parameter build without the refit stage
   * - ``NUM_WORKERS``
     - 1
   * - ``NUM_ENTRIES``
     - 64
   * - ``NUM_COLS``, ``NUM_LINKS``, ``NUM_ROWS``, ``NUM_EVENTS``
     - Full size (32, 12, 64, 4)

The model writes the track words of the four-parameter build, and the worker
count and the scheduler size change only when a candidate is fitted, not what
is fitted. The one field that does change is the worker count in the
``BUILD`` register, so ``dv/gate/gate_top_build.py`` rewrites that field in the
expected ``BUILD`` read and keeps the other fields from the model. A case that
runs out of entries or workers would drop an event, and the testbench checks
the drop flag of every trailer, so such a case fails instead of passing with
fewer words. The RTL of the reduced build (``otf_top`` with these parameters)
passed ``smoke`` in 15,171 cycles with every checker bound and no event
dropped, in a run that no make target repeats. Note that the default 256
entries are not kept, because the age matrix of a single 256-entry lane held
Yosys in process pruning for more than 15 minutes.

The netlist is made by Yosys alone, not by the ASAP7 flow. It is read with
``read_slang`` (the same options as the flow, plus ``--unroll-limit=20000``),
every module is kept, and ``syn/gate_top.ys`` runs ``synth -noshare -noabc``,
so the cells are the Yosys internal gates (``$_AND_``, ``$_MUX_``, ``$_DFF_P_``
and so on) written out by ``write_verilog``. The RAM wrappers are built with
``OTF_ASAP7_MACROS``, the five macros stay black boxes, and the simulation takes
them from ``syn/models``. No initial value is kept in the netlist. The
testbench starts every flop and macro word from random values
(``+verilator+rand+reset+2``), so the case would fail if the netlist relied on
a power-up value.

.. list-table:: Modes of ``scripts/gate_top.sh``
   :header-rows: 1

   * - Mode
     - Steps
   * - ``all`` (default, ``make gate-top``)
     - Synthesis, vectors, Verilator build, simulation
   * - ``synth``
     - Synthesis only, to ``build-gatetop/netlist/otf_top_netlist.v``
   * - ``sim``
     - Vectors, build and simulation on an existing netlist

``GATE_TOP_CASE`` selects another top-level case, ``NPROC`` the number of
compile jobs (default 2) and ``GATE_TOP_MEMORY_KB`` the virtual memory limit
of every step (default 12,000,000 KB). The script prints the time and the peak
memory of every step and ends with ``gate-top: PASS`` or a ``FAIL`` line and a
non-zero exit code. It fails when a tool, a source file, a macro model or the
netlist is missing, when a step fails, or when the case fails.

The results below are from one run of each step on a shared machine under
heavy load, so the times are wall-clock times under that load. The netlist
was first made with the same Yosys commands outside the script, and a later run of the
``synth`` mode (26.5 minutes, 3.7 GB) wrote the same file byte for byte. The
Verilator build was resumed once after 2 minutes of compiling, and the
compile time below includes both parts. The netlist passes ``smoke`` with the
same 28 output words and the same trailer cycles (11,525, 11,751 and 11,999)
as the RTL of the reduced build.

.. list-table:: Gate-level top-level test
   :header-rows: 1

   * - Step
     - Wall time
     - Peak memory
     - Result
   * - Synthesis (Yosys 0.69)
     - 39 min (53 % of one core)
     - 3.8 GB
     - 1,522,100 cells, 560 of them macros
   * - Verilator 5.052
     - 23.6 min
     - 9.6 GB
     - 714 C++ files, 1.2 GB
   * - C++ compile (gcc 12, 2 jobs)
     - 52 min
     - 4.8 GB
     - 714 objects
   * - ``smoke`` (FIT_D0 = 0, HIT_DROP_REFIT = 0)
     - 113 s
     - 75 MB
     - PASS, 15,171 cycles at 134 cycles per second

These figures come from the RTL as it was before the worker's narrow arithmetic with the carried r-z minor,
the scheduler's lane choice by remaining work and geom's step clamp. On the RTL of this release,
``make gate-top`` ran to the end beside other jobs (``NPROC=3``, at low priority) and passed.

.. list-table:: Gate-level top-level test on the release
   :header-rows: 1

   * - Step
     - Wall time
     - Peak memory
     - Result
   * - Synthesis
     - 743 s
     - 4.1 GB
     - 1,619,411 cells
   * - Verilator
     - 1,186 s
     - 10.2 GB
     -
   * - C++ compile (3 jobs)
     - 1,172 s
     - 3.0 GB
     -
   * - ``smoke``
     - 71 s
     - 80 MB
     - PASS, the same 28 words and 15,171 cycles as before, with the trailers at cycles 11,523, 11,748
       and 11,987

Each C++ file takes about 10 s with the precompiled header of the model
class, which declares every net of the netlist. Without that header one file
took 160 s at both ``-O0`` and ``-O1``, so the time goes into the
declarations, and a lower optimization level does not shorten the build.

The worker accounts for 698,351 cells, the Hough array for 269,578, geom for
209,565, select for 120,987, the scheduler for 84,837 and the scan for 68,812.
The other units together have fewer than 70,000. Note that Verilator needs
almost 10 GB, so you should not start the test beside other large jobs.

The same build was also synthesized to ASAP7 cells with the flow's
synthesis step (``syn/gate_top.mk``, which adds the reduced parameters, the
unroll limit and ``SYNTH_ARGS`` = ``-noabc -noshare`` to the whole-block
settings of ``syn/config.mk``). That run was stopped by the kernel's
out-of-memory killer after 33 minutes at 4.7 GB, while other runs shared the
machine. It was still in the generic optimization that follows the first
coarse mapping, before any ASAP7 cell was chosen. The run has not been
repeated, and no ASAP7 netlist of the top has been simulated.

Not run
-------

The following checks were not run:

* Synthesis of the whole block to a result (see Whole block).
* A layout that passes ``signoff.rpt``. ``otf_ingress`` was routed to the end
  with its own constraints and settings and fails hold at BC on its outputs.
  Timed with the current constraints, it meets hold on its outputs and fails it
  on its inputs at both corners (see Layout results). ``otf_egress`` was
  stopped in the first pass of detailed routing and ``otf_hitstore`` after it,
  on the earlier shared constraints and settings. ``otf_select``, ``otf_cfg``,
  ``otf_scan`` and ``otf_hough`` have not been laid out.
* Sign-off timing on extracted parasitics of any unit other than
  ``otf_ingress``.
* The start from X on a netlist after layout of any unit other than
  ``otf_ingress``.
* A top-level test on a netlist of the whole block at full size, because no
  such netlist exists (see Whole block). The top-level test runs on a generic
  Yosys netlist of a reduced build (see Gate-level top-level test), not on
  ASAP7 cells, and only the ``smoke`` case was run on it. A complete
  ``make gate-top`` from synthesis to the result was not run in one go.
