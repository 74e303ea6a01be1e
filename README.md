# Otoro-TF

Otoro-TF finds and fits the tracks of one phi sector of a six-layer barrel silicon tracker. It is written in
SystemVerilog as the whole of a trigger-card chip and runs on one 480 MHz clock. Twelve 64-bit hit links feed
a 32 x 64 r-phi Hough transform, and six pipelined fixed-point Kalman workers fit its candidates. A six-layer
track that fails the chi-square cut is refitted without its worst hit. Fitted helices leave on a 128-bit
AXI4-Stream in event order, each event closed by a trailer word that also carries the event's primary vertex,
found on a z0 histogram of its tracks. The block is configured over APB4.

```
 12 hit links                                                           APB4
      |                                                                   |
 otf_ingress --6 lanes--> otf_geom --+--> otf_hitstore <------------+   otf_cfg
 link FIFOs, zipper,      module     |    2 buffers x 16 banks      |   registers, shadows,
 tag alignment, cap       table,     |                              |   two banks, counters,
                          CORDIC     +--> otf_hough --------> otf_scan  geometry table load
                                          32 cols x 6 layers   row sweep, majority,
                                          x 2 buffers          candidates with hits
                                                                    |
                                          otf_kfupd x6 <----> otf_kfsched
                                          Kalman update       256 entries, best four,
                                          with d0             refit path
                                                                 |   ^ refit or release
                                                                 v   |
                                          otf_select <-------- otf_refit
                                          cuts, duplicate      hit ranking
                                          removal, overlap
                                               |
                                          otf_egress
                                          reorder, trailers, drop records
                                               |
                                          otf_sideband <----> 2 sideband links
                                          duplicates shared   to the neighbouring
                                          with the neighbours sector chips
                                               |
                                          otf_pvfind
                                          z0 histogram, vertex search,
                                          vertex fields in the trailer
                                               |
                                          128-bit track stream
```

The specification is `doc/interface.rst`, which includes the unit sections, and the register map is
`doc/registers.rst`. The C header for software is `sw/otf_regs.h`.

## Features

- Twelve never-stalled hit links with 256-beat FIFOs, alignment by marker tag with recovery and a 2,048-hit cap.
- A 4,096-module geometry table in sixteen blocks owned by layers, a 20-stage CORDIC and the bend window.
- A double-buffered hit store and Hough array of systolic cells with four hits per bin, cleared after reset.
- A scan overlapped with the candidate build, with a layer majority and a cap of 128 candidates.
- A 256-entry scheduler over six lanes that fits candidates of up to four events at once and filters layers by
  rising hit count.
- Six five-parameter Kalman workers (q/pT, phiT, cot(theta), zT, d0) of 46 stages with multiple scattering.
- A refit stage that refits a failing six-layer track once without its hit of largest normalised residual.
- Select with the chi-square and pT cuts, duplicate removal and the overlap flag.
- Egress with eight event slots, in-order output, trailers and whole-event drops with run-length records.
- Duplicate removal with the two neighbouring sector chips over 64-bit sideband links, which sends the overlap
  tracks, waits for the neighbours' markers up to a deadline, and removes the own track of every one-to-one
  match that belongs to the neighbour (`doc/sideband.rst`). Both sides are disabled after reset.
- A primary-vertex finder that fills a 256-bin z0 histogram with pT-dependent track weights and writes the
  weighted mean z0 of the heaviest window, its weight and its track count into the trailer (`doc/pvfind.rst`).
- APB4 registers with shadows, two banks switched at event boundaries, range clamps and counters.

## Builds

Release 1.1 ships the four combinations of FIT_D0 (five-parameter fit) and HIT_DROP_REFIT (refit stage).
It is release 1.0, which has every feature of the requirements, with the primary-vertex finder added. Release
1.2 adds the registers and counters of sideband duplicate removal, and its ID register reads 0x4F544612, whose
low byte is the version. The vertex finder is present in every build.

| FIT_D0 | HIT_DROP_REFIT | Build | Checked by |
|---|---|---|---|
| 1 | 1 | Default | every check below |
| 1 | 0 | No refit stage | lint, elab, top case `smoke` |
| 0 | 1 | Four-parameter fit, d0 field zero | lint, elab, top cases `smoke` and `random_bp` |
| 0 | 0 | Four-parameter fit, no refit stage | lint, elab, top cases `smoke`, `random_bp` and `ingress_late_close` |

## Running it

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every build |
| `make elab` | The port budgets of every constraint file against the unit ports, pin settings and the budget table of `doc/implementation.rst`, then Yosys elaboration of every build, with checks for latches, loops and undriven or multiply driven nets |
| `make test` | Unit testbenches and top-level cases against the bit-exact model, with coverage collected |
| `make coverage` | Line, branch and cover-point summary of the last `make test` |
| `make mutants` | The one-line RTL faults of `dv/mutants/mutants.tsv`, each against its test |
| `make formal` | SymbiYosys proofs and bounded runs at reduced sizes |
| `make random`, `make score` | 200 generator events with backpressure, and 2,000 events scored against the targets |
| `make sb-silent` | 200 generator events with both sideband sides enabled and the upper neighbour silent, each event within 1,440 cycles of its last hit |
| `make score-vertex` | 2,000 vertex-mode generator events scored against the vertex finder's targets |
| `make sb-study` | The differences between the two chips' copies of a track on 200 three-sector generator events, and what the sideband tolerances remove |
| `make unit-NAME` | One unit testbench |
| `make synth`, `make synth-top` | Unit synthesis with slow-corner timing on ASAP7, and synthesis of the whole block (needs `FLOW_HOME`) |
| `make pnr`, `make pnr-report` | Unit layouts with the sign-off checks, and the table of the layouts already run |
| `make gate` | Unit netlists started from X through reset in Icarus, every control output checked for X and Z |
| `make gate-top` | Top case `smoke` on a gate netlist of a reduced build, synthesized and verilated unit by unit, outside CI (about 50 minutes, below 2.7 GB in every process) |

`make test` is the test command of CI. `.ci/run` runs it with `make coverage`, `make mutants`, `make lint`,
`make formal` and `make elab` in three chains side by side. A failure listed in `dv/tests/known_failures.txt`
is reported but does not fail the step. `NPROC` sets the number of jobs, and `SIM_ARGS` adds plusargs to
every simulation (`make unit-geom SIM_ARGS=+verilator+error+limit+100`). `.ci/run` prints the free space of
the build disk at its start and end, the space each step leaves and the peak of each step's folders, and it
sets `PRUNE_OBJECTS=1`, which removes every testbench's objects and precompiled headers after its link. The
compiler cache in `build/ccache` is capped at 1 GB. The checks are described in
`doc/verification.rst`, `doc/coverage.rst`, `doc/formal.rst` and `doc/gate.rst`, and the flow in
`doc/implementation.rst`.

## Measured results

`make score` runs 2,000 seeded generator events of 100 tracks through `otf_top` (default build), requires
every word to equal the model's, and scores the tracks against the truth and a float64 fit of the same hits.
`make score-vertex` does the same on 2,000 events of the generator's vertex mode and scores the vertex finder
against a float64 version of its search. Both were run again on the tree at b0498e0, with the scheduler's issue
order by layer steps and its event record released at the first track of the event's last candidate, and gave
the same figures as their earlier runs. The runs behind each row are given in `doc/verification.rst` and
`doc/implementation.rst`.

| Measurement | Target or bound | Result | Make target |
|---|---|---|---|
| Accuracy of q/pT, phi0, cot(theta), z0 | 99% within 10% of the float fit's RMS | 100.00%, 99.97%, 100.00%, 99.91% | `make score` |
| Accuracy of d0 | none, same rule | 99.99% | `make score` |
| Accuracy chi-square | 99% within 5% | 99.53% | `make score` |
| Accuracy, all at once | 99% of matched tracks | 99.43% | `make score` |
| Finding efficiency | 97% at pT >= 3 GeV, 5 or more layers | 98.48% (52,700 of 53,511) | `make score` |
| Fakes | at most 5% of output tracks | 0.00% (0 of 53,117) | `make score` |
| Throughput | one event every 240 cycles, no drops | period 240, no event dropped, lost or cut | `make score` |
| Latency | 1,440 cycles after the event's last hit | last track at most 1,117, trailer at most 1,148, mean 979 | `make score` |
| Bit-exact agreement | every output word | 55,117 words of 2,000 events, all equal | `make score` |
| Vertex events | a vertex in the same events as the float version | 1,992 of 2,000 in both, none differs | `make score-vertex` |
| Vertex accuracy | 99% within 10% of the float version's core resolution | 99.30% (core resolution 0.277 mm) | `make score-vertex` |
| Vertex against the hard scatter | within 1 mm in 95% of events | 96.60% (1,932 of 2,000) | `make score-vertex` |
| Vertex trailers | bit-exact with the model | 2,000 of 2,000 equal | `make score-vertex` |
| Vertex-mode throughput and latency | 240 cycles, no drops, 1,440 cycles | period 240, no drops, last track at most 1,016 (trailer 1,047) | `make score-vertex` |
| Vertex finder unit | bit-exact, fixed latencies of 2 and 32 cycles | 148 sent events and 20 dropped trailers bit-exact, latencies exact | `make unit-pvfind` |
| Tests | all pass | 118 runs (13 unit runs, 95 top cases, 6 cases on the other builds, 4 builds), all pass | `make test` |
| Code coverage | 90% of lines and of branches, every cover point | 99.6%, 98.9%, 58 of 58 | `make coverage` |
| Mutation table | every row killed or proved, at most two waived | 62 rows: 55 killed, 6 proved equivalent, 1 waived, no survivors | `make mutants` |
| Formal | four properties proved unbounded | 31 of 31 tasks pass, three properties proved unbounded | `make formal` |
| Latency with about 32 refits per event | 1,440 cycles | worst 1,186, mean 1,117 on b0498e0 | `make test` (`refit_burst`), run alone |
| Random events with 10% output backpressure | every output word, 1,440 cycles | 200 events, 5,627 words all equal, trailer at most 1,112 (mean 987) | `make random` |
| Latency with the upper sideband neighbour silent | 1,440 cycles | 103 of 200 events wait for their deadline, trailer at most 1,295 (mean 1,080) | `make sb-silent` |
| Scan period | 240 cycles | 175 to 177 at 100 candidates, 212 at 128 | `make unit-scan` |
| Scheduler, 100 candidates per 240 cycles | 800-cycle filter share | last track at most 383 cycles after the last candidate | `make unit-kfsched` |
| Worker against the model and float fit | bit-exact, within 0.1 sigma and 5% | 10,483 updates per fit bit-exact, every compared candidate within | `make unit-kfupd` |
| Refit ranking names the displaced hit | none | 129 of 142 tracks, 139 of 146 at FIT_D0 = 0 | `make unit-refit`, `make unit-refit-d0off` |
| Refit decision latency | 129 cycles | 40 with the queue empty, at most 128 full | `make unit-refit` |
| Unit synthesis, slow corner | 480 MHz, 208 ps between registers | every unit met at its ports, every measured path between registers 288 ps (otf_select) or more | `make synth` |
| Whole-block synthesis | 480 MHz | no result, the run was stopped before mapping | `make synth-top` |
| Unit layout | sign-off passes | otf_egress (0 DRC, WC setup 6.3 ps, BC hold 37.5 ps) and otf_ingress (0 DRC, WC setup 10.8 ps, BC hold 5.9 ps) pass without the hold ECO. otf_hitstore and otf_sideband_core are routed with 0 DRC and meet hold but miss WC setup, and the other units are not routed (see Layout) | `scripts/syn.sh pnr <unit>` |
| Start from X | every control output known | passes on the synthesized netlists of 12 units, the routed otf_ingress and otf_egress and the hold ECO result of otf_egress | `make gate` |
| Gate-level top case | bit-exact | passes, `smoke` on the generic reduced netlist (2,087,337 cells, one worker, 64 entries), at most 2,641 MB in one process under a 4.8 GB limit | `make gate-top` |
| CI time | 30-minute aim | missed: 2,864 s on 67d7270 with nothing beside it (lint 87 s, formal 1,061 s, elab 852 s, test 2,220 s, mutants 2,353 s, coverage 5 s), 19,699 s of CPU, build folders below 2 GB per step | `.ci/run` |

## Layout

Layout runs unit by unit, with the Hough array and the scan at 8 columns, because several units alone exceed
40,000 cells. The detailed router needs about 0.31 GB per 1,000 um2 of die and 0.22 GB per 1,000 nets, so on a
24 GB machine a unit of more than about 35,000 cells is laid out in parts. A part is its own layout unit
(`syn/units/otf_<unit>_<part>.mk`, `syn/sdc/otf_<unit>_<part>.sdc` and a wrapper in `syn/wrappers`) that holds
whole module instances of the unit. A port that the part shares with its unit keeps the unit's budget, and the
two sides of a connection between parts add up to more than one clock period. otf_sideband is laid out as its
core and one part per matched side. otf_kfsched is laid out at 64 entries (256 in the product) as its admission,
its six lanes and its output, and otf_pvfind at 64 bins (256 in the product) as its front, peak search and
vertex. `make synth` still synthesizes every unit whole at full size.

`make pnr` lays out otf_select, otf_cfg, otf_egress, otf_hitstore, otf_ingress, otf_scan, otf_hough and the
parts above, runs the hold ECO after routing (`scripts/syn.sh eco`) on a routed unit that fails its checks,
and prints one row per unit from its last sign-off report. The repairs before routing keep 50 ps of hold and
20 ps of setup beyond zero (35 ps of hold on otf_ingress). `scripts/syn.sh grt <unit>` runs the flow to global
routing only. `make pnr` does not pass. It does not yet cover otf_geom, otf_kfupd and otf_refit, and
otf_select, otf_cfg, otf_scan and otf_hough are still whole units that the router cannot hold.

The rows below were measured with `scripts/syn.sh pnr <unit>` on the settings named, with 8 threads and one
router at a time.

| Unit | Cells | Layout |
|---|---|---|
| otf_egress | 22,083 | Passes sign-off: 27,659 nets with 0 DRC violations, WC setup 6.3 ps and hold 99.9 ps, BC setup 310.3 ps and hold 37.5 ps, 8,086 um2 |
| otf_ingress | 26,887 | Passes sign-off with 35 ps of hold margin: 40,524 nets with 0 DRC violations, WC setup 10.8 ps and hold 68.5 ps, BC setup 441.0 ps and hold 5.9 ps, 11,933 um2. `scripts/syn.sh ports otf_ingress` passes. The router peaked at 19.7 GB |
| otf_hitstore | 13,881 | Routed with 0 DRC violations, FAIL on WC setup by 51.3 ps (hold 105.1 ps WC, 32.7 ps BC) from `geo_idx` to the write data register, whose clock arrives 324 ps after the port where the constraint file assumes 550 ps |
| otf_sideband_core | 29,112 | Routed with 0 DRC violations (45,463 nets, 18.7 GB), FAIL on WC setup by 17.5 ps from `in_word` to a list macro (hold 97.9 ps WC, 24.1 ps BC) |
| otf_sideband_match_lo, _hi | 34,017, 34,138 | Stopped in the hold repair after clock tree synthesis at the flow's buffer limit with -54.8 and -55.4 ps, on about 2,900 registers one gate behind the 2,048 held-track inputs (`scripts/syn.sh grt`) |
| otf_kfsched_out | 19,116 | Stopped in the hold repair after clock tree synthesis at the buffer limit, on the 6,726 lane track inputs (`scripts/syn.sh grt`) |
| otf_pvfind_front | 22,465 | After global routing WC setup 21.1 ps (`scripts/syn.sh grt`). Not routed |
| other kfsched and pvfind parts | 20,680 to 32,857 | Synthesized with 99 to 302 ps of WC setup slack. Not laid out |
| otf_select | 69,198 | Global routing with WC setup 68.2 ps. The detailed router was stopped by memory at 19.0 GB |
| otf_cfg | 67,761 | Global routing with WC setup -21.0 ps. The detailed router was stopped by memory at 19.1 GB |
| otf_scan | 88,732 | Stopped in the hold repair after clock tree synthesis at the buffer limit, with -46.8 ps of hold on `slot_start_rec`, which was then a path from `ev_rec`. Not laid out since its change |
| otf_hough | 94,858 | After clock tree synthesis WC setup was -535 ps, on paths from the cells to their bin macros through long wires, with a clock insertion of 930 ps where 400 ps is assumed. Not routed |
| otf_geom, otf_kfupd, otf_refit | 166,586, 837,047, 205,609 | Not laid out, and not in `make pnr` |

## Known issues

- The specification does not say whether SB_MISSING counts a needed side that is found missing before a reset
  cuts its own event's decision. `sb_reset_held` resets an own event that waits in the sideband buffer with its
  lower side missing (a bad neighbour event of its tag) and its upper side waiting, and leaves bit 0 of the
  SB_MISSING read after the reset open. The RTL counts none. The four cases that reset an own event in the
  sideband unit, held for a marker (`sb_reset_held`, `sb_reset_held_por`) and while its beats leave on `sb_tx`
  (`sb_reset_leaving`, `sb_reset_leaving_por`), accept any leading part of the cut event's beats before the
  reset, because the specification does not give the cycles in which egress offers its words, and compare
  every word and beat after it. The leaving cases also take the reset to reach the unit within 4 edges of
  the one that samples `rst_n` low, where the specification gives the depth of the reset tree only on leaving
  reset (`doc/verification.rst`, Sideband model and Cases placed from the own sideband beats).
- The specification says that a commit pending at `rst_n` completes during the reset and that no access
  reading STATUS.DP_IN_RESET = 0 afterwards shows it pending, but it gives no edge at which DP_IN_RESET clears
  after a one-cycle `rst_n`. `reset_pulse_commit` therefore checks COMMIT_PENDING and the new bank from 8
  edges after the release, and an earlier read is not checked.
- `drop_pair_commit` places a sent trailer's exit in the cycle of a drop from a tap on egress's slot
  handshake, not from the ports. It finds a count of bank 1 left above zero by such a pair, because the later
  commit into that bank then never completes, but a count that reached zero too early is not seen at the
  ports. `reset_pulse_refit` does not show that a refit was queued in the cycle of its resets, and
  `wrong_layer_burst` does not show that removals met at the FIFO heads in one cycle, although their beats are
  written in the same cycle on every link (`doc/verification.rst`, Top-level cases).
- The 256-word sideband buffer holds back the second of two 129-word events until the first is read. In
  `sb_full_events` its marker leaves 22 cycles later than with the first event released at once.
- `.ci/run` takes longer than its 30-minute aim. Its last run, on eight cores with nothing beside it, took
  2,864 s, the test step 2,220 s and `make mutants` 2,353 s, with 19,699 s of CPU in all steps. That CPU time
  alone needs 2,462 s on eight cores, so the aim needs less CPU, not only another order. `make test` now starts
  the unit testbenches right after the default top-level build, so the mutation rows start earlier and share
  the cores with the top-level cases, and the run before this order (2,478 s on 95922dd, 15,046 s of CPU, eight
  fewer top cases) was shorter. Why the CPU time of the mutation step rose from 6,941 s to 8,159 s was not
  investigated.
- The last run of `.ci/run` on the CI machine failed with no space left on the device in `make mutants`, after
  2,572 s of that step and 3,892 s in all (lint 143 s, formal 1,680 s, elab 1,435 s, test 3,452 s). `make
  test` with `NPROC=2` left 5,429 MB in `build/`, 3,863 MB of it objects and precompiled headers that no later
  step reads.
  CI now removes them after each link, which leaves 1,564 MB, and caps the compiler cache, and `make formal`
  removes the work folder of each task that passed (`doc/verification.rst`, Disk use). `.ci/run` has not been
  run again on the CI machine since. On this machine the last run's build folders peaked at 1,953 MB for the
  test step and 1,948 MB for the mutation copies.
- `make gate-top` synthesizes and verilates each unit on its own, because the whole netlist needed more than
  12 GB in one Verilator run. The unit netlists add up to 1,756 cells more than the former single Yosys run of
  the top, for a reason not investigated. Its passing run was made in two passes, the second reusing the unit
  libraries of the first, and the 15,191 cycles of `smoke` were not compared with the RTL at the same
  parameters (`doc/gate.rst`).
- The sideband proofs are bounded runs at a reduced size (two tracks per side, an eight-word buffer), 14 to 32
  steps deep. Removals are reached only at the buffer read, on a run with the output always ready, and the
  progress bound only with the output ready and the receive links silent (`doc/formal.rst`).
- With the refit queue full, a refitted last candidate of an event can take 859 to 906 cycles after the
  event's last candidate, and six one-hit layers exceed the 800-cycle filter share by 26 cycles
  (`doc/kfsched.rst`, Latency of a refitted track). In `refit_burst`, run alone, the last track of an event
  leaves at most 799 cycles after its last candidate and the 1,440-cycle limit holds (worst 1,186).
- The scheduler's issue order by layer steps left raised otf_kfsched from 385,016 to 586,458 cells in `make
  synth`, mostly in the pass counts and pick comparisons of its lanes, which makes its layout further out of
  reach. With its small FIFOs built on otf_fifo_ptr it has 587,403 cells (`scripts/syn.sh synth otf_kfsched`).
- `full_load` depends on the scheduler's issue order. With an earlier form of the order that let younger
  candidates pass without a limit, eight load events lost their markers on every link, and the first
  generator event after the 20,000-cycle pause arrived without its layer 2 hits and failed the comparison.
  The cause in ingress was not investigated. With passing limited to 31 bursts per entry the case passes
  (`doc/kfsched.rst`, Issue), but one load event (tag 11) still loses its marker on every link in the link
  FIFO overflow and leaves no trailer, where the same tree with the scheduler's files of 3de39e0 (admission
  order) loses none. Against its figures measured at 2733f21, the present run of the case drops 6
  load events instead of 7 and loses 1 on the links instead of 0, the first capped event takes 3,194 cycles
  instead of 2,752, and the generator events after the pause leave within 994 cycles instead of 781 (999
  with the admission order on the present tree). The load events are compared under their masks and the case
  passes (`doc/verification.rst`, Full load).
- The cases `pv_reset_search` and `pv_commit_pending` start their stall, and the reset after it, from the
  vertex search of a named trailer, but the link beats and register writes planned ahead of the stall keep
  their cycles. These end 534 and 525 cycles before the planned search. A search that began earlier than
  that would fail the case, with the number of lines still to send, rather than be followed
  (`doc/verification.rst`, Cases placed from the vertex search).
- The scheduler's formal harness holds off its track output for up to 7 cycles, as the refit stage does while
  its queue of failing tracks is full. With that hold-off the retirement bound with a refit is proved only up
  to the effect of the first decision (`bound`, 60 steps, and `bound_two`, 56 steps), because the whole bound
  of 70 cycles needs 79 steps. The whole bound is proved for the first candidates only with the output free
  (`bound_free`). The harness decides within 2 cycles of taking a track, where the stage can take up to 129
  (`doc/kfsched.rst`, Formal proofs).
- The worker's covariance invariants are sampled over the register ranges by the model's stress runs, not
  proved, so other register values or a parent that is not positive semidefinite can exceed the margin of the
  18-bit mantissas (`doc/kalman.rst`, Verification).
- An update whose S exceeds V by 2^15 takes an inverse reduced by 2^-15 to keep its invariants, so it is less
  precise than the float fit. No update of the first 100 score events reached the ratio, in a count that no
  target repeats.
- The covariance checks skip the minors of a result with the saturation flag set, as the specification allows,
  so a flagged track is not checked to be positive semidefinite (`doc/kalman.rst`, Checks).
- Several port paths keep less than 208 ps within their budgets, the least being the scheduler's candidate
  input (76 ps) and the worker's result (90 ps).
  The whole block has no synthesis result, because its last run was stopped.
- `make pnr` does not pass. otf_egress and otf_ingress pass. otf_hitstore misses WC setup by 51.3 ps and
  otf_sideband_core by 17.5 ps, both with hold met. The sideband match parts and the scheduler's output part
  stop in the hold repair after clock tree synthesis at the flow's buffer limit, because a few thousand
  registers sit right behind wide input ports and each input path must hold the unit's clock spread (140 to
  155 ps) plus the margin at BC. otf_select, otf_cfg, otf_scan and otf_hough are not routed, because the
  detailed router needs more than the 24 GB of this machine on them as whole units, and otf_cfg (-21.0 ps) and
  otf_hough (-535 ps, after clock tree synthesis) already miss WC setup. otf_geom, otf_kfupd and otf_refit are
  not in `make pnr` (see Layout). The kfsched lanes hold 51 macros each, and their die of about 44,000 um2
  is near the router's memory on this machine.
- The units' trees were built faster than the clock insertion their constraint files assume (otf_hitstore
  324 ps against 550 ps, otf_ingress 303 ps against 400 ps), which takes that difference from every input
  path, and slower on otf_hough (930 ps against 400 ps). The top-level tree plan has to settle the figures.
- Registering the hit store's inputs straight from its ports, to shorten the path that misses WC setup, made
  the hold repair stop at the buffer limit after clock tree synthesis (5,088 buffers, -57.6 ps), so that
  change is not in the design.
- The hold ECO in its present form (`scripts/syn.sh eco`: rounds checked by the sign-off, changed nets timed
  on their global routes through a merged SPEF file) has run on otf_egress only, where one round passed.
  Its merge of the global-route SPEF into the extraction assumes one set of wire parasitics for every corner
  and stops when the corners differ.
- The hold margin hook `syn/hold_repair.tcl` is used by no unit now. It ran in the fourth otf_ingress layout,
  with the unit settings of c35498b.
- OpenROAD's extraction rewrites the routed wires of the database in a form the detailed router cannot reuse,
  so the hold ECO keeps a copy of every wire from before the extraction, and a database written after an
  extraction must not be routed again.
- The port hold checks assume that the top-level clock tree keeps neighbouring registers within each unit's
  insertion spread. No top-level tree exists to check it.
- The port budgets come from synthesis runs with 625 ps on every port, except between the scan, the scheduler
  and the refit stage, and the refit stage's 150 ps share of its ready is an estimate. The sideband unit's
  shares are copied from the neighbouring connections, because it has had no run with 625 ps on its ports,
  and the late-link inputs of otf_cfg have no row in the budget table, so `make elab` does not check them.
- Of the four properties that must be proved, the retirement bound with a refit stays bounded, because no
  induction over an age bound closed. Tag order is proved unbounded only at two slots with 4-bit tags
  (`doc/formal.rst`).
- After reset `cand_ready` can be unknown at the top level until the first beat, because the scheduler follows
  a scan queue entry that is not reset. No beat moves without `cand.valid`, and no gate-level check covers it.
- `make gate-top` runs only `smoke`, on a generic Yosys netlist of a reduced build (one worker, 64 entries, no
  refit, FIT_D0 = 0), because the flow's ASAP7 synthesis of that build ran out of memory.
- At the default cuts a refit seldom recovers a track (2.58 refits per event, 0.02 pass), because most refitted
  tracks are duplicates from a neighbouring bin or hits that are not one track.
- Multiple scattering is added to each hit's variance without its correlation between layers, so the r-phi
  chi-square per degree of freedom is about 0.45 and the r-phi cut is looser than its probability says.
- The top case `full_load` (128 candidates of four hits per layer every 240 cycles) needs more than 240 cycles
  per event, so its events are dropped, lose hits and miss the latency limit, all flagged. No event hangs, no
  track is lost or duplicated, and the generator events that follow keep the 1,440-cycle limit.
- A link FIFO overflow flags every event until the link is back in step, so a second fault or a late link can
  flag events that lost nothing, and a marker lost on every link merges two events (`doc/ingress.rst`).
- A late link's marker that reaches its FIFO head about the cycle of the timeout close may vote or be
  discarded after the close, as the specification allows, so `ingress_late_close` and
  `ingress_late_close_sweep` do not compare the following event's hit count and tracks or STALE_MARKER. Their
  56-cycle placement hits the closing cycle of the present design, which the ports do not show. The
  `unit-ingress` case of the same situation takes the close's trigger cycle from the design to choose between
  the two outcomes.
- The bound checkers' `|=>`, `##1` and `$past` properties start only at an edge where their leaf reset was
  high at that edge and the one before (`doc/verification.rst`, Checkers). They have been run only in
  Verilator, because no simulator that evaluates `disable iff` as the standard does is part of the flow.
- A transfer whose access completes at the edge after `presetn` is first sampled low still takes effect, and a
  commit decided in the two edges after it completes rather than being cancelled. The specification does not
  say from which edge `presetn` is in effect.
- The ingress checker's assertion that a link at a marked beat is in the loss state was shown to fire only
  once, in `unit-ingress` on a copy of the RTL with the loss state set from a gap alone. The fault is not in the
  mutation table, so no CI run repeats it (`doc/verification.rst`, Checkers).
- The case writer predicts the beats that a full link FIFO discards from the beat timing only where the link's
  earlier events have surely left it, a latency limit after their last hit, because the specification gives no
  minimum drain rate (no bound from a write to the removal of a beat at a free head, from the last marker to
  the close, or on how long fill control and buffer releases hold ingress). `fifo_overflow_late` is predicted
  and compared word for word apart from its late events. `fifo_overflow` stays under load-event masks, and
  `marker_loss` names its three discarded markers, which assumes that the beats of the events before each
  overflow had left the FIFO when it began to fill (`doc/verification.rst`, Predicted discards).
- Egress holds its start handshake low for a cycle or more after each dropped event, to keep one drop report at
  a time. No event is delayed, because the scan's next start comes after a 64-row sweep.
- REF_RADIUS is clamped to the span of the default layers (250 to 1,080 mm), which limits other geometries.
- The sideband unit chooses the side of an overlap track from the sign of its phi0, while select flags it from
  phiT. At REF_RADIUS above the default, a low-pT track near one edge can have phi0 of the other sign and is
  sent to the wrong neighbour, so both chips keep their copies. No track is lost (`doc/design_review.rst`,
  sideband review, row 10).
- The 200-event run with a silent neighbour (`make sb-silent`, worst latency 1,295 cycles) runs outside CI,
  because it needs about 110 s of CPU with its testbench build taken from the compiler cache.
- Generator events seldom give two neighbouring chips a copy of the same track, because each chip keeps only
  tracks whose fitted phiT lies in its own Hough rows (3 copies among 664 sent overlap tracks in `make sb-study`).
  The sideband cases add copies made from the own tracks to the neighbours' beats, so the removal of real
  duplicates is checked only on those copies (`doc/verification.rst`, Sideband model).
- Taking V as V1 alone in the worker changes 21 and 170 results of `unit-kfupd` but no accuracy figure, so only
  the model comparison covers that term. The first row of the refit queue review corrects a document and has no
  fix-undone check (`doc/design_review.rst`).

Not run: sign-off timing with the extraction read back on any unit but otf_egress, otf_ingress, otf_hitstore
and otf_sideband_core, the start from X on the present layouts, the present hold ECO on any unit but
otf_egress, `make pnr` and `make synth` in full on the present tree, a layout of the scan since its change,
global routing of most kfsched and pvfind parts, whole-block synthesis to a result, and a top-level test on a
full-size or ASAP7 netlist.

## Folders

| Folder | Contents |
|---|---|
| `rtl/` | One folder per unit with its `.f` file list and the `_checks.f` list of its bound checkers, `rtl/common/` for the shared package, interfaces, RAMs, delay lines, reset tree, FIFO pointers, output FIFO and checker macros, `rtl/top/` for `otf_top`, `rtl/otf.f` for the whole design, `rtl/checks.f` for every checker list |
| `dv/` | Top-level testbench, checkers and cover points, unit and gate-level testbenches, the shared testbench package in `dv/common/`, the Python model and generator, cases in `dv/tests/cases/`, the test list `dv/tests/ci.txt` and the known failures, the mutation table with its eqy proofs in `dv/mutants/`, coverage exclusions |
| `doc/` | Specification, design review, verification plan, coverage, formal, gate-level and implementation notes |
| `formal/` | SymbiYosys harnesses, property checkers and task files |
| `syn/` | Synthesis and layout set-up for the ASAP7 flow: unit wrappers, constraint files, unit settings, macro models, and the Yosys script of `make elab` |
| `lint/` | Verilator lint waivers |
| `sw/` | Register header |
| `scripts/` | Test, coverage, mutation, formal, synthesis, layout report and gate-level runners, the generators of the worker's constant tables and of the geometry defaults |
| `.ci/` | `run`, the CI script |
