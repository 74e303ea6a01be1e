# Otoro-TF

Otoro-TF is a track finder and fitter for one phi sector of a six-layer barrel silicon tracker, written in
SystemVerilog as the whole job of a trigger-card chip. Twelve 64-bit hit links feed a 32 x 64 r-phi Hough
transform, whose candidates are fitted by six pipelined fixed-point Kalman workers. Six-layer tracks that fail
the chi-square cut are refitted without their worst hit. Fitted helices leave on a 128-bit AXI4-Stream in
event order, each event closed by a trailer word. The block is configured over APB4 and runs on one 480 MHz
clock.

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
                                          128-bit track stream
```

## Release 1.0

Release 1.0 is the default build with every feature of the requirements, the five-parameter fit (FIT_D0) and
the hit-drop refit (HIT_DROP_REFIT) included, and the three other combinations of those options. The ID
register reads 0x4F544610, whose low byte gives the version. The release contains the RTL with its file lists
and bound checkers, the Python bit-exact model and float64 fit, the Verilator testbenches and cases, the
SymbiYosys harnesses, the ASAP7 flow set-up, the register header and the specification. The targets it meets
and the checks it does not yet pass are listed below under Measured results and Known issues.

## Features

- Twelve never-stalled hit links with registered inputs and 256-beat FIFOs, markers in reserved entries,
  LINK_FULL on every event that a FIFO overflow reaches, lost markers included,
  zipper merge per layer, alignment by majority tag with recovery from missing, late, malformed and out-of-step
  markers, the post-reset flush, and the 2,048-hit cap.
- A 4,096-module geometry table in sixteen blocks owned by layers, local-to-global conversion with a
  20-stage CORDIC, phi relative to the sector centre with wrap at plus or minus pi, and the bend window.
- A double-buffered hit store and a 32 x 64 Hough array of systolic column cells with four hits per bin,
  write forwarding that checks buffer and row, and clearing after reset.
- A scan overlapped with the candidate build, whose header beat carries the first eight hits, the layer
  majority register and the 128-candidate cap.
- A Kalman scheduler with 256 entries of four states over six lanes, layers filtered in increasing order of
  hit count, best-four expansion, admission of at most four events, each candidate placed in the lane with
  the fewest updates left to issue, and the refit path, whose bursts go ahead of every other burst of the
  lane.
- Six five-parameter fixed-point Kalman workers (q/pT, phiT, cot(theta), zT, d0) with multiple scattering
  scaled by q/pT and the polar angle, a reciprocal table with value and slope refined by one Newton step,
  upper-triangle covariance and saturation flags, in 42 stages. Every multiply is at most 27 x 18 bits over
  two stages. The state carries the minor of its r-z block through the first two r-z updates of a candidate,
  whose r-z block is formed from that minor, so no update has to resolve it from the stored words. The
  covariance update subtracts the symmetric product of the narrow factors of U and of the inverse, the z column
  of U takes six more fraction bits when it is small, and an update whose innovation variance exceeds the hit
  variance by 2^15 takes a slightly reduced inverse, so that no register value in the accepted ranges needs the
  saturation flag. Covariance elements next to a variance below 256 LSB, the r-z variances and every element
  of such an update are rounded up on the diagonal and toward zero elsewhere, so that the rounding to the
  stored word never lowers a 2x2 minor.
- A refit stage that ranks the hits of a failing six-layer track by their residuals against the final state,
  d0 included, normalised by V - HPH', and sends the track back for one refit without its worst hit. One
  ranking datapath serves the six layers of each failing track in turn, one layer per cycle, behind a queue
  of 16 failing tracks, while every other track is released and forwarded at one per cycle.
- Select with both chi-square cuts, the pT cut, bin-consistency duplicate removal and the overlap flag.
- Egress with eight event slots, in-order output, trailers, and whole-event drops with run-length drop
  records.
- APB4 registers with shadows, two banks switched at event boundaries, REF_RADIUS and the hit variances
  clamped to their accepted ranges, counters for every error case and for the refits, and the geometry table
  window. A C header for software is in `sw/otf_regs.h`.

All four combinations of the build options FIT_D0 and HIT_DROP_REFIT are shipped builds.

| FIT_D0 | HIT_DROP_REFIT | Build | Checked by |
|---|---|---|---|
| 1 | 1 | Default | every test below |
| 1 | 0 | No refit stage | lint, elab, top case `smoke` |
| 0 | 1 | Four-parameter fit, d0 field zero | lint, elab, top cases `smoke` and `random_bp` |
| 0 | 0 | Four-parameter fit, no refit stage | lint, elab, top cases `smoke` and `random_bp` |

The specification is `doc/interface.rst`, which includes the unit sections. The register map is in
`doc/registers.rst`.

## Using it

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped build |
| `make elab` | Yosys reads every shipped build and checks for latches, loops, undriven and multiply driven nets |
| `make test` | Unit testbenches and the top-level cases against the bit-exact model, on builds that collect coverage |
| `make coverage` | Line, branch and cover-point summary of the last `make test` |
| `make mutants` | One-line RTL faults from `dv/mutants/mutants.tsv`, each run against its test |
| `make formal` | SymbiYosys proofs at reduced sizes |
| `make random` | 200 generator events with output backpressure |
| `make score` | 2,000 generator events, scored against the requirements' targets |
| `make score-vertex` | 2,000 vertex-mode generator events, scored against the vertex finder's targets |
| `make synth` | Unit synthesis and slow-corner timing on ASAP7 (needs `FLOW_HOME`) |
| `make synth-top` | Synthesis of the whole block at full size |
| `make pnr` | Unit layout with the sign-off checks on ASAP7 (needs `FLOW_HOME`), one row per unit at the end |
| `make pnr-report` | The rows of the layouts already run |
| `make gate` | Unit netlists simulated in Icarus from X through reset, every control output checked for X and Z |
| `make gate-top` | Top-level `smoke` case on a Yosys gate netlist of a reduced build (no refit, one worker, 64 entries) in Verilator, outside CI (about an hour and 10 GB) |
| `make unit-NAME` | One unit testbench |

`make test` is the test command that CI runs. `.ci/run` runs lint, elab, test, mutants, formal and coverage in
three chains side by side: test then coverage, the mutants once the test step has built its unit testbenches,
and lint, formal and elab. `NPROC` sets the number of jobs (the machine's core count by default), and the
Verilator builds use ccache when it is installed, with the cache in `build/ccache`. `SIM_ARGS` adds plusargs
to every unit and top-level simulation, as `make unit-geom SIM_ARGS=+verilator+error+limit+100`. Every
testbench fails when any assertion or `$error` fired during its run, with the count, also when an error
limit let the run go on (`doc/verification.rst`).

## Measured results

The requirements' targets are scored on 2,000 events of the seeded generator (100 helical tracks per event
with multiple scattering, hit smearing and noise hits) by `make score`. It runs the events through `otf_top`
(default build) in Verilator, requires every output word to match the bit-exact model, and then scores the
output against the generator's truth and against a float64 Kalman fit of exactly the hits the model chose for
each track. The `make score` figures below were measured on the RTL of this release (2051ace, 1,537 s) before
its last change, which clears the worker's carried r-z minor in a child with cross covariances. That field
is not part of any output word, and `unit-kfupd` and the top cases pass on the final RTL.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Accuracy q/pT | 99% within 10% of the float fit's RMS resolution | 100.00% | `make score` |
| Accuracy phi0 | 99% within 10% of RMS | 99.97% | `make score` |
| Accuracy cot(theta) | 99% within 10% of RMS | 100.00% | `make score` |
| Accuracy z0 | 99% within 10% of RMS | 99.91% | `make score` |
| Accuracy d0 | no separate target, same rule | 99.99% | `make score` |
| Accuracy chi-square | 99% within 5% | 99.53% | `make score` |
| Accuracy, all at once | 99% of matched tracks | 99.43% | `make score` |
| Finding efficiency | at least 97% of tracks at pT >= 3 GeV with hits in 5 or more layers | 98.48% (52,700 of 53,511) | `make score` |
| Fakes | at most 5% of output tracks | 0.00% (0 of 53,117) | `make score` |
| Throughput | one event every 240 cycles, no drops | period 240, no event dropped, lost or cut | `make score` |
| Latency | last track within 1,440 cycles of the event's last hit | at most 1,134 cycles, mean 902 | `make score` |
| Bit-exact agreement | every output word equals the model's | 55,117 words of 2,000 events, all equal | `make score` |

In the same `make score` run, 341 output tracks repeat a track already matched in the same event. They are not
counted as fakes. The refit stage makes 2.58 refits per event (at most 12), and 0.02 refitted tracks per event
pass the cuts. The mean chi-square per degree of freedom of matched true tracks is 0.44 to 0.46 in r-phi and
0.86 to 0.89 in r-z over the four |eta| bins up to 1, in the RTL and the float fit alike.

| Other measurement | Result | Where |
|---|---|---|
| Unit and top-level tests | 12 unit runs (the nine unit testbenches, the refit stage's four-parameter run and the scheduler's refit-load and refit-queue runs) and 38 top-level cases on the default build, with 5 cases on the other three builds. In the last CI run `make test` gave 57 passed and 2 failed, the failures being the listed `unit-kfsched-refitload` and `unit-kfsched-refitqueue`. Every output word is compared except where the interface specification marks an outcome as timing-dependent | `make test` |
| Coverage of the RTL over `make test` | lines 99.7%, branches 98.4% (target 90% each), 45 of 45 cover points hit, from the same run | `make coverage`, see `doc/coverage.rst` |
| Mutation table | 40 deliberate one-line faults, drawn by `scripts/mutants.py`, all run by CI. Seven rows that had left the table with their logic still in the design (M17, M19, M24, M31, M32, M36 and M39) are back, each with its original fault on the line that now does the same job (`doc/verification.rst`, Rows that left and came back). Of the seven, M17, M24, M31, M32 and M36 are killed, and M19 and M39 survive and are proved equivalent by eqy. Of the whole table, five survivors are proved equivalent by eqy (M05, M19, M37, M39 and M41) and one is waived with its reason in the table (M35, a clamp whose two arms agree at the changed point). The run of the whole table is given under CI time | `make mutants` |
| Formal proofs | 23 tasks at reduced sizes (4 links, 8 bins, 2 workers or smaller where `doc/formal.rst` says so). Proved unbounded by k-induction: no scheduler entry is owned twice (3-induction), link alignment never consumes a partial marker (4-induction), and events leave egress in tag order, at two slots with 4-bit tags (three 2-induction tasks, at most 177 s of CPU each). Bounded: tag order at 8-bit tags (20 steps at two slots, 15 at eight) and the retirement bound with a refit (51 steps for the first candidate of each lane, 42 with two entries per lane). Every task passes in the CI runs given under CI time | `make formal`, see `doc/formal.rst` |
| Refit under load | about 32 refits per event at one event every 240 cycles: worst latency 1,128 cycles (mean 1,043), the last track at most 776 cycles after its event's last candidate (mean 704) with the refit queue full, and 1,967 cycles with 40% output backpressure and a 1,500-cycle output stall, which has no limit | `make test` (`refit_burst`, `refit_burst_stall`) |
| Scan time of an event | 175 to 177 cycles for 100 candidates and 212 for 128, from one buffer release to the next | `make unit-scan` |
| Scheduler at one 100-candidate event every 240 cycles | 11.7 updates per candidate, 71.7% of the six workers busy, last track at most 468 cycles after the event's last candidate | `make unit-kfsched` |
| Worker | 42 stages, every multiply at most 27 x 18 bits, bit-exact with the model on 10,483 updates of each of the two fits, 700 of them at the ends of the register ranges and 28 from the stress runs of the model. Every realistic candidate compared with the float fit lies within 0.1 of its sigma and 5% of its chi-squares, on the default bank (795 and 797 candidates in the two builds) and with SEED_COV[2] = 0xFFFFF (149 and 148). The register sweep `kf_reg_sweep` (59 banks over the accepted ranges, 49,610 updates) and the clamp case `kf_reg_clamp` pass, and a run of the sweep to the end fails no covariance check | `make unit-kfupd`, `make test` |
| Refit ranking, with d0 in the prediction | of 142 refitted tracks with one displaced hit, the ranking names that hit in 129 (FIT_D0 = 1), and in 139 of 146 in the four-parameter build | `make unit-refit`, `make unit-refit-d0off` |
| Refit decision latency | 39 cycles from a failing track's arrival to its refit command with the queue empty, 127 at most with the queue full (bound 128), and a release after 2 to 5 cycles | `make unit-refit` |
| Unit synthesis at 480 MHz, slow corner, before placement | every unit of the release at full size and the default parameters (FIT_D0 = 1), the Hough array and the scan at 8 and 32 columns, has positive slack against the port budgets of its own constraint file: from 25 ps (otf_refit) and 44 ps (otf_kfupd, 873,722 cells) to 679 ps (otf_ingress). The refit stage has 203,222 cells, 22% of the 914,320 of the stage with six ranking layers. The budgets of every connection between units add up to the clock period, so every path between units is met | `make synth`, see `doc/implementation.rst` |
| Gate-level start from X | the synthesized netlists of otf_egress, otf_ingress, otf_cfg, otf_select, otf_geom, otf_kfsched, otf_kfupd, otf_refit, otf_scan and otf_hough (both at 8 columns) of the release, and the routed netlist of otf_ingress, leave reset with every control output known, in Icarus with the ASAP7 cell models | `make gate` |
| Gate-level top-level test | `smoke` passes bit-exact on a 1,619,411-cell generic Yosys netlist of the reduced build of this release, not on ASAP7 cells: synthesis 743 s, Verilator 1,186 s at 10.2 GB, compile 1,172 s on three jobs and simulation 71 s, beside other jobs | `make gate-top` |
| CI time | 1,670 s (28 minutes) on a clean clone of bb9cd1f with an empty HOME on an eight-core machine, within the 30-minute aim, with a gate-level model compiling at low priority on three cores beside it: lint 99 s, formal 671 s, elab 875 s, test 1,453 s, coverage 3 s and mutants 843 s in three chains side by side, all six passed. Test gave 57 passed and 2 failed (both listed), coverage lines 99.7%, branches 98.4% and 45 of 45 cover points, formal 23 of 23, and mutants 40 rows run of 40: 34 killed, 5 proved equivalent by eqy, 1 waived and none unlisted. The CI service passed the previous landing in 1,603 s. With `NPROC=2`, pinned to two cores of the same machine (other jobs shared those cores for its first 20 minutes), on the tree at 97e62b1, before the two register cases and the seven restored mutation rows, the whole run took 5,936 s (99 minutes, within the 120-minute limit of CI): lint 219 s, formal 2,845 s, elab 897 s, mutants 1,583 s and test 5,933 s, the longest chain, and all six steps passed. The two-core run has not been repeated on this tree | `.ci/run` |

### Layout

Place and route runs unit by unit, with the Hough array and the scan at 8 columns, because several units
alone exceed 40,000 cells. `make pnr` lays out otf_select, otf_cfg, otf_egress, otf_hitstore, otf_ingress,
otf_scan and otf_hough in turn and prints one row per unit from its sign-off report (`make pnr-report` prints
the rows alone). One unit, otf_ingress, has been routed to the end, and no row passes yet.

Every unit has its own constraint file, whose port delays come from budgets shared with its neighbours that
add up to the clock period across every unit boundary, with the clock insertion expected after clock tree
synthesis counted on the maximum delays. Hold at the ports is checked on the data path alone, against the
spread between the units' clock trees. Every unit that is laid out also has its own
settings for the M2 end-of-line violations of the runs below: a free site beside every cell, placement
spread from the flow's lower bound of the density, half of M2 and 65% of M3 left to global routing, and
its ports on the sides that face their neighbours. The second run of otf_ingress used its own constraint file and
settings, and the other runs in the table the earlier shared constraint file (625 ps on every port) and
settings. With the new ones, otf_egress has been taken through floorplan and placement only (137 ps of setup
slack at WC, no padding violation, pins on their sides).

| Unit | Cells (synthesis) | Layout |
|---|---|---|
| otf_egress | 22,269 | Three runs. The last passed clock tree synthesis and global routing with setup met and 250 hold buffers after global routing, and was in its first detailed-routing pass when it was stopped (3,533 router violations at 80% of that pass, 10.7 GB). The first of its two tries there was ended by the kernel for lack of memory at 9.6 GB, while other jobs shared the machine |
| otf_hitstore | 13,881 | Two runs. Clock tree synthesis and global routing with setup and hold met, 11,295 router violations after the first detailed-routing pass (16.7 GB), stopped by its time limit |
| otf_ingress | 26,873 | Two runs, listed as a miss. The second, with the unit's own constraints and settings, was routed to the end in 74 minutes (router peak 18.0 GB): 38,886 nets, 0 router DRC violations after four passes, WC setup 286.7 ps and hold 52.7 ps, BC setup 513.2 ps, and BC hold -179.7 ps on outputs, 11,800 um2 at 33.3% utilization. That BC hold failure came from the constraint file of that run, which held the outputs against a virtual port clock with the WC insertion of 400 ps at both corners, while the unit's own tree is about 135 ps at BC. The constraint file now checks port hold on the data path alone, against the spread of the clock trees (`doc/implementation.rst`, Hold at the ports). Re-timed with it by `scripts/syn.sh ports otf_ingress`, the routed unit keeps its setup slacks, meets hold on its outputs and fails it on its inputs (-81.1 ps at WC, -123.9 ps at BC), so its next layout must place hold buffers on the inputs. The first run, on the shared set-up, was stopped in its first detailed-routing pass (1,324 violations at 30%, 12.8 GB) |
| otf_select, otf_cfg, otf_scan, otf_hough | 69,885, 64,484, 88,723, 94,849 | not started, because only one layout at a time fits the 24 GB machine beside other work |
| otf_geom, otf_kfsched, otf_kfupd, otf_refit | 166,586, 388,517, 873,722, 203,222 | not laid out: a layout of more than about 150,000 cells does not finish within the four-hour limit of a `make pnr` run (`PNR_TIMEOUT`) |

`doc/implementation.rst` gives the flow, the constraints, the path budgets between units and what was run.

## Known issues

Targets not met, tests that fail, checks not run and weaknesses found:

- The worker's covariance invariants over the accepted register ranges are sampled, not proved. The model's
  stress runs in `dv/model/stress` (HIT_VAR_RPHI of 5, HIT_VAR_Z of 1, both ends of REF_RADIUS, the largest
  SEED_COV and scattering tables) give no failing update and no `sat` (`python3 dv/model/minor_count.py CASE
  DIR`, 6,005 updates over the nine cases), and the unit vectors hold the 28 updates of those runs that the
  previous arithmetic flagged or broke. Other register values, and updates of parents that are not positive
  semidefinite, can still reach a margin that the 18-bit mantissas of the update do not cover.
- An update whose S exceeds V by 2^15 or more (r-phi, or r-z outside the prior regime) keeps its invariants
  by taking an inverse reduced by 2^-15. This leaves about 2^-15 of H P H' more variance along the measured
  direction than the exact update, up to about 2^7 V at the largest SEED_COV with HIT_VAR_RPHI of 5, so such
  fits are less precise than the float fit. With the default registers none of the 55,743 updates of the
  first 100 events of the score seed reached the ratio, in a count with the model that no make target repeats.
- The worker's covariance checks skip the minors of a result whose saturation flag is set, as the
  specification allows (`doc/kalman.rst`, Checks): `a_minors` of `otf_kfupd_checks` and `a_cov_invariant`
  of the testbench's `otf_kf_cov_checker` apply the same rule, and both still require positive variances. A
  flagged clamp of a variance can lower a minor, so a flagged track's covariance is not checked to be positive
  semidefinite. No register value of the stress runs sets the flag.
- `unit-kfsched-refitload` fails. With one in sixteen six-layer tracks refitted in the scheduler's load phase,
  about twice the generator's refit rate, the four-event limit holds off the scan for 19 cycles. The last track
  of an event leaves at most 726 cycles after the event's last candidate, within the 800-cycle filter share
  with one refit (`doc/kfsched.rst`).
- `unit-kfsched-refitqueue` fails. With one in four six-layer tracks refitted and the refit decisions at the
  refit stage's timing, the last track of an event leaves up to 872 cycles after the event's last candidate,
  over the 800-cycle filter share, and the four-event limit holds off the scan for 341 cycles. With the refit
  queue full, as at the load of `refit_burst`, a refitted last candidate can leave 814 to 861 cycles after its
  event's last header without lane queueing (`doc/kfsched.rst`, Latency of a refitted track). The 1,440-cycle
  limit holds in `refit_burst` (at most 1,128 cycles).
- While the refit stage's queue of failing tracks is full, the stage holds off every track at its input for up
  to 7 cycles, passing tracks included, because its `track_in.ready` is taken from the registered room in its
  two queues and not from the offered track. A refitted track that follows failing tracks into a full queue is
  then held off itself for up to 6 cycles (`doc/kfsched.rst`, Latency of a refitted track). The scheduler's
  formal harness takes every track at once, so the proofs do not cover this hold-off.
- Synthesis leaves thin margins before wires on two units. The worker's worst path (44 ps, and 12 to 44 ps
  over three runs, because ABC maps it differently each time) runs from the captured hit through a
  ripple-carry subtraction into the first partial product of the prediction's multiplier, and the refit
  stage's (25 ps) from the bank's chi-square cut through the comparison of the offered track into the write
  of its queue of failing tracks. The whole block has no synthesis result.
- `make pnr` does not pass. otf_ingress is routed with no DRC violation and meets setup at both corners, but
  fails hold: at BC by 179.7 ps on its outputs under the constraints of its run, and at both corners on its
  inputs (-81.1 ps at WC, -123.9 ps at BC) when the routed database is timed with the present constraint file,
  whose port hold checks assume that the top-level tree keeps every pair of neighbouring registers within
  the unit's insertion spread at both corners. That assumption has not been checked on a top-level tree, and
  the present constraint file has not yet been through a layout. Its two runs make otf_ingress a listed miss.
  otf_egress and otf_hitstore were stopped in detailed routing on the earlier shared set-up (listed misses
  after three and two runs), and otf_select, otf_cfg, otf_scan and otf_hough have not been laid out. The M2
  settings that cleared the router's violations of otf_ingress have not been tried on the other units.
- The port budgets are taken from the worst input and output side of each unit's earlier synthesis, measured
  with 625 ps on every port, except on the connections between the scan, the scheduler and the refit stage,
  which use the needs of their own ports. The refit stage's side of its ready (150 ps) is an estimate.
- One of the four properties that the requirements ask to be proved stays bounded. The retirement bound with a
  refit is proved in full only for the first candidate of each lane with one entry per lane, and with two
  entries per lane only up to the first refit decision, because no induction over an age bound closed. The
  full bound is checked by the SVA in simulation. Tag order at egress is proved unbounded only at two slots
  with the tag narrowed to 4 bits (see `doc/formal.rst`), and it is bounded at the 8-bit tag (20 steps at two
  slots, 15 at eight).
- The scheduler's `cand.ready` follows the header bit of the offered beat also while `cand.valid` is low, and
  the scan's candidate beat comes from a queue entry that is not reset, so after reset `cand_ready` can be
  unknown at the top level until the first beat. A beat moves only with `cand.valid`, so the transfer is not
  affected. The scheduler's own reset check holds the beat at 0, and no gate-level check covers the two units
  together.
- The top-level test on a netlist (`make gate-top`) runs on a generic Yosys gate netlist of a reduced build
  (one worker, 64 entries, no refit, FIT_D0 = 0), not on ASAP7 cells, because the flow's synthesis of that
  build ran out of memory. Only the `smoke` case is run on it.
- At the default cuts a refit seldom recovers a track: 2.58 refits per event, of which 0.02 pass the cuts
  (the model's run of the `make score` events). Most refitted tracks are duplicates from a neighbouring bin or
  hit combinations that are not one track.
- Multiple scattering is added to each hit's variance, so its correlation between layers is ignored, and the
  r-phi chi-square per degree of freedom is about 0.45. The r-phi cut, set from a 1e-4 tail probability, is
  therefore looser in practice than its probability says.
- At its register defaults the vertex finder misses the target on the hard-scatter z. The reported vertex lies
  within 1 mm of the true hard-scatter z in 92.85% of the 2,000 vertex-mode events, where 95% is required
  (the model's run of the `make score-vertex` events, which a bit-exact RTL repeats). `make score-vertex` has
  not been run on the RTL.
- The top case `full_load` (events at the 128-candidate cap with four hits in every layer of every candidate
  bin, one every 240 cycles) needs more than 240 cycles per event. Events are dropped whole and lose hits to
  full link FIFOs, all flagged, and their latency exceeds the limit. No event hangs, and no track is lost or
  duplicated. The generator events that follow keep the 1,440-cycle limit.
- A link FIFO overflow flags every event from the one that meets the gap up to the one whose close finds the
  link back in step (`doc/ingress.rst`, Link FIFOs). A marker lost on every link merges its event with the
  next one, which closes under the next tag with LINK_FULL and TAG_JUMP, and no trailer carries the lost tag. A
  link that is resynchronised before it is back in step keeps flagging events until its marker matches, so a
  second fault can flag events that lost nothing to the FIFO. A link that goes late with its loss mark pending
  flags the event after the timeout in the same way, although all of that event's beats were written.
- The top-level testbench's LINK_FULL window check does not follow the late-link rule of the loss state: it
  ends a late link's window one close too early and makes no window for a gap at the end of a link's stream.
  No top case has such beats yet, and `unit-ingress` covers both. One assertion of the ingress checker
  (a link that reached a marked beat is in the loss state) is written on local nets of the checker like
  another check that did not fire in Verilator until it was written on the ports, and it has not been shown to
  fire.
- The model predicts which beats a full link FIFO discards only where a case names them (`marker_loss`). The
  testbench checks LINK_FULL of every trailer against the FIFO-full pulses it sees (`doc/verification.rst`,
  Link FIFO losses), and it compares the events of the other link overflow cases under masks, as for the other
  timing-dependent outcomes.
- After every dropped event, egress holds its start handshake low for one cycle, and longer while trailers of
  sent events are reported. The gap keeps one drop report at a time and the order that the egress proofs rely
  on (`doc/backend.rst`, Counters and status). It delays no event in the block, because the scan offers its
  next start only after a 64-row sweep.
- REF_RADIUS is limited to the radial span of the default layers (250 to 1,080 mm), so a geometry with other
  layer radii cannot set it outside that span.
- In the review of the r-z minor (`doc/design_review.rst`), taking V as V1 alone in the worker's identities
  changes 21 and 170 results of `unit-kfupd` but no accuracy figure, so only the comparison with the model
  covers that term. The first row of the review of the refit queue has no fix-undone check, because its fix
  corrects a document.

## Folders

| Folder | Contents |
|---|---|
| `rtl/` | One folder per unit with its `.f` file list, `rtl/otf.f` for the whole design, `rtl/checks.f` for the bound checkers |
| `dv/` | Top-level testbench, checkers and cover points, unit testbenches, gate-level reset testbenches, the Python model and generator, case definitions in `dv/tests/cases/`, coverage exclusions |
| `doc/` | Specification, design review table, verification plan, coverage, formal and implementation notes |
| `formal/` | SymbiYosys harnesses |
| `syn/` | Synthesis and layout set-up for the ASAP7 flow |
| `sw/` | Register header |
| `scripts/` | Test, coverage, mutation, formal, synthesis and gate-level runners, the generator of the worker's constant tables |
