Implementation
==============

Otoro-TF is implemented on ASAP7 with the stock OpenROAD flow scripts, one unit at a time, at the single
480 MHz clock (2083 ps). Every unit is synthesized and timed from one flow configuration
(``syn/config.mk``), which includes the unit's own settings (``syn/units/<unit>.mk``) and takes the unit's
own constraints (``syn/sdc/<unit>.sdc``). The Hough array and the scan are synthesized at 32 columns, the
size of the full build, and at 8 columns, the size used for layout. Every other unit is built with the
parameters of the full build (FIT_D0 = 1, six workers). The whole block (``otf_top``) has a full-size run of
its own.

Several units alone exceed 40,000 cells, so layout runs unit by unit. Each unit is built through a thin
wrapper (``syn/wrappers/otf_syn_<unit>.sv``) that turns its SystemVerilog interfaces into flat ports. A unit
that reads the configuration banks sees only the bank fields it uses as ports, and the wrapper ties the other
fields to zero.

Running the flow
----------------

You need the OpenROAD flow scripts with the ASAP7 platform, and ``FLOW_HOME`` must point to their ``flow``
folder. Every run writes to ``build/syn/<unit>``.

.. csv-table:: Entry points
   :header: "Command", "Result"
   :widths: 40, 60

   ``scripts/syn.sh synth <unit>``, "Synthesis, then slow-corner timing of the netlist (``timing.rpt``, ``summary.txt``)"
   ``NUM_COLS=32 scripts/syn.sh synth otf_hough``, "The same at another column count for the Hough array or the scan, in ``build/syn/<unit>_<columns>``"
   ``scripts/syn.sh synth all`` (``make synth``), "The same for all thirteen units in turn, the Hough array and the scan at 8 and 32 columns"
   ``scripts/syn.sh time <unit>``, Slow-corner timing of a finished synthesis run alone
   ``make synth-top``, Synthesis and timing of the whole block at full size (``scripts/syn.sh synth otf_top``)
   ``scripts/syn.sh pnr <unit>`` (``make pnr`` for every laid-out unit), "The whole flow to a routed and finished block, then the checks in ``signoff.rpt``"
   ``make pnr-report``, One row per unit from the ``signoff.rpt`` files already written
   ``scripts/syn.sh ports <unit>``, Setup and hold of the routed block at WC and BC against the current unit file (``ports.rpt``)
   ``scripts/syn.sh eco <unit>``, "Hold repair of the routed block on extracted parasitics, with only the changed nets routed again, then the checks of ``signoff.rpt`` and ``ports.rpt`` on the result (see Hold repair after routing)"
   ``scripts/check_budgets.py`` (first step of ``make elab``), "Port budgets of every constraint file against the wrapper, the layout settings and the path budget table, without the flow (see Budget check)"
   ``scripts/gate.sh <unit>`` (``make gate``), "Start from X of a unit netlist in Icarus (Gate-level checks, Start from X)"
   ``scripts/gate_top.sh`` (``make gate-top``), "Top case ``smoke`` on a gate netlist of a reduced build (Gate-level checks, Top-level test on a netlist)"

``<unit>`` is one of ``otf_ingress``, ``otf_geom``, ``otf_hitstore``, ``otf_hough``, ``otf_scan``,
``otf_kfupd``, ``otf_kfsched``, ``otf_refit``, ``otf_select``, ``otf_egress``, ``otf_pvfind`` and ``otf_cfg``.
``NUM_COLS`` (default 8) applies to ``otf_hough`` and ``otf_scan`` only, and the 8-column runs keep the folder
``build/syn/<unit>`` that layout and the gate-level checks use.

The script prints one line per step and ends with a ``FAIL`` line and a non-zero exit code when a step fails,
times out or leaves no result. The last line of a synthesis run gives the cells, the RAM macros, the area and
the worst setup slack, with the worst slack from the inputs and to the outputs in parentheses.
``SYNTH_TIMEOUT`` (default 3600 s), ``STA_TIMEOUT`` (default 3600 s) and ``PNR_TIMEOUT`` (default 14400 s)
bound each step. Besides the three slacks, ``timing.rpt`` lists the ten worst paths with a distinct start and
end, the worst path of each path group, and the worst paths from an input and to an output. A register that
Yosys has merged or renamed is listed by its cell name (such as ``_153883_``).

Flow settings
-------------

.. csv-table:: Flow configuration
   :header: "Setting", "Value"
   :widths: 30, 70

   HDL front end, "slang (``SYNTH_HDL_FRONTEND``), all files of ``rtl/otf.f`` plus the wrapper"
   ``SYNTH_ARGS``, ``-noabc`` (the flow maps with its own ABC pass afterwards)
   Define, "``OTF_ASAP7_MACROS``, so the RAM wrappers instantiate macros"
   Macros, "``fakeregfile_32x46``, ``fakeregfile_64x64``, ``fakeregfile_128x64``, ``fakeram7_128x64``, ``fakeram_256x128``"
   Corners, "WC for optimization (``CORNER``), WC and BC for analysis (``CORNERS``)"
   ``ADDER_MAP_FILE``, empty
   ``GDS_ALLOW_EMPTY``, ``fake.*`` (the macros have no layout)
   ``SYNTH_MEMORY_MAX_BITS``, "8192 for ``otf_cfg``, ``otf_select``, ``otf_pvfind`` and ``otf_top``"
   Hierarchy, "Flattened, except in ``otf_kfsched``, ``otf_kfupd``, ``otf_refit`` and ``otf_top``, which keep every module (``SYNTH_HIERARCHICAL`` = 1, ``SYNTH_MINIMUM_KEEP_SIZE`` = 0)"
   Floorplan and routing, Set per unit (see Layout settings)

The flow fails when an inferred memory above 4096 bits is left to flops. The two configuration banks of
``otf_cfg`` are read whole every cycle, so they must be flops, and the flow sees them as one 2 x 3784 array.
The limit is raised for that unit and for the whole block, and also for ``otf_select``, whose retirement FIFO
stays in flops (Worst paths), and for ``otf_pvfind``, whose reciprocal table of 256 entries of 17 bits is
mapped to logic.

The flow treats the macros as black boxes from their liberty views. ``syn/models`` holds simulation models of
the five macros (one-cycle read, old data on a read of the address being written) for netlist simulation.

Constraints
-----------

Every unit has its own constraint file, ``syn/sdc/<unit>.sdc``, and the whole block has
``syn/sdc/otf_top.sdc``. Each file sets the clock insertion of its unit, sources the shared clock file
``syn/sdc/otf_clock.sdc`` and gives every port a maximum delay from the budget of its connection (see Paths
between units). The budget procedures of the clock file (``input_budget`` and ``output_budget``) take port
names and fail on a name that the unit does not have. Every file ends with ``check_budgets``, which fails when
a port other than ``clk`` has been left without a budget, so the flow stops at the first step that reads the
file.

.. csv-table:: Shared constraints (``syn/sdc/otf_clock.sdc``)
   :header: "Item", "Value"
   :widths: 30, 70

   Clock ``clk``, "2083 ps, on port ``clk``"
   Port clock ``clk_io``, "2083 ps, virtual, with the unit's clock insertion as source latency, for the maximum port delays"
   Minimum input delay, 25 ps after the clock edge
   Minimum output delay, "-25 ps, the negative of the minimum input delay"
   Hold check of an input, "On the data path alone, against the unit's insertion spread (``set_min_delay -ignore_clock_latency``)"
   Hold check of an output, "On the data path alone, against 0 ps"

The maximum delay of every input and output is timed against ``clk_io``, resets included. The resets are
synchronous and come from a leaf register of the reset tree, so they are data inputs of the unit. Their nets
are not buffered before placement, so the synthesis-stage report (``syn/sta_synth.tcl``) leaves out the paths
from ``rst_n`` and ``presetn``. Placement and every later stage time all ports. Paths inside a unit see only
``clk`` and keep the full period.

The minimum input delay stands for the fastest clock-to-output of a neighbouring register at the fast corner
plus a short wire. Every output must hold at least that long after the clock, because the receiving unit's
hold checks assume it.

Clock insertion
~~~~~~~~~~~~~~~

The registers that launch the inputs of a unit and capture its outputs sit in the neighbouring units, which
the top-level tree balances with this one. ``clk_io`` therefore carries, as a source latency, the insertion
delay that the unit's tree is expected to have at WC after clock tree synthesis, and the maximum port delays
count from it. Until clock tree synthesis ``clk`` carries the same figure as an ideal network latency, and
after it ``clk`` is propagated through the unit's own tree. The latency of ``clk_io`` must be a source
latency, because clock tree synthesis marks every clock propagated, the virtual one included, and that
removes an ideal network latency.

.. csv-table:: Clock insertion per unit (ps)
   :header: "Unit", "Insertion (WC)", "Spread to BC", "Basis"
   :widths: 22, 12, 12, 54

   ``otf_egress``, 360, 135, Its registers were clocked 349 to 379 ps after the port at WC and 218 to 233 ps at BC in its layouts
   ``otf_hitstore``, 550, 155, "Its registers were clocked up to 546 ps after the port at WC in the last layout, and at 598 (WC) and 443 ps (BC) in the one before"
   Every other unit and ``otf_top``, 400, 140, "Assumed. The figure lies within the 350 to 600 ps of the two units laid out, and the spread is 35 % of it, between the 37 % of ``otf_egress`` and the 26 % of ``otf_hitstore``"

Hold at the ports
~~~~~~~~~~~~~~~~~

A latency for the neighbouring registers cannot serve hold, because the unit's tree is faster at BC than at
WC while the flow times both corners from one constraint file. Every port therefore has a minimum delay with
``-ignore_clock_latency``, which removes the clock latency at both ends of its paths, so the hold check depends
only on the cells and wires of each corner. It is the same check before and after clock tree synthesis.

The check assumes that the top-level tree clocks every register of a neighbouring unit within the unit's
insertion spread of the register at this end of the path, at WC and at BC alike. The receiving end of a
connection takes that skew. A path from an input must therefore take at least the spread plus the hold time
of its register or macro, of which the 25 ps of the minimum input delay count at both corners. An output
must only hold 25 ps after its own clock. Each path between two units is then checked once with the whole
skew.

The setup budgets do not depend on these checks. ``scripts/syn.sh time otf_ingress`` gave the same report
with the current and the earlier constraints on an earlier netlist of the unit (worst setup slack 679 ps,
input side 688 ps, output side 679 ps). Note that the script reads the constraints that the flow wrote at synthesis (``1_synth.sdc``), so
that file must be written again from the current unit file before such a run.

Port budgets
~~~~~~~~~~~~

A path from a register in unit A to a register in unit B has three parts: the logic of A from its clock to
its port, the wire between the units, and the logic of B from its port to the register, setup included. Each
connection splits the period into a share for A, a wire allowance and a share for B. The maximum input delay
of the port of B is A's share plus the wire, and the maximum output delay of the port of A is the wire plus
B's share. Because the shares and the wire add up to 2083 ps, a path between two units meets the clock at the
top level when each unit meets its own constraints.

The wire allowance is 50 ps. The status and idle flags pass through the top-level gates that combine them for
``otf_cfg``, so their connection allows 100 ps.

Each share starts from what the unit's logic needed on that side in synthesis runs with 625 ps on every port,
which is 2083 - 625 - the slack of that side. The margin left after both needs and the wire is split evenly,
and a port with several receivers takes the most demanding one. The worst path of a side stands for every
port of that side, except between the scan, the scheduler and the refit stage, which take the needs of their
own ports.

The sideband unit has no run with 625 ps on every port. It sits between egress and the vertex finder and takes
the budgets of that connection on both of its sides, and those of the link registers for its receive links.

Budget check
~~~~~~~~~~~~

``scripts/check_budgets.py`` checks the constraint files without the flow, and ``make elab`` runs it first. It
lists the ports of every wrapper and of ``otf_top`` with slang, and runs each constraint file in tclsh with
stand-ins for the SDC commands, which record the delays that the budget procedures set. The check fails when
any of the following holds:

* A port other than ``clk`` has no budget, or an input has an output budget or the reverse.
* A unit file names a port in ``OTF_PINS_LEFT``, ``OTF_PINS_RIGHT``, ``OTF_PINS_TOP`` or ``OTF_PINS_BOTTOM``
  that its wrapper does not have.
* A row of the path budget table (see Paths between units) does not add up, or its output or input delay
  differs from that of a port it names in the constraint file of either end.
* A file, a port list or a table row cannot be read, or slang or tclsh is missing.

It prints a line per unit and per fault, and ends with ``budgets: clean`` or ``budgets: FAIL``. The procedure
``check_budgets`` at the end of every constraint file makes the same port check in the flow, where it skips
the supply pins (``VDD``, ``VSS``) that a routed database adds.

Paths between units
-------------------

The table gives the budget of every connection of ``otf_top``. The scan enters with its 32-column run, the
size of ``otf_top``, and the Hough array with its 8-column run. In every row the driver's share, the wire and
the receiver's share add up to 2083 ps, so the output delay at the driver and the input delay at the receiver
add up to 2133 ps, or 2183 ps with the 100 ps wire of the status flags. Where the two ends name a port
differently, the Ports column gives the driver's name and then, after "to", the receiver's. The budgets are
those of the default build, in which the scheduler's tracks pass through ``otf_refit`` on their way to
``otf_select``.

.. csv-table:: Path budgets between units (ps)
   :header: "From", "To", "Ports", "Needs (driver, receiver)", "Shares (driver, receiver)", "Output delay at driver", "Input delay at receiver"
   :widths: 13, 13, 26, 14, 12, 11, 11

   ``otf_cfg``, Every unit that reads the banks, "``cfg_enable``, ``cfg_active_bank``, ``cfg_bank``, ``cfg_blk_layer`` to ``cfg_*``", "652, 1316 (``otf_kfsched``)", "684, 1349", 1399, 734
   ``otf_cfg``, ``otf_geom``, "``geotab_req``, ``geotab_we``, ``geotab_addr``, ``geotab_wdata``", "652, 879", "903, 1130", 1180, 953
   ``otf_geom``, ``otf_cfg``, "``geotab_rvalid``, ``geotab_rdata``", "438, 652", "909, 1124", 1174, 959
   Every unit with status, ``otf_cfg``, "``stat``, ``idle`` to ``cfg_stat``, ``cfg_dp_idle`` (100 ps wire)", "940 (``otf_kfsched``), 652", "1135, 848", 948, 1235
   ``otf_ingress``, ``otf_geom``, ``lane_*``, "459, 879", "806, 1227", 1277, 856
   ``otf_ingress``, ``otf_scan``, "``ev_valid``, ``ev_rec``", "459, 717", "887, 1146", 1196, 937
   ``otf_scan``, ``otf_ingress``, "``ev_ready``, ``fill_release_*``", "717, 601", "1074, 959", 1009, 1124
   ``otf_hough``, ``otf_ingress``, "``fill_hold``, ``fill_ready``", "348, 601", "890, 1143", 1193, 940
   ``otf_geom``, "``otf_hitstore``, ``otf_hough``", ``geo_*``, "438, 459 (``otf_hough``)", "1006, 1027", 1077, 1056
   ``otf_hough``, ``otf_scan``, "``bin_fill_*``, ``bin_rd_data``", "348, 717", "832, 1201", 1251, 882
   ``otf_scan``, ``otf_hough``, "``bin_rd_en``, ``bin_rd_buf``, ``bin_rd_row``, ``bin_clr_*``", "717, 459", "1145, 888", 938, 1195
   ``otf_scan``, ``otf_hitstore``, "``hs_en``, ``hs_hbuf``, ``hs_addr``", "717, 392", "1179, 854", 904, 1229
   ``otf_hitstore``, ``otf_scan``, ``hs_data``, "350, 717", "833, 1200", 1250, 883
   ``otf_scan``, ``otf_egress``, "``slot_start_valid``, ``slot_start_rec``, ``slot_done_valid``, ``slot_done_slot``, ``slot_done_count``, ``slot_done_flags``", "717, 516", "1117, 916", 966, 1167
   ``otf_egress``, ``otf_scan``, "``slot_start_ready``, ``slot_start_drop``, ``slot_start_slot``, ``slot_done_ready``", "348, 717", "832, 1201", 1251, 882
   ``otf_scan``, ``otf_kfsched``, "``cand_valid``, ``cand_beat``", "440, 1316", "578, 1455", 1505, 628
   ``otf_kfsched``, ``otf_scan``, ``cand_ready``, "940, 717", "1128, 905", 955, 1178
   ``otf_kfsched``, ``otf_kfupd``, "``kf_req_valid``, ``kf_req``", "940, 629", "1172, 861", 911, 1222
   ``otf_kfupd``, ``otf_kfsched``, "``kf_res_valid``, ``kf_res``", "154, 1316", "435, 1598", 1648, 485
   ``otf_kfsched``, ``otf_refit``, "``track_valid``, ``track_trk`` to ``track_in_valid``, ``track_in_trk``", "289, 1383", "469, 1564", 1614, 519
   ``otf_refit``, ``otf_kfsched``, ``track_in_ready`` to ``track_ready``, "150 (estimate), 148", "1017, 1016", 1066, 1067
   ``otf_refit``, ``otf_kfsched``, "``refit_valid``, ``refit_cmd``", "655, 1316", "686, 1347", 1397, 736
   ``otf_refit``, ``otf_select``, "``track_out_valid``, ``track_out_trk`` to ``track_valid``, ``track_trk``", "655, 598", "1045, 988", 1038, 1095
   ``otf_select``, ``otf_refit``, ``track_ready`` to ``track_out_ready``, "521, 1086", "734, 1299", 1349, 784
   ``otf_select``, ``otf_egress``, "``ret_valid``, ``ret_ret``", "521, 516", "1019, 1014", 1064, 1069
   ``otf_egress``, ``otf_select``, ``ret_ready``, "348, 598", "891, 1142", 1192, 941
   ``otf_egress``, ``otf_sideband``, "``out_valid``, ``out_word``, ``out_bank`` to ``in_valid``, ``in_word``, ``in_bank``", "348, not measured", "1034, 999", 1049, 1084
   ``otf_sideband``, ``otf_egress``, ``in_ready`` to ``out_ready``, "not measured, 516", "826, 1207", 1257, 876
   ``otf_sideband``, ``otf_pvfind``, "``out_valid``, ``out_word``, ``out_bank`` to ``in_valid``, ``in_word``, ``in_bank``", "not measured, 314", "1034, 999", 1049, 1084
   ``otf_pvfind``, ``otf_sideband``, ``in_ready`` to ``out_ready``, "134, not measured", "826, 1207", 1257, 876
   Link registers of ``otf_top``, ``otf_ingress``, "``link_tdata``, ``link_valid``, ``link_tlast``", "80, 601", "756, 1277", (register), 806
   Sideband registers of ``otf_top``, ``otf_sideband``, "``rx_data``, ``rx_valid``, ``rx_last``", "80, not measured", "756, 1277", (register), 806
   Reset trees of ``otf_top``, Every unit, "``rst_n``, ``presetn``, ``apb_rst_done``, ``dp_rst_done``", "80, 1316 (``otf_kfsched``)", "398, 1635", (register), 448

A register of ``otf_top`` needs 80 ps, the clock-to-output of an ASAP7 flop and its output inverter at WC.
The scan to scheduler connection is the tightest. The scheduler's worst input path (``cand_beat`` to
``u_admit.counts_q``) needs 1316 ps of the 2033 ps left after the wire, and the 32-column scan drives
``cand_beat`` from its registers in 440 ps, so the connection keeps 277 ps of margin, 138 ps for the scan and
139 ps for the scheduler.

The late-link flags reach ``cfg_late_valid`` and ``cfg_late_links`` of ``otf_cfg`` through the same top-level
gates as the status flags and have the same input delay (1235 ps). Their drivers (``ev_valid``, ``ev_rec`` and
``ev_ready``) are budgeted for the ingress unit or the scan, whose shares of 887 and 1074 ps lie within the
1135 ps that this input delay allows.

The ports of the block keep 625 ps outside it. The APB ports of ``otf_cfg``, the track stream of
``otf_pvfind`` (``out_tdata``, ``out_tvalid``, ``out_tlast`` and ``out_tready``) and the sideband transmit
links of ``otf_sideband`` (``tx_data``, ``tx_valid`` and ``tx_last``) add the 50 ps wire inside the block, so
their delay at the unit is 675 ps. These ports are not registered at the top (``sb_tx_tvalid`` passes a gate
with the reset-done flag), while the link inputs and the sideband receive links are. ``syn/sdc/otf_top.sdc``
gives 625 ps to every port of the whole block but ``clk``, the sideband ports included.

A path that runs through a unit without a register gets what the two port delays of that unit leave of the
period. The ready path from egress through the scan to ingress has 882 ps at ``slot_start_ready`` and
1009 ps at ``ev_ready``, which leaves 192 ps for the scan's 92 ps at 32 columns. The APB path of
``otf_cfg`` from ``apb_rst_done`` to ``pslverr`` has 960 ps for its 27 ps.

The refit stage takes the scheduler's tracks into its chi-square comparison and the write of its queue of
failing tracks in the same cycle, which needs 1383 ps after the port (``track_in_trk`` to
``u_feed.u_queue.unread_q``). The scheduler drives ``track_trk`` from the registers of its output FIFO
through the read multiplexer in 289 ps, measured on the netlist of the four-parameter scheduler, whose FIFO
is narrower but has the same depth. The refit stage drives ``track_in.ready`` from compares of the registered
counts of its two queues, so no path runs from the offered track back into the scheduler, and the
scheduler's pop logic needs 148 ps after ``track_ready``. The 150 ps for the refit stage's side of the ready
is an estimate of its count compares.

Synthesis results
-----------------

Each row was measured by ``scripts/syn.sh synth <unit>``, which ``make synth`` runs for every unit, against the
unit's own constraint file. The cell count includes the RAM macros, and the area is the Yosys cell area. The
slacks are setup slacks at the slow corner (SS, 0.63 V, 100 C) on the synthesized netlist without wires: the
worst of all paths, of the paths that start at an input, of the paths that end at an output, and of the paths
between registers. A positive input or output side means that the unit fits its share of every connection on
that side. Every unit must keep at least 10% of the period (208 ps) between registers.

Every row but that of ``otf_kfsched`` was measured again on b0498e0 by ``scripts/syn.sh synth`` with
``NUM_CORES=2`` and ``SYNTH_ABC_JOBS=2``, each unit against its own constraint file. Ten of these 14 runs gave
exactly the figures of the earlier rows. The status vector has gained seven bits for the sideband unit since
the earlier runs of ``otf_hough`` and ``otf_refit``. Both units drive the new bits to zero, and each bit takes
one output buffer, so the Hough array has 7 more cells at either size. The refit stage came out 359 cells and
14 um2 smaller with the same slacks, and the worker 57 cells smaller with an input side of 241 ps instead of
183 ps and the same other slacks. The worker's RTL and constraints have not changed in a way that reaches its
netlist, so its difference probably comes from the mapping, which ran in two processes instead of four and
varies from run to run (Worst paths). The refit stage was mapped in two processes instead of three, and the
cause of its difference was not investigated. ``otf_sideband`` was synthesized once more after its release
of a stale neighbour event began to count in SB_RX_BAD, and came out 289 cells larger with 408 ps on its
output side, where the earlier run kept 287 ps on the same ``idle`` path.

The issue order of ``otf_kfsched`` by layer steps left, with a pass count per entry and the comparison of slots, steps and pass
counts in the pick of every lane, raised the unit from 385,016 to 586,458 cells. With its small FIFOs built on
``otf_fifo_ptr``, which the hierarchical mapping keeps as a module of its own, the unit has 587,403 cells
(``scripts/syn.sh synth otf_kfsched``). Its worst path between registers is in admission (597 ps), its input
side keeps 76 ps of the ``cand_beat`` budget, and its output side 176 ps, from the output FIFO's read pointer to
``track_trk``.

.. csv-table:: Synthesis and slow-corner timing at 480 MHz against the unit budgets (``make synth``)
   :header: "Unit", "Cells", "RAM macros", "Area (um2)", "Worst slack (ps)", "Input side (ps)", "Output side (ps)", "Between registers (ps)", "Worst path"
   :widths: 14, 8, 6, 8, 7, 7, 7, 8, 35

   ``otf_ingress``, "26,887", 24, "10,508", 702, 711, 702, "1,265", ``u_alloc.eoe_done`` to ``lane_eoe``
   ``otf_geom``, "166,586", 16, "45,875", 470, 470, 697, 494, ``cfg_ref_radius`` to ``g_lane[1].u_lane.radius_diff_s28``
   ``otf_hitstore``, "13,881", 32, "12,743", 483, 634, 483, "1,670", ``rd_buf_qq`` to ``hs_data``
   ``otf_hough`` (8 columns), "94,858", 102, "37,764", 484, 568, 484, "1,351", ``u_cell.rd_hbuf_q`` to ``bin_rd_data``
   ``otf_hough`` (32 columns), "362,547", 390, "143,722", 437, 566, 437, "1,310", ``u_cell.rd_hbuf_q`` to ``bin_rd_data``
   ``otf_scan`` (8 columns), "88,732", 0, "11,197", 146, 146, 146, "1,181", ``slot_start_ready`` to ``ev_ready`` (combinational)
   ``otf_scan`` (32 columns), "128,612", 0, "16,512", 100, 100, 100, "1,160", ``slot_start_ready`` to ``ev_ready`` (combinational)
   ``otf_kfsched``, "587,403", 342, "161,583", 76, 76, 176, 597, ``cand_beat`` to ``u_admit.counts_q``
   ``otf_kfupd``, "837,047", 24, "108,655", 90, 241, 90, 417, ``u_minor.u_regime_d`` to ``kf_res``
   ``otf_refit``, "205,609", 45, "31,750", 531, 576, 540, 531, ``u_layer.corr_pre_q`` to ``u_layer.u_m.part_d_q``
   ``otf_select``, "69,198", 0, "10,171", 288, 716, 349, 288, ``u_predict.len_q`` to ``u_predict.u_zc.part_q``
   ``otf_egress``, "22,083", 16, "7,366", 399, 399, 472, "1,291", ``slot_start_rec`` to ``u_queue.entry_q``
   ``otf_sideband``, "96,715", 12, "16,620", 408, 584, 408, 970, ``wr_ptr_q`` to ``idle``
   ``otf_pvfind``, "218,792", 0, "28,116", 678, 678, 692, 767, ``in_word`` to ``u_out.fifo_q``
   ``otf_cfg``, "67,761", 0, "9,576", 246, 246, 578, "1,218", ``cfg_dp_idle`` to ``u_bank.shadow_q``

Every unit meets 480 MHz at the slow corner before placement with the port budgets of its constraint file,
so with the budgets of Paths between units every path between two units meets the clock as well. Every
measured path between registers keeps more than 208 ps. The paths below 208 ps in the table are port paths
within their budgets: the combinational ready of the scan, the scheduler's candidate input into its
admission counts (76 ps) and the worker's result, whose last stage has no slack left for the select of the
prior regime's r-z block.

The macros are 24 ``fakeregfile_128x64`` in ``otf_ingress``, 16 ``fakeram_256x128`` in ``otf_geom``, 32
``fakeram7_128x64`` in ``otf_hitstore``, 96 ``fakeregfile_64x64`` and 6 ``fakeregfile_128x64`` in
``otf_hough`` at 8 columns (384 and 6 at 32 columns), 198 ``fakeregfile_64x64`` and 144
``fakeregfile_128x64`` in ``otf_kfsched``, 16 ``fakeregfile_128x64`` in ``otf_egress``, 15
``fakeregfile_32x46`` and 9 ``fakeregfile_64x64`` in ``otf_kfupd``, 27 ``fakeregfile_32x46`` and 18
``fakeregfile_64x64`` in ``otf_refit``, and 12 ``fakeregfile_128x64`` in ``otf_sideband``. The 256 bins of ``otf_pvfind`` are flops (10,240 of its 20,622).

Hierarchical units
~~~~~~~~~~~~~~~~~~

``otf_kfsched``, ``otf_kfupd`` and ``otf_refit`` keep every module, because their flat mapping does not
finish within the synthesis limit. The flow maps the modules one by one with ABC, which took the worker more
than three hours on a loaded machine, so ``syn/synth_parallel.tcl`` replaces the flow's ``abc`` command for
these units. It writes the design before mapping, splits its modules into parts by size, maps the parts in
``SYNTH_ABC_JOBS`` processes (4 by default) with the flow's own ABC arguments, and reads the mapped modules
back, after which the flow goes on as usual and checks that every cell is mapped. Timing runs across every
module boundary, but logic is not optimized across them.

.. csv-table:: Run times of the hierarchical units
   :header: "Unit", "Synthesis", "Mapping processes", "Peak memory", "Load average of the machine"
   :widths: 16, 24, 16, 16, 28

   ``otf_kfupd``, 32 min, 2, "4.5 GB (3.4 GB in the largest process)", not recorded
   ``otf_kfsched``, 59 min, 2, 3.3 GB, "``.ci/run`` on eight cores beside it"
   ``otf_refit``, 6 min, 2, "1.1 GB (largest process)", not recorded

The worker's mapping time is set by its largest module, the state and covariance update (``u_apply``).

Worst paths
~~~~~~~~~~~

The worker runs in 46 stages. Its worst path between registers (417 ps) runs from the product of the z slope
(``u_predict.g_slope.u_slope.u_h1``) into the first partial product of the innovation
(``u_innov.g_u[0].u_z``). Every leading-bit search is followed by its shift in the next stage, and every wide
shift by its rounding or clamp in the next, so no stage holds both. The output side (90 ps) ends at
``kf_res`` through the select of the prior regime's r-z block. ABC maps the worker differently from run to run,
which moved its earlier worst path by about 30 ps.

The refit stage registers the offered track and its refit decision before it writes its queues, so the
bank's chi-square cuts no longer reach the queue write. Its worst path (531 ps) is inside the ranking
datapath. At 205,609 cells it is 22% of the 914,320 cells of a stage with six ranking layers.

The scheduler counts a candidate's updates from the number of layers with each hit count, so the lane counts
no longer wait for the layer order. Its worst path runs from ``cand_beat`` into ``u_admit.counts_q`` and needs
1379 ps of its 1455 ps share, and the combinational ``cand_beat`` to ``cand_ready`` port path keeps 192 ps. The scheduler is synthesized with its refit path, whose decision port the wrapper
brings out as the inputs ``refit_valid`` and ``refit_cmd``.

In ``otf_scan`` the worst path runs straight from ``slot_start_ready`` to ``ev_ready`` and carries both port
budgets, and its worst path between registers (1,160 ps at 32 columns) runs from ``u_build.cur_remain_q`` to
the hit store address. ``cand_beat`` leaves its registers with 138 ps of its 578 ps share to spare at 32
columns and 155 ps at 8 columns. In ``otf_cfg`` the idle flag takes about 650 ps of logic through the shadow bank's write
enables. In ``otf_select`` the worst path ends at ``track_ready``, from the track count (``count_q``), and its
retirement FIFO (32 entries of 137 bits in the five-parameter build) stays in flops, because it is read in the
cycle its pointer points at the entry. In geom the worst path runs from ``cfg_ref_radius`` into the radius
difference of a lane. In ``otf_pvfind`` the worst path between registers runs from the held window width
into the window sums.

Whole block
-----------

``make synth-top`` builds ``otf_top`` at full size with its default parameters (32 columns, six workers,
FIT_D0 = 1, HIT_DROP_REFIT = 1), every module kept. The last run was stopped after 2 hours 48 minutes,
before technology mapping, with its memory below 1 GB. Its first coarse pass ended after about 90 minutes, of
which SAT-based resource sharing (``share``) took about 47 minutes, and the second coarse pass spent another
60 minutes in ``share`` and was in memory mapping when it was stopped. That run mapped its modules one by
one, before the parallel mapping of Hierarchical units, and has not been repeated with it.

The whole block has no synthesis result, so its timing rests on the unit runs and the boundary budgets above.
Note that ``share`` runs in both coarse passes of a module-by-module run and only the second takes
``SYNTH_ARGS``, so ``-noshare`` there would shorten the run by about an hour at most.

Place and route
---------------

You start a unit layout with ``scripts/syn.sh pnr <unit>``, and ``make pnr`` runs ``otf_select``, ``otf_cfg``,
``otf_egress``, ``otf_hitstore``, ``otf_ingress``, ``otf_scan``, ``otf_hough`` and the layout parts (see Layout
results) in turn. ``scripts/syn.sh grt <unit>`` stops after global routing and prints the WC setup slack. After
the flow's ``finish`` step, ``syn/signoff.tcl`` loads the final database, extracts parasitics with the
platform's RCX rules and writes ``signoff.rpt``. The run passes only when that report ends with
``signoff: PASS``.

The extraction (``syn/extract.tcl``) writes its result to a SPEF file beside the report (``signoff.spef``)
and reads it back, as the flow's final report does, because ``extract_parasitics`` keeps its result in the
database and the timer goes on without it. It fails when a driver with loads is left without parasitics.
Drivers without loads, such as an unused half-adder output or a dummy clock load, are counted and skipped.

.. csv-table:: Lines of ``signoff.rpt``
   :header: "Line", "Passes when"
   :widths: 40, 60

   ``routed nets``, (count only)
   ``unrouted nets``, 0
   ``router DRC violations``, "0, taken from the router's metrics (``5_2_route.json``) or counted in ``5_route_drc.rpt`` when the metrics are missing. The check fails when neither exists"
   "``WC setup``, ``WC hold``, ``BC setup``, ``BC hold``", Worst slack of 0 ps or more
   "``design area``, ``utilization``", (figures only)

``scripts/syn.sh ports <unit>`` times the routed database again against the current unit file, with
parasitics extracted in the same way, and writes ``ports.rpt``. Each of its first lines gives a corner, a
check and a group of paths (all paths, from the inputs, to the outputs, between registers, and from the
inputs to flops, to RAM macros and to outputs) with the worst slack, the number of failing endpoints and the
ends of the worst path. ``scripts/syn.sh ports <unit> eco`` does the same for the result of the hold ECO and
writes ``eco_ports.rpt``. The run passes when these lines are followed by ``ports: PASS``, which needs every
slack to be 0 ps or more and the worst path of all to match the tool's own worst slack.

The flow runs every step with ``NUM_CORES`` threads, or one per core when the variable is not set, so set it
on a shared machine. The run is stopped after ``PNR_TIMEOUT`` seconds. The script prints both at the start
and the elapsed time at the end, for example::

   NUM_CORES=3 PNR_TIMEOUT=6000 scripts/syn.sh pnr otf_hitstore

The detailed router writes its DRC report after every pass (``DETAILED_ROUTE_ARGS``) instead of every fifth,
so that a run that is stopped still shows where its violations are. Note that the first pass writes none.
Setting ``DETAILED_ROUTE_ARGS`` replaces the arguments that the flow would build itself, so
``syn/config.mk`` passes them again: the end iteration (``DETAILED_ROUTE_END_ITERATION``, 64) always, and
the seed, the via-in-pin layers, the via generation and the PDN via repair when their variables are set. None
of the latter is set on ASAP7.

The detailed router peaked at 18.0 GB on ``otf_ingress``, at 19.1 GB in its hold ECO and at 16.7 GB on
``otf_hitstore`` (see Layout results). A run must stay under 20 GB, so it needs the machine to itself.

Hold repair after routing
~~~~~~~~~~~~~~~~~~~~~~~~~

A routed unit that fails hold on extracted parasitics can be repaired without a new layout::

   NUM_CORES=2 scripts/syn.sh eco otf_egress

The command reads the final database and its constraints from ``build/syn/<unit>`` and writes the repaired
block to the flow variant ``eco`` (``results/asap7/<unit>/eco`` and the matching ``logs`` and ``reports``
folders), so the layout's own results stay as they are. It first runs the sign-off on the layout as it is
(``eco_signoff_round0.rpt``) and then works in rounds. Each round is one run of ``syn/eco_hold.tcl``
followed by the sign-off of its result (``eco_signoff.rpt``), and the rounds stop when the sign-off passes,
when a round meets hold but fails another sign-off check, or after ``ECO_ROUNDS`` rounds (default 3). A
round starts from the result of the round before it, which is kept in ``results/asap7/<unit>/eco/round<n>``.

``syn/eco_hold.tcl`` takes these steps in every round:

#. It extracts parasitics with ``syn/extract.tcl``, exactly as the sign-off does, and stops with an error
   when its worst hold slack at either corner differs by more than 0.1 ps from the sign-off of the same
   database. When every corner meets hold, it writes the database unchanged and passes the router count of
   its input on to the checks.
#. It removes the fill cells and runs ``repair_timing -hold`` with a margin of ``ECO_HOLD_MARGIN`` (default
   10 ps). It runs without ``-allow_setup_violations``, so no setup slack falls below 0 ps for hold.
#. ``detailed_placement -incremental`` legalizes the new and resized cells and moves other cells only to
   make room for them.
#. Every net of an instance that was added, resized or moved gets a new global route (``global_route
   -start_incremental`` and ``-end_incremental``). The changed nets are then timed on their global routes
   and every other net on the extraction, read from one SPEF file that merges both. When hold still fails
   in that view, another repair pass follows, up to ``ECO_PASSES`` passes (default 2).
#. The placement is checked without the cell padding, as the flow's last check after fill is, because the
   incremental placement can leave a cell it places against a neighbour that keeps its place. The padding
   only eases routing, and the router's count decides.
#. The changed nets lose their wires, every other net keeps its own, and the detailed router runs with the
   flow's arguments.
#. The fill cells are placed again, the database is written, and the log ends with the slacks on a new
   extraction.

The repair cannot time a changed net on the extraction, because a net that a new buffer splits keeps an
extracted network that no longer reaches the buffer. The merged view of step 4 is therefore the closest to the
sign-off that exists before routing, and the sign-off after each round decides.

Note that the extraction rewrites the wires of the database in its own order, and the detailed router cannot
take over wires in that form. It then reports shorts and opens on nets that were never changed and starts
from thousands of violations. The script therefore keeps a copy of every wire from before the extraction and
puts it back before routing.

``scripts/syn.sh`` prints the sign-off's worst hold slack at WC and BC for the input and for every round,
with the lines of the ECO's log for the extraction, each pass on global routes, the changed instances, the
router and the routed result. After the last round it runs ``syn/port_timing.tcl`` on the result, and the
run passes only when ``eco_signoff.rpt`` and ``eco_ports.rpt`` both pass.

.. csv-table:: Files of a hold ECO in ``build/syn/<unit>``
   :header: "File", "Contents"
   :widths: 40, 60

   ``eco_signoff_round0.rpt``, Lines of ``signoff.rpt`` for the layout before the ECO
   ``eco_round<n>.log``, "Slacks of the round in each view, changed instances, rerouted nets, router passes, and the time and peak memory of every step"
   ``results/asap7/<unit>/eco/6_final.odb``, "Repaired and routed database of the last round with its constraints (``6_final.sdc``) and its netlist without the physical-only cells (``6_final.v``)"
   ``results/asap7/<unit>/eco/round<n>``, "Result of round n, the input of the next round"
   ``logs/asap7/<unit>/eco/5_2_route.json``, "Router metrics of the last round, which ``eco_signoff.rpt`` takes its DRC count from"
   ``eco_signoff.rpt``, Lines of ``signoff.rpt`` for the result of the last round
   ``eco_ports.rpt``, Lines of ``ports.rpt`` for the result of the last round

On ``otf_egress`` one round passed the sign-off (see otf_egress below). Before that the script ran on the
flow's gcd example, laid out on ASAP7 with WC and BC corners, with
the clock relaxed to 1,300 ps and the minimum input delay lowered to 25 ps so that 19 endpoints failed hold
(WC -27.5 ps). Run through ``scripts/syn.sh eco`` in a scratch copy of the set-up with ``ECO_HOLD_MARGIN=0``,
its first round needed two passes to meet hold on global routes and routed to -0.5 ps at WC in the sign-off,
and its second round added one buffer and passed the sign-off with 0.7 ps at WC and 13.3 ps at BC. With
the default margin one round passed. Each round's own extraction matched the sign-off to 0.1 ps.

``ECO_TIMEOUT`` (default 7200 s) bounds each round. On ``otf_ingress`` one round of the earlier single-pass
ECO took 3,033 s, of which 39 minutes were detailed routing, so three rounds need about 2.5 hours and the
machine to themselves while the router runs. ``syn/port_timing.tcl`` reports a group of paths whose pins do
not exist (the macro data pins of a unit without macros) as ``none``.

Layout settings
~~~~~~~~~~~~~~~

Each unit that is laid out sets its floorplan, placement and pin sides in ``syn/units/<unit>.mk``. The
settings shared by every unit are defaults in ``syn/config.mk``.

.. csv-table:: Layout settings
   :header: "Unit", "``CORE_UTILIZATION``", "``MACRO_PLACE_HALO``", "M2 and M3 layer adjustment", "Pin layers"
   :widths: 28, 16, 16, 20, 20

   "``otf_ingress``, ``otf_egress``, ``otf_sideband``", 30, 5 5, "0.5, 0.35", "M4, M5"
   ``otf_hitstore``, 30, 5 5, "0.6, 0.35", "M4, M5"
   ``otf_hough`` (8 columns), 25, 5 5, "0.5, 0.35", "M4, M5"
   "``otf_scan`` (8 columns), ``otf_select``", 30, (no macros), "0.5, 0.35", "M4, M5"
   ``otf_cfg``, 30, (no macros), "0.5, 0.35", "M4 and M6, M5 and M7"

.. csv-table:: Settings shared by the units
   :header: "Setting", "Value"
   :widths: 40, 60

   ``PLACE_DENSITY_LB_ADDON``, 0.20
   ``HOLD_SLACK_MARGIN``, "50 ps (35 ps on ``otf_ingress``)"
   ``SETUP_SLACK_MARGIN``, 20 ps
   ``CELL_PAD_IN_SITES_GLOBAL_PLACEMENT``, 2
   ``CELL_PAD_IN_SITES_DETAIL_PLACEMENT``, 1
   ``FASTROUTE_TCL``, ``syn/fastroute.tcl``
   ``ROUTING_LAYER_ADJUSTMENT``, "0.25 on M2 to M7, before the M2 and M3 values of the unit"
   Routing layers, "M2 to M7 for signals, M4 to M7 for the clock (the platform's)"
   ``IO_CONSTRAINTS``, "``syn/pins.tcl``, with the sides in ``OTF_PINS_LEFT``, ``OTF_PINS_RIGHT``, ``OTF_PINS_TOP`` and ``OTF_PINS_BOTTOM``"

The settings act on the M2 end-of-line violations that stalled the first routing passes on the shared
set-up (73 % of the 11,295 violations of ``otf_hitstore``). An ASAP7 cell pin is a short M1 shape that the
router reaches with a via and an M2 stub, and the stubs of pins in abutting cells end within the end-of-line
keep-out of each other.

* Every cell keeps one free site on each side in detailed placement and two in global placement, so that pins
  of neighbouring cells lie at least two sites (108 nm) apart, beyond the M2 end-of-line rules.
* The placement density is set from the lower bound that the flow computes for the unit, padding included,
  plus a fifth of the remaining free space, which spreads the cells over most of the core. A fixed
  ``PLACE_DENSITY`` is not used, because the padding raises the lower bound by an amount that depends on the
  cell mix, and a fixed value could fall below it.
* Global routing may use only half of M2 (0.4 on ``otf_hitstore``, whose channels between macros carry the
  read and write buses) and 65 % of M3, so that the detailed router finds M2 free for pin access and M3 for
  the vias above it. The routes of the shared set-up had no overflow on any layer, so the upper layers have
  room for what moves up.

The RAM macros keep a 5 um halo on every side. The fake macros bring all their signal pins out on M4 along
one edge (212 pins over 33.6 um on ``fakeregfile_128x64``), and the halo leaves every pin edge a channel of at
least 10 um to the next macro. Only 4 to 6 % of the violations were on M4, with a 5 um halo as with 2 um, so
the halo does not limit routing. The platform's default halo of 10 um stopped the macro placer on
``otf_egress`` and ``otf_hitstore`` at 40 % utilization, because the standard cells did not fit. The
utilization counts the macros but not their halos. The Hough array has 102 macros and gets a larger core.

The ports of each unit are placed on the side of the die that faces their neighbour, in the order of the data
path: upstream ports on the left, downstream ports on the right, the bins of the Hough array on the top of the
scan, and the configuration, status and reset ports on the bottom. Ports that are not named stay free.
``otf_cfg`` drives both configuration banks as ports, about 8,100 pins, more than one layer per side can hold
at its size (the pin placer found 6,588 slots on M4 and M5 around the 160 um die of ``otf_egress``), so its
pins use two layers in each direction and only its APB ports are fixed. ``syn/pins.tcl`` fails when a unit
file names a port that the unit does not have.

Layout results
--------------

The repairs after clock tree synthesis and global routing keep hold and setup margins, because the routed
and extracted wires of a unit take some of both. With none, the units that were routed missed BC hold by 14
to 33 ps. With 50 ps of hold margin every routed unit meets hold, and ``otf_ingress`` then loses WC setup on
link inputs whose hold buffers stand before and after their logic, so it keeps 35 ps.

The detailed router's memory grows through its first pass with the die and the nets of the unit, by about
0.31 GB per 1,000 um2 of die and 0.22 GB per 1,000 nets: 13.9 GB on ``otf_egress``, 19.7 GB on
``otf_ingress``, 20.2 GB on ``otf_hitstore`` and 18.7 GB on ``otf_sideband_core``. On ``otf_select``,
``otf_cfg`` and the whole ``otf_sideband`` it was stopped by the machine's 24 GB in its first pass, and on a
pair of Hough lanes with 34 macros (a 52,000 um2 die) at 22.9 GB. A unit of more than about 35,000 cells is
therefore laid out in parts, each its own layout unit of whole module instances (``syn/units``,
``syn/sdc`` and ``syn/wrappers``, named ``otf_<unit>_<part>``). A port shared with the unit keeps the unit's
budget, and the two budgets of a connection between parts add up to at least the clock period plus the 50 ps
wire of the unit table, which ``scripts/check_budgets.py`` checks.

.. csv-table:: Layout parts
   :header: "Unit", "Size", "Parts"
   :widths: 18, 22, 60

   ``otf_sideband``, full, "``core`` (everything but the matches, 12 macros), ``match_lo`` and ``match_hi`` (one side's match each). Every connection between them is registered at its source"
   ``otf_kfsched``, "64 entries (256 in the product)", "``admit`` (admission and order), ``lane0`` to ``lane5`` (11, 11, 11, 11, 10 and 10 entries) and ``out`` (the output arbiter and the unit's own registers)"
   ``otf_pvfind``, "64 bins (256 in the product)", "``front`` (control and histogram), ``peak`` (window and maximum tree) and ``vertex`` (pick and mean)"

The rows below come from ``scripts/syn.sh pnr <unit>`` with 8 threads, one router at a time, or from
``scripts/syn.sh grt <unit>`` where the unit was not routed.

.. csv-table:: Last layout of each unit
   :header: "Unit", "Result"
   :widths: 18, 82

   ``otf_egress``, "PASS: 27,659 nets, 0 DRC violations, WC setup 6.3 ps and hold 99.9 ps, BC setup 310.3 ps and hold 37.5 ps, 8,086 um2 at 32.6 %"
   ``otf_ingress``, "PASS with 35 ps of hold margin: 40,524 nets, 0 DRC violations, WC setup 10.8 ps and hold 68.5 ps, BC setup 441.0 ps and hold 5.9 ps, 11,933 um2 at 33.7 %. ``scripts/syn.sh ports otf_ingress`` passes. With 50 ps of margin it had missed WC setup by 13.1 ps"
   ``otf_hitstore``, "FAIL on WC setup by 51.3 ps, 0 DRC violations, hold 105.1 ps (WC) and 32.7 ps (BC). The worst path runs from ``geo_idx`` to ``wr_data_q`` through 11 hold buffers, and the register's clock arrives 324 ps after the port at WC, where ``otf_hitstore.sdc`` assumes 550 ps"
   ``otf_sideband_core``, "FAIL on WC setup by 17.5 ps, 45,463 nets, 0 DRC violations, hold 97.9 ps (WC) and 24.1 ps (BC). The worst path runs from ``in_word`` to a list macro. Global routing had 16.9 ps"
   "``otf_sideband_match_lo``, ``_hi``", "The hold repair after clock tree synthesis stopped at its buffer limit with -54.8 and -55.4 ps, on about 2,900 registers one gate behind the 2,048 held-track inputs"
   ``otf_kfsched_out``, "The hold repair after clock tree synthesis stopped at its buffer limit (5,485 buffers), on the lane track inputs"
   ``otf_pvfind_front``, "Global routing met WC setup (21.1 ps). Not routed"
   ``otf_select``, "Global routing met WC setup (68.2 ps). The detailed router was stopped by memory"
   ``otf_cfg``, "Global routing missed WC setup by 21.0 ps. The detailed router was stopped by memory"
   ``otf_scan``, "The hold repair after clock tree synthesis stopped at its buffer limit (18,463 buffers) with -46.8 ps on ``slot_start_rec``, then driven from ``ev_rec`` through the unit. The event record now comes from a register and the event is released from one, and the unit has not been laid out since"
   ``otf_hough``, "WC setup -535 ps after clock tree synthesis, on paths from the cells to their bin macros over long wires, with 930 ps of clock insertion where ``otf_hough.sdc`` assumes 400 ps. Not routed"
   "``otf_geom``, ``otf_kfupd``, ``otf_refit``", "Not in ``make pnr``. They need a layout part by part"

The sections below record the earlier runs of the units.

otf_ingress
~~~~~~~~~~~

The fifth run used the present RTL, constraint file and unit settings, with the flow's own hold repair before
routing and no margin (``scripts/syn.sh pnr otf_ingress``, ``NUM_CORES=2``, 3,644 s from synthesis to the
final report), with unit builds and simulations beside it. It was routed to the end with no router violation
and meets setup at both corners, but fails hold in ``signoff.rpt`` as the third run did.

.. csv-table:: ``otf_ingress``, fifth run (``make pnr``)
   :header: "Item", "Result"
   :widths: 45, 55

   Cells after synthesis, "26,887 and 24 macros"
   Hold repair after clock tree synthesis, "1,390 endpoints, 4,179 hold buffers in 44 s"
   Repair after global routing, "5 buffers on 3 nets for slew, no setup violation, 184 hold endpoints and 196 hold buffers"
   Router violations after each pass, "6,629, 563, 305, 5, then 1 to 3 until the 20th pass, which ends with 0"
   Detailed routing, "50 minutes, peak 17.9 GB"
   "Routed nets, router DRC violations", "37,180 and 0"
   WC setup and hold without wire parasitics, 309.4 ps and -80.9 ps
   BC setup and hold without wire parasitics, 462.4 ps and -123.8 ps
   Hold endpoints failing without wire parasitics (``scripts/syn.sh ports otf_ingress``), "315 at WC and 1,704 at BC. At BC 1,344 are write data pins of the link FIFO macros and 360 are flops fed by ``link_valid``"
   Outputs and paths between registers, "Hold met at both corners, least 32.7 ps and 17.3 ps at BC"
   Design area and utilization, "11,687.6 um2, 33.0 %"
   Start from X (``scripts/gate.sh otf_ingress final``), PASS
   Result, "FAIL on hold at WC and BC"

The hold ECO then ran on the routed database (``scripts/syn.sh eco otf_ingress``, ``NUM_CORES=2``, 3,033 s)
with unit builds, simulations and proofs beside it. Its first attempt stopped at the placement check,
because the incremental placement had left cells closer than the padding, and the check now ignores the
padding (see Hold repair after routing).

.. csv-table:: ``otf_ingress``, hold ECO on the fifth run (``scripts/syn.sh eco otf_ingress``)
   :header: "Item", "Result"
   :widths: 45, 55

   Hold repair without wire parasitics, "1,817 endpoints, 1,915 buffers added and no cell resized, +1.2 % area, worst hold slack +3.4 ps in the repair's view, 626 s"
   Placement, "592 cells moved, legal without the padding"
   Rerouted nets, "4,303, every other net kept its wires"
   Router violations after each pass, "5,246, 393, 235, 14, then 0"
   Detailed routing, "39 minutes, peak 19.1 GB by the router's count"
   Slacks in the ECO's log after routing, "WC setup 139.5 ps and hold -1.0 ps, BC setup 438.3 ps and hold -81.7 ps, 184 hold endpoints failing"
   "Routed nets, router DRC violations (``eco_signoff.rpt``)", "39,095 and 0"
   WC setup and hold without wire parasitics (``eco_signoff.rpt``), 180.1 ps and -57.1 ps
   BC setup and hold without wire parasitics, 438.3 ps and -111.3 ps
   Hold endpoints failing (``scripts/syn.sh ports otf_ingress eco``), "72 at WC and 1,165 at BC, 1,118 of them write data pins of the link FIFO macros and 47 flops fed by ``link_valid``"
   Design area and utilization, "11,827.8 um2, 33.4 %"
   Result, "FAIL on hold at WC and BC"

The repair met hold in its own view and the routed result still fails by almost as much as before. The cause
is that the result of ``extract_parasitics`` never reached the timer, in the ECO or in the sign-off. The ECO
timed every net without wires except the nets that the repair changed, which the resizer estimated from
their global routes, and it kept those estimates through routing to its last report. The sign-off timed
every net without wires. The gap of up to 56 ps at WC is the delay of those estimated wires on the changed
link-input nets, which is also why BC setup, whose worst path does not cross them, is 438.3 ps in both.
On the flow's gcd example on ASAP7, the slacks after ``extract_parasitics`` alone equal those with no
parasitics, a repair of this kind left 491 of 503 drivers without parasitics and gave them only to the 12
nets it changed, and the earlier ECO's result, with 15.7 ps of WC hold in its own sign-off, fails by 1.5 ps
once the extraction is read back. The hold slacks of this layout and of its ECO result with the extraction
read back are not known.

Fourth run
^^^^^^^^^^

The fourth run used the present RTL, constraint file and unit settings (``scripts/syn.sh pnr otf_ingress``,
``NUM_CORES=4``, settings of c35498b), with the CI run and unit simulations beside it. To cover the wire
estimate that misled the third run, the flow's hold repairs after clock tree synthesis and after global
routing aimed at 135 ps of hold slack (``HOLD_SLACK_MARGIN``) with a buffer limit of the whole instance count
(``syn/hold_repair.tcl``). The run was stopped in its first detailed-routing pass, about 3 hours 45 minutes
after it started.

.. csv-table:: ``otf_ingress``, fourth run (``make pnr``)
   :header: "Item", "Result"
   :widths: 45, 55

   Hold repair after clock tree synthesis, "7,236 endpoints below the margin, 3,377 hold buffers in 608 s, some endpoints left below the margin"
   Design area after clock tree synthesis, "14,476 um2, 41 % (11,159 um2, 31 % before the repair)"
   Global route, "75,398 nets, 775,304 um, 466 s"
   Setup repair after global routing, "217 endpoints, worst -155.3 ps at the write data of a link FIFO macro, left at -0.02 ps on one endpoint"
   Hold repair after global routing, "3,342 endpoints below the margin, 25 buffers in 3,116 s, some endpoints left below the margin"
   Incremental global route after that repair, "5,385 s, after a detailed placement that moved the wire length by 10 %"
   Detailed routing, "First pass at 80 % after 26 minutes with 6,134 violations and 21.3 GB, when the run was stopped"
   Result, "Stopped, not routed"

The margin at clock tree synthesis cost 30 % of the cell area and pushed the input paths to the FIFO macros
past their setup budget on the wire estimates after global routing, so the repair there traded setup against
hold on the same paths for 52 minutes and moved enough cells that the incremental global route after it took
90 minutes. Long incremental global routes after a repair are a known limit of the tool. The router then
passed 20 GB in its first pass, 3 GB above the third run, with the added buffers.

Third run
^^^^^^^^^

The third run used the present constraint file and unit settings on the RTL before the present close timing
of the alignment (the trigger-cycle hold and the close's marker counts), with ``NUM_CORES=4``, with other builds
beside it that were held while the router ran. It was routed to the end with no router violation and meets
setup at both corners, but fails hold in ``signoff.rpt`` (``make pnr``, 3,081 s from synthesis to the
final report).

.. csv-table:: ``otf_ingress``, third run (``make pnr``)
   :header: "Item", "Result"
   :widths: 45, 55

   Hold buffers, "4,889 in clock tree synthesis and 125 after global routing (5,014 in the netlist)"
   Worst hold slack after global routing, "0.03 ps on estimated wires, every corner"
   Router violations after each pass, "6,152, 533, 167, 2, then 0"
   Detailed routing, "33 minutes, peak 17.9 GB"
   "Routed nets, router DRC violations", "37,977 and 0"
   WC setup and hold without wire parasitics, 324.5 ps and -77.5 ps
   BC setup and hold without wire parasitics, 464.1 ps and -121.1 ps
   Hold endpoints failing without wire parasitics, "99 at WC and 1,390 at BC, all but 218 of them write data pins of the link FIFO macros"
   Design area and utilization, "11,750 um2, 33.1 %"
   Result, "FAIL on hold at WC and BC"

Every failing path runs from a link input to the write data of a FIFO macro, where an input must take the
140 ps insertion spread plus the macro's 50 ps hold time. The hold repair before routing works on estimated
wires, and on the long nets from the input buffers to the macro pins these estimates are far larger than the
extracted ones. On ``link_tdata[27]`` to a macro of link 0 the estimate gives the last buffer 99 ps and its
wire 31 ps at BC, while the routed net timed without wires (see Layout results) gives 20 ps and nothing, so a path that the repair saw with 14 ps to
spare fails by 121 ps. A hold repair on the extracted parasitics of the routed database (``repair_timing
-hold``) clears every endpoint in the resizer's view with 87 resized cells and 3 buffers, leaving 55 ps of
WC setup slack. Routing those changes again incrementally did not work here: the router restarted with
405,975 violations and was stopped by the kernel at 20 GB, so no routed result exists with the repair.
The extraction that the repair ran on rewrites the wires of the database, and the router cannot take over
wires in that form, which is the likely cause of that restart. ``scripts/syn.sh eco`` keeps a copy of the
wires for this reason (see Hold repair after routing), and its first run on this unit was on the fifth run's
layout.

The second run (05ee2f7) had routed with 0 violations and failed hold only at BC, on its outputs, under a
constraint file that held them against the WC insertion at both corners. That file has since been replaced
by the present one, whose port hold checks ignore the clock latency (see Hold at the ports).

otf_select
~~~~~~~~~~

The first run used the unit's constraint file and settings with ``NUM_CORES=4`` (``scripts/syn.sh pnr
otf_select``). Every step before detailed routing finished in 21 minutes. The router's first pass grew to
20.4 GB by its own count (21.2 GB resident) at 50 % of the design, with 1,736 violations, and the run was
stopped there, because a layout must stay under 20 GB on this machine.

.. csv-table:: ``otf_select``, first run (``make pnr``)
   :header: "Item", "Result"
   :widths: 45, 55

   Instances after placement, "68,739, 13,765 um2"
   Core area, "33,848 um2, effective utilization 0.301"
   Clock tree synthesis, "No setup violation, 307 hold endpoints repaired with 2,632 buffers"
   Design area after the repair, "10,729 um2, 32 %"
   Global routing, "396,224 um of wire, 565,094 vias"
   Detailed routing, "First pass at 50 % after 20 minutes with 1,736 violations, 8.9 GB at 5 minutes, 15.8 GB at 9, 19.0 GB at 17 and 20.4 GB at 20"
   Result, "Stopped, not routed"

The router's memory grows with the routed area rather than with the cell count here, since the unit has no
macro and a third of the ingress unit's cells per square micron. A second run should give the router fewer
threads (``NUM_CORES=2``) or a smaller core at a higher ``CORE_UTILIZATION``, and watch the first pass.

otf_egress
~~~~~~~~~~

The fifth run used the present RTL, constraint file and unit settings, with the flow's own hold repair before
routing (``scripts/syn.sh pnr otf_egress``, ``NUM_CORES=2``, 2,474 s from synthesis to the final report), with
unit builds, simulations and syntheses beside it. It gave the same netlist, routed nets and area as the fourth
run on the same set-up. Timed with its extraction, it meets setup at both corners and hold at WC, and fails
hold at BC on the input paths that the repair before routing saw through wire estimates.

.. csv-table:: ``otf_egress``, fifth run (``make pnr``)
   :header: "Item", "Result"
   :widths: 45, 55

   Cells after synthesis, "22,083 and 16 macros"
   Hold buffers, "1,596 in clock tree synthesis and 1 after global routing"
   Router violations after each pass, "4,878, 312, 102, then 0"
   Detailed routing, "33 minutes, peak 11.7 GB"
   "Routed nets, router DRC violations", "26,123 and 0"
   WC setup and hold, 7.9 ps and 94.0 ps
   BC setup and hold, 317.9 ps and -11.8 ps
   Hold endpoints failing (``scripts/syn.sh ports otf_egress``), "None at WC, 126 at BC, the worst from ``slot_start_rec[25]`` to ``rec_q[0][25]``"
   Design area and utilization, "7,972.3 um2, 32.1 %"
   Start from X (``scripts/gate.sh otf_egress final``), PASS
   Result, "FAIL on hold at BC"

The hold ECO then ran on the routed database (``scripts/syn.sh eco otf_egress``, ``NUM_CORES=2``, 1,647 s
including the sign-off of its input), with syntheses and simulations beside it. Its first round met hold in
the sign-off, so no second round ran.

.. csv-table:: ``otf_egress``, hold ECO on the fifth run (``scripts/syn.sh eco otf_egress``)
   :header: "Item", "Result"
   :widths: 45, 55

   Extracted input, "BC hold -11.8 ps on 126 endpoints, equal to the sign-off of the same database"
   Hold repair, "160 buffers added and 48 cells moved in one pass, 405 nets changed, BC hold 10.1 ps on their global routes"
   Router violations after each pass, "248, 40, 40, then 0"
   Detailed routing, "26 minutes, peak 12.3 GB"
   "Routed nets, router DRC violations (``eco_signoff.rpt``)", "26,283 and 0"
   WC setup and hold, 4.7 ps and 94.2 ps
   BC setup and hold, 317.7 ps and 10.0 ps
   Ports and paths between registers (``eco_ports.rpt``), "Every check met. Least BC hold 10.0 ps on inputs, 34.1 ps on outputs and 26.5 ps between registers. Least WC setup 4.7 ps on inputs, 503.6 ps on outputs and 921.2 ps between registers"
   Design area and utilization, "7,984.0 um2, 32.2 %"
   Start from X (``scripts/gate.sh otf_egress eco``), PASS
   Result, PASS

The WC setup slack of the inputs is small, because the worst input path from ``slot_start_rec`` to the slot
queue runs through nine gates after the 1,167 ps input delay of its budget. The ECO took 3.2 ps of it
for the buffers on the hold side of the same inputs.

otf_hitstore
~~~~~~~~~~~~

The second run used the earlier shared set-up, with ``NUM_CORES=3`` at a load average of 10 to 30. It was
interrupted once in power grid generation and resumed from the last finished step.

.. csv-table:: ``otf_hitstore``, second run
   :header: "Item", "Result"
   :widths: 45, 55

   Die (square side) and core area, "212.5 um, 44,261 um2"
   Cell area after placement, "13,768 um2 (31 %)"
   "Clock skew after clock tree synthesis, WC", 250 ps
   Hold endpoints and worst hold slack before repair, "647, -133 ps (``rd_addr_q``)"
   Hold buffers, "1554 in clock tree synthesis, none after global routing (+0.8 % area)"
   "Worst setup and hold slack after global routing, WC", 530 ps and 2.9 ps
   Global routing overflow, 0 on every layer
   Router DRC violations, "11,295 after the first pass, of which 8233 on M2 (end-of-line keep-out 5061, shorts 1114, end-of-line spacing 989, recheck 709, metal spacing 360) and 633 on M4"
   Synthesis to the end of global routing, 45 min
   Detailed routing, "55 min for the first pass (peak 16.7 GB), stopped by the limit at the start of the second"
   Result, "FAIL, not finished (detailed routing)"

Clock tree synthesis builds one tree for the 32 macros and one for the 1198 registers and leaves the registers
up to 546 ps behind the clock port and 250 ps behind the latest macro. Its balancing step inserts no delay
buffers, because it balances the two trees with ideal clocks, a known limitation of the tool that leaves the
macro tree early.

Open items
----------

.. csv-table::
   :header: "Miss", "What it needs next"
   :widths: 28, 72

   Router memory, "``otf_select``, ``otf_cfg``, the scan and the Hough array need more than 24 GB in the detailed router as whole units, so they need parts"
   Hold repair at wide inputs, "The sideband match parts and ``otf_kfsched_out`` stop at the flow's buffer limit, because thousands of registers sit right behind their input ports and each input path must hold the unit's spread plus the margin at BC"
   Clock insertion, "The insertion assumed in ``otf_hitstore.sdc`` and ``otf_hough.sdc`` differs from the trees built now by 226 ps and 530 ps. The top-level tree plan must set it"
   Port-to-port paths, "The APB inputs to ``pready`` and ``pslverr`` of ``otf_cfg`` (933 ps of WC slack in synthesis) still pass through the unit"
   "``otf_geom``, ``otf_kfupd``, ``otf_refit`` not laid out", A part-by-part layout of each
   Port hold assumption, "A top-level clock tree that keeps neighbouring registers within each unit's insertion spread at both corners, checked once such a tree exists"
   Refit stage's 150 ps share of ``track_in_ready``, A figure measured on the synthesized count compares
   Whole block without a synthesis result, "A run of ``make synth-top`` with the parallel mapping of Hierarchical units, and ``-noshare`` in its second coarse pass"
   Gate-level top test on ASAP7 cells, The flow's synthesis of the reduced build (``syn/gate_top.mk``) with the machine's memory to itself

Not run
-------

* Synthesis of the whole block to a result.
* A layout of any kfsched or pvfind part, and global routing of any but ``otf_pvfind_front``.
* ``make pnr`` and ``make synth`` in full on the present tree, and a layout of the scan since its change.
* The port check (``scripts/syn.sh ports``) on any present layout but ``otf_ingress``, and the start from X on
  the present layouts.
* The hold repair after routing in its present form (rounds, changed nets timed on global routes) on any
  unit other than ``otf_egress``. The earlier single-pass form ran on ``otf_ingress``.
* Sign-off with the extraction read back on any unit other than ``otf_egress``, ``otf_hitstore``,
  ``otf_ingress`` and ``otf_sideband_core``.
* The start from X on a netlist after layout of any unit other than ``otf_ingress`` and ``otf_egress``.
* A top-level test on a netlist of the whole block at full size, because no such netlist exists, or on ASAP7
  cells. Only ``smoke`` was run on the generic netlist of the reduced build (``make gate-top``), where it passes.
