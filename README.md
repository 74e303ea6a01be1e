# Otoro-TF

Otoro-TF is a track finder and fitter for one phi sector of a six-layer barrel silicon tracker, written in
SystemVerilog as the whole job of a trigger-card chip. Twelve 64-bit hit links feed a 32 x 64 r-phi Hough
transform, whose candidates are fitted by six pipelined fixed-point Kalman workers. Fitted helices leave on a
128-bit AXI4-Stream in event order, each event closed by a trailer word. The block is configured over APB4
and runs on one 480 MHz clock.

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
                                          Kalman update       256 entries, best four
                                                                    |
                                          otf_egress <-------- otf_select
                                          reorder, trailers,   cuts, duplicate removal,
                                          drop records         overlap flag
                                               |
                                          128-bit track stream
```

## Features

What this release contains and what runs end to end under the top-level testbench:

- Twelve never-stalled hit links with 256-beat FIFOs, markers in reserved entries, zipper merge per layer,
  alignment by majority tag with recovery from missing, late, malformed and out-of-step markers, the
  post-reset flush, and the 2,048-hit cap.
- A 4,096-module geometry table in sixteen blocks owned by layers, local-to-global conversion with a
  20-stage CORDIC, phi relative to the sector centre with wrap at plus or minus pi, and the bend window.
- A double-buffered hit store and a 32 x 64 Hough array of systolic column cells with four hits per bin,
  write forwarding that checks buffer and row, and clearing after reset.
- A scan overlapped with the candidate build, the layer majority register and the 128-candidate cap.
- A Kalman scheduler with 256 entries of four states over six lanes, layers filtered in increasing order of
  hit count, best-four expansion, and admission of at most four events.
- Six four-parameter fixed-point Kalman workers (q/pT, phi, cot(theta), z) with multiple scattering tables,
  a reciprocal table refined by Newton steps, upper-triangle covariance and saturation flags.
- Select with both chi-square cuts, the pT cut, bin-consistency duplicate removal and the overlap flag.
- Egress with eight event slots, in-order output, trailers, and whole-event drops with run-length drop
  records.
- APB4 registers with shadows, two banks switched at event boundaries, counters for every error case, and
  the geometry table window. A C header for software is in `sw/otf_regs.h`.

The specification is `doc/interface.rst`, which includes the unit sections. The register map is in
`doc/registers.rst`.

## Using it

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped build |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make test` | Unit testbenches and the directed top-level cases against the bit-exact model |
| `make mutants` | One-line RTL faults from `dv/mutants/mutants.tsv`, each run against its test |
| `make random` | 200 generator events with output backpressure |
| `make score` | 2,000 generator events, scored against the requirements' targets |
| `make formal` | SymbiYosys proofs at reduced sizes |
| `make synth` | Unit synthesis and slow-corner timing on ASAP7 (needs `FLOW_HOME`) |
| `make pnr` | Unit layout with the sign-off checks on ASAP7 (needs `FLOW_HOME`) |
| `make unit-NAME` | One unit testbench |

`make test` is the test command that CI runs.

## Measured results

All figures below were measured in this release. The requirements' targets are scored on 2,000 events of
the seeded generator (100 helical tracks per event with multiple scattering, hit smearing and noise hits) by
`make score`, which runs the events through `otf_top` in Verilator, requires every output word to match the
bit-exact model, and then scores the output against the generator's truth and a float64 Kalman fit. The
score run was made before the STATUS.LATE_LINKS field was connected, which is the only RTL change since and
does not touch the track path.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Accuracy q/pT | 99% within 10% of the float fit's RMS resolution | 99.95% | `make score` |
| Accuracy phi0 | 99% within 10% of RMS | 99.90% | `make score` |
| Accuracy cot(theta) | 99% within 10% of RMS | 99.80% | `make score` |
| Accuracy z0 | 99% within 10% of RMS | 99.84% | `make score` |
| Accuracy chi-square | 99% within 5% | 99.28% | `make score` |
| Accuracy, all five at once | 99% of matched tracks | 99.19% | `make score` |
| Finding efficiency | at least 97% of tracks at pT >= 3 GeV with hits in 5 or more layers | 98.44% (52,676 of 53,511) | `make score` |
| Fakes | at most 5% of output tracks | 0.00% (0 of 52,888) | `make score` |
| Throughput | one event every 240 cycles, no drops | period 240, no event dropped, lost or cut | `make score` |
| Latency | last track within 1,440 cycles of the event's last hit | at most 956 cycles, mean 750 | `make score` |
| Bit-exact agreement | every output word equals the model's | 54,888 words of 2,000 events, all equal | `make score` |

Of the output tracks, 131 (0.25%) repeat a track already matched in the same event. They are not counted as
fakes.

| Other measurement | Result | Where |
|---|---|---|
| Directed and random top-level cases | 20 cases, all pass, every word compared except where the interface specification marks an outcome as timing-dependent | `make test` |
| Random run, 200 generator events with 10% output backpressure | passes, every word and counter equal to the model | `make random` |
| Unit testbenches | 8 units, all pass | `make test` |
| Mutation table | 30 deliberate faults: 28 killed by their tests, 2 survive and are waived as equivalent with their reasons in the table | `make mutants` |
| Formal proofs | 16 tasks, all pass, every one bounded (depths 10 to 40) | `make formal`, see `doc/formal.rst` |
| Unit synthesis at 480 MHz, slow corner, before placement | 8 of 10 units synthesized (otf_kfsched and otf_kfupd not run), all with positive slack (76 ps to 1,019 ps) | `make synth` (`scripts/syn.sh synth UNIT`), see `doc/implementation.rst` |
| Scan time of a 100-candidate event | 241 to 257 cycles from one buffer release to the next | `make unit-scan` |
| Scheduler at one 100-candidate event every 240 cycles | 11.7 updates per candidate, 69% of the six workers busy | `make unit-kfsched` |

Place and route runs unit by unit, with the Hough array at 8 columns, because several units alone exceed
40,000 cells. `doc/implementation.rst` gives the flow and what was run.

## Known issues

Features of the requirements that are not built yet, targets not met, and checks not run:

- The five-parameter fit (FIT_D0 = 1) is not built. The worker's structure takes a fifth parameter, but the d0
  numerics, seed and export are not written, so only FIT_D0 = 0 is a shipped build, and the top's default is 0
  where the requirements name 1.
- The refit (HIT_DROP_REFIT = 1, otf_refit) is not built. The top stops at elaboration with that setting. The
  ranking rule for the dropped hit and its test case are written in `doc/verification.rst`.
- Lint runs on the one shipped build (FIT_D0 = 0, HIT_DROP_REFIT = 0). The other three combinations are not
  linted because they are not built.
- The scan takes about 2.4 cycles per candidate of the generator's mix, against the 1.5 of the plan, because
  every candidate needs a header beat without hits. An event of 100 candidates needs 241 to 257 cycles and
  one of 128 candidates 325. The generator's events average fewer candidates and the 2,000-event run keeps the
  240-cycle period, but a run of many large events would fall behind.
- The default CHI2_CUT_RZ is 64, looser than the r-phi cut, because the MS_Z tables are indexed by q/pT only
  and are computed at eta = 0, and the zT seed prior (sigma of 128 mm, limited by the covariance format) adds to
  the r-z chi-square of steep tracks. With a cut of 32 the efficiency was 85%.
- Multiple scattering is added to each hit's variance, so its correlation between layers is ignored.
- The worker's latency is 48 cycles against the plan's 40, and the inverse takes two Newton steps where the
  requirements name one, because the first z update starts from a prior about 2^18 times wider than the hit
  and needs the second step and 27-bit mantissas to keep the r-z covariance positive definite.
- Synthesis of otf_kfsched and otf_kfupd, the timing of the assembled design, and `make pnr` have not been
  run to completion. The one layout started (otf_egress) was stopped by its time limit in detailed routing, so
  it has no sign-off result. The gain and update stages of the worker met 480 MHz only after buffering in a
  block-level trial, with almost no margin, and geom keeps 76 ps of slack before wires on the path from the
  bank-selected PHI_ROW_SCALE into its row multiplier.
- CI (`.ci/run`: lint, elab, mutants and test) takes about 20 minutes on an 8-core machine (lint 1, elab 3,
  mutants 11, test 5), against the ten-minute aim. Most of it is the thirty mutant builds and the Verilator
  build of the top-level testbench.
- Formal results are bounded. abc pdr did not converge on the ingress harnesses. The ingress FIFO depth and
  the egress slot count are package constants, so a full FIFO is checked only in simulation and the two-slot
  egress proof reads a derived copy of the package.
- Coverage (90% of lines and branches) is not measured yet.
- The gate-level simulation of a synthesized netlist from X in Icarus has not been run.
- The model does not predict which beats a full link FIFO discards. The testbench compares the events of the
  link overflow case under masks, as for the other timing-dependent outcomes.
- After every dropped event, egress holds its start handshake low for one cycle.
- Ingress checks the beats straight from the link inputs. The top does not register them, which adds logic to
  the input path.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | One folder per unit with its `.f` file list, `rtl/otf.f` for the whole design, `rtl/checks.f` for the bound checkers |
| `dv/` | Top-level testbench, checkers, unit testbenches, the Python model and generator, case definitions in `dv/tests/cases/` |
| `doc/` | Specification, design review table, formal and implementation notes |
| `formal/` | SymbiYosys harnesses |
| `syn/` | Synthesis and layout set-up for the ASAP7 flow |
| `sw/` | Register header |
| `scripts/` | Test, mutation, formal and synthesis runners, the reciprocal table generator |
