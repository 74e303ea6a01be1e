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
  whose r-z block is formed from that minor, so no update has to resolve it from the stored words. Covariance
  elements next to a variance below 256 LSB are rounded up on the diagonal and toward zero elsewhere, so that
  the rounding to the stored word never lowers a 2x2 minor.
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
| `make synth` | Unit synthesis and slow-corner timing on ASAP7 (needs `FLOW_HOME`) |
| `make synth-top` | Synthesis of the whole block at full size |
| `make pnr` | Unit layout with the sign-off checks on ASAP7 (needs `FLOW_HOME`) |
| `make gate` | Unit netlists simulated in Icarus from X through reset, every control output checked for X and Z |
| `make gate-top` | Top-level `smoke` case on a Yosys gate netlist of a reduced build (no refit, one worker, 64 entries) in Verilator, outside CI (about 2 hours and 10 GB) |
| `make unit-NAME` | One unit testbench |

`make test` is the test command that CI runs. `.ci/run` runs lint, elab, test, mutants, formal and coverage in
two chains side by side. `NPROC` sets the number of jobs (the machine's core count by default), and the
Verilator builds use ccache when it is installed, with the cache in `build/ccache`.

## Measured results

The requirements' targets are scored on 2,000 events of the seeded generator (100 helical tracks per event
with multiple scattering, hit smearing and noise hits) by `make score`. It runs the events through `otf_top`
(default build) in Verilator, requires every output word to match the bit-exact model, and then scores the
output against the generator's truth and against a float64 Kalman fit of exactly the hits the model chose for
each track. The figures below were measured on the worker with the directed rounding of its small covariance
elements.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Accuracy q/pT | 99% within 10% of the float fit's RMS resolution | 100.00% | `make score` |
| Accuracy phi0 | 99% within 10% of RMS | 99.97% | `make score` |
| Accuracy cot(theta) | 99% within 10% of RMS | 100.00% | `make score` |
| Accuracy z0 | 99% within 10% of RMS | 99.93% | `make score` |
| Accuracy d0 | no separate target, same rule | 99.99% | `make score` |
| Accuracy chi-square | 99% within 5% | 99.63% | `make score` |
| Accuracy, all at once | 99% of matched tracks | 99.54% | `make score` |
| Finding efficiency | at least 97% of tracks at pT >= 3 GeV with hits in 5 or more layers | 98.48% (52,698 of 53,511) | `make score` |
| Fakes | at most 5% of output tracks | 0.00% (0 of 53,115) | `make score` |
| Throughput | one event every 240 cycles, no drops | period 240, no event dropped, lost or cut | `make score` |
| Latency | last track within 1,440 cycles of the event's last hit | at most 1,108 cycles, mean 930, measured before the refit ranking was shared (known issues) | `make score` |
| Bit-exact agreement | every output word equals the model's | 55,115 words of 2,000 events, all equal | `make score` |

Of the output tracks, 341 repeat a track already matched in the same event. They are not counted as fakes.
The refit stage makes 2.58 refits per event (at most 12), and 0.02 refitted tracks per event pass the cuts.
The mean chi-square per degree of freedom of matched true tracks is 0.44 to 0.46 in r-phi and 0.86 to 0.89 in
r-z over the four |eta| bins up to 1, in the RTL and the float fit alike.

| Other measurement | Result | Where |
|---|---|---|
| Unit and top-level tests | 10 unit tests, the refit stage's four-parameter run, the scheduler's refit-load run and 36 top-level cases on the default build, 5 cases on the other three builds. RESULTS-PENDING Every output word is compared except where the interface specification marks an outcome as timing-dependent | `make test` |
| Coverage of the RTL over `make test` | lines 99.7%, branches 98.6% (target 90% each), 45 of 45 cover points hit | `make coverage`, see `doc/coverage.rst` |
| Mutation table | 33 deliberate one-line faults: 29 killed by their tests, M05 and M35 survive and are waived as equivalent with their reasons in the table, M37 survives and is proved equivalent by eqy, and M39 survived because its line in `otf_kf_predict` was a shift cut to the bits where both shifts agree; that line is now written as the bit slice it is, and the table's row for it is to be redrawn | `make mutants` (figures of the previous table) |
| Formal proofs | 19 tasks at reduced sizes, all pass, every one bounded (depths 10 to 51), the retirement bound with a refit among them | `make formal`, see `doc/formal.rst` |
| Refit under load | about 32 refits per event at one event every 240 cycles: worst latency 1,128 cycles (mean 1,043), and 1,967 cycles with 40% output backpressure and a 1,500-cycle output stall, which has no limit. The queue of failing tracks filled in 88 cycles and held off failing tracks in 62 cycles, at most 5 in a row | `make test` (`refit_burst`, `refit_burst_stall`) |
| Scan time of an event | 175 to 177 cycles for 100 candidates and 212 for 128, from one buffer release to the next | `make unit-scan` |
| Scheduler at one 100-candidate event every 240 cycles | 11.7 updates per candidate, 71.7% of the six workers busy, last track at most 468 cycles after the event's last candidate | `make unit-kfsched` |
| Worker | 42 stages, every multiply at most 27 x 18 bits, bit-exact with the model on 9,042 updates of each of the two fits, 700 of them at the ends of the register ranges | `make unit-kfupd` |
| Refit ranking, with d0 in the prediction | of 142 refitted tracks with one displaced hit, the ranking names that hit in 130 (FIT_D0 = 1), and in 138 of 146 in the four-parameter build | `make unit-refit`, `make unit-refit-d0off` |
| Refit decision latency | 39 cycles from a failing track's arrival to its refit command with the queue empty, 127 at most with the queue full (bound 128), and a release after 2 to 6 cycles | `make unit-refit` |
| Unit synthesis at 480 MHz, slow corner, before placement | all 11 units with positive slack, from 45 ps (otf_kfupd, 831,838 cells, measured before its narrow arithmetic) and 142 ps (otf_kfsched) to 1,066 ps; every path between units budgeted and met. Six rows predate later changes (`doc/implementation.rst` lists them) | `make synth`, see `doc/implementation.rst` |
| Gate-level start from X | the synthesized netlists of otf_egress, otf_ingress and otf_cfg leave reset with every control output known, in Icarus with the ASAP7 cell models | `make gate` |
| Gate-level top-level test | `smoke` passes bit-exact on a 1.52-million-cell generic Yosys netlist of the reduced build, not on ASAP7 cells, made from the RTL before the narrow worker | `make gate-top` |

Place and route runs unit by unit, with the Hough array at 8 columns, because several units alone exceed
40,000 cells. `doc/implementation.rst` gives the flow, the path budgets between units and what was run.

## Known issues

Targets not met, tests that fail, checks not run and weaknesses found:

- `unit-kfsched-refitload` fails. With one in sixteen six-layer tracks refitted in the scheduler's load phase,
  about twice the generator's refit rate, the four-event limit holds off the scan for 19 cycles. The last track
  of an event leaves at most 726 cycles after the event's last candidate, within the 800-cycle filter share with
  one refit (`doc/kfsched.rst`). At the top level the limit of 1,440 cycles holds with about 32 refits per event
  (`refit_burst`, at most 1,128 cycles).
- The refit stage was changed to one ranking datapath shared by the layers after the last runs of `make test`,
  `make score`, `make random`, `make coverage`, `make mutants` and `make formal`, which were not repeated. On the
  new stage `make lint`, the elaboration checks of the two builds with the refit stage, `unit-refit`,
  `unit-refit-d0off`, `unit-kfsched`, `unit-kfsched-refitload`, the top cases `smoke`, `refit_noise_l1`,
  `refit_fail_again`, `refit_burst`, `refit_burst_stall` and `full_load` on the default build, `smoke` and
  `random_bp` on the four-parameter build with the refit stage, and the refit mutation rows M35 and M40 were
  run. All these tests pass but `unit-kfsched-refitload`, M40 is killed and M35 survives under its waiver. The
  stage's decisions are unchanged, and a failing track's command comes 39 cycles after it arrives (34 before),
  or up to 128 with the queue full, so the latency figures of `make score` and the coverage figures are those
  of the previous stage.
- While the refit stage's queue of failing tracks is full, a failing track is held off at the stage's input for
  up to 7 cycles, and the tracks behind it in the scheduler's output FIFO wait with it, passing tracks
  included, because the scheduler offers its tracks in one stream. Only a passing track at the head of that
  stream goes through a full queue.
- The refit stage's `track_in.ready` depends on the offered track through the chi-square comparison, so a
  combinational path runs from the scheduler's output FIFO through the stage and back to the FIFO's pop logic.
- The scheduler's formal harness takes every track at once and decides within its own short refit latency, so
  the proofs do not cover the refit stage's hold-off of the scheduler's output.
- The top case `kf_small_var` fails. Its testbench checker tests every worker update, flagged or not, and with
  HIT_VAR_RPHI of 1 on every layer (below the supported floor of 5, a 10 um r-phi resolution at 1,080 mm) one
  update descends from an r-phi update whose S over V exceeded 2^16 and was flagged. That parent keeps
  nonnegative 2x2 minors but is not positive semidefinite, so even the exact update of its words gives a
  negative q/pT-phiT minor. The four negative cot(theta)-zT minors of the previous worker in this case are gone
  (directed rounding, `doc/kalman.rst`, Covariance update), and with HIT_VAR_RPHI of 5 the model gives no
  failing update in the case.
- At the low ends of the register ranges the worker does not keep its covariance invariants in every update.
  With HIT_VAR_RPHI of 5 on the layer of a candidate's first hit, the first r-phi update has S over V of about
  2^18, above the resolve bound of 2^16, and sets `sat`, so every such candidate is flagged (276 of the 280
  updates of the unit test's four settings with that variance). With HIT_VAR_RPHI of 5 (or 43) on every layer
  and HIT_VAR_Z of 1 on some or all layers, the model's stress runs in `dv/model/stress` give 5 to 17 updates
  per run that break an invariant, all in candidates an earlier update flagged, which the top-level checker
  tests and the worker's own checker does not; with HIT_VAR_RPHI at a 10 um resolution for each layer's radius
  they give none. Without `sat`, HIT_VAR_Z of 1 on every layer still gives 6 negative cot(theta)-zT minors in
  the 2,068 updates of `range_z1_a.json` and `range_z1_b.json` (all in the first, at REF_RADIUS 250 to 750
  mm): the r-z words fall to a few LSB, where the
  errors of U (whose LSB is 4 LSB of P(i, 3)) and of S11 (whose LSB is one LSB of V1) are a large part of them.
  Removing these causes needs U and S formed with an exponent taken from the parent's words instead of fixed
  LSBs, and a first r-phi update that does not cancel (for example the identities of the prior regime applied
  to the seed's r-phi block). `python3 dv/model/minor_count.py CASE DIR` counts the failing updates of a case
  in the model.
- The worker has not been synthesized since its arithmetic was narrowed. Its new single-cycle steps
  (leading-bit searches followed by a variable shift, the sums of the identity terms, the placing of U00^2 /
  S00 against P(0, 0), and the choice of a directed covariance element after its sum) are not timed, and the
  figures in `doc/implementation.rst` are those of the previous worker. Each worker now holds four copies of
  the reciprocal table.
- The top case `kf_range_ends` fails in its first setting, HIT_VAR_RPHI at 5 and HIT_VAR_Z at 1 on every layer
  with every SEED_COV at 2^27 - 1. The worker must keep its covariance invariants over the accepted ranges of
  its registers, but a narrow update on layer 2 or 3 after the first two r-z updates, from a parent that
  already carries the saturation flag, leaves a negative cot(theta)-zT minor (3 such updates in the model) and
  the testbench's covariance checker stops the run in the first event. Its later settings (both variances at
  65,535, REF_RADIUS at 250 and 1,080 mm) have been run in the model only.
- The two covariance checks of the worker differ on flagged results. `a_minors` of `otf_kfupd_checks` skips a
  result whose saturation flag is set, while `a_cov_invariant` of the testbench's `otf_kf_cov_checker` checks
  every result of a parent with nonnegative minors. The failures of `kf_range_ends` and most of those of
  `kf_small_var` are seen only by the second.
- At the default cuts a refit seldom recovers a track: 2.58 refits per event, of which 0.02 pass the cuts
  (the model's run of the `make score` events). Most refitted tracks are duplicates from a neighbouring bin or
  hit combinations that are not one track.
- Multiple scattering is added to each hit's variance, so its correlation between layers is ignored, and the
  r-phi chi-square per degree of freedom is about 0.45. The r-phi cut, set from a 1e-4 tail probability, is
  therefore looser in practice than its probability says.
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
- The refit stage with its shared ranking layer has no synthesis result. Its run with the settings of
  `make synth` reached the one-hour synthesis limit of `scripts/syn.sh` while mapping the 75th of its modules
  one by one, so the stage's target of a quarter of the 914,320 cells of the six-layer stage and positive slack
  at 480 MHz is not shown, and its row in `doc/implementation.rst` is that of the six-layer stage.
- The whole block has no synthesis result: the run keeping every module was stopped after 2 hours 48 minutes,
  before technology mapping. The paths across unit boundaries are budgeted from the unit runs
  (`doc/implementation.rst`), and six unit rows there predate later changes. The previous worker had 45 ps of
  slack before wires, on a ripple-carry subtraction that feeds a multiplier in the same stage.
- `make pnr` does not pass. With the ports timed against a virtual clock that carries 400 ps of clock latency,
  `otf_egress` and `otf_hitstore` pass clock tree synthesis and global routing with setup and hold met.
  `otf_hitstore` left 11,295 router violations after its first detailed-routing pass, mostly M2 end-of-line
  rules between standard cells, and its router needed 16.7 GB. `otf_egress` was stopped in detailed routing for
  lack of memory. No unit has been routed to the end, and no other unit was started.
- The top-level test on a netlist (`make gate-top`) runs on a generic Yosys gate netlist of a reduced build, not
  on ASAP7 cells (the flow's synthesis of that build ran out of memory), and it was last run on the RTL before
  the narrow worker, the scheduler's lane choice by work and geom's step clamp.
- Formal results are bounded. The retirement bound with a refit is proved in full only for the first
  candidate of each lane with one entry per lane, and with two entries per lane only up to the first refit
  decision. The release-once properties are checked to depths 30 and 24. The full bound is checked by the
  SVA in simulation. abc pdr did not converge on the scheduler or the ingress harnesses.
- Sixteen branch and block points of the RTL are not hit by `make test` (`make coverage` lists them in
  `build/missed.txt`). `doc/coverage.rst` explains the fourteen of an earlier run.
- `.ci/run` took 1,791 s (30 minutes) on a clean clone on an eight-core machine (lint 115 s, formal 546 s,
  test 974 s, coverage 1 s, mutants 816 s, elab 326 s, in two chains side by side). That run failed only in
  the mutation step, on row M28, whose line had moved. The table was then updated and M28 was run alone and
  killed, and the whole run was not repeated.
- The model predicts which beats a full link FIFO discards only where a case names them (`marker_loss`). The
  testbench checks LINK_FULL of every trailer against the FIFO-full pulses it sees (`doc/verification.rst`,
  Link FIFO losses), and it compares the events of the other
  link overflow cases under masks, as for the other timing-dependent outcomes.
- After every dropped event, egress holds its start handshake low for one cycle, and longer while trailers of
  sent events are reported. The gap keeps one drop report at a time and the order that the egress proofs rely
  on (`doc/backend.rst`, Counters and status). It delays no event in the block, because the scan offers its
  next start only after a 64-row sweep.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | One folder per unit with its `.f` file list, `rtl/otf.f` for the whole design, `rtl/checks.f` for the bound checkers |
| `dv/` | Top-level testbench, checkers and cover points, unit testbenches, gate-level reset testbenches, the Python model and generator, case definitions in `dv/tests/cases/`, coverage exclusions |
| `doc/` | Specification, design review table, verification plan, coverage, formal and implementation notes |
| `formal/` | SymbiYosys harnesses |
| `syn/` | Synthesis and layout set-up for the ASAP7 flow |
| `sw/` | Register header |
| `scripts/` | Test, coverage, mutation, formal, synthesis and gate-level runners, the generator of the worker's constant tables |
