Kalman scheduler
================

The Kalman scheduler (``otf_kfsched``) takes candidates from the scan, fits each one layer by layer on the
Kalman workers, and hands one fitted track per candidate to select. It owns a table of ``NUM_ENTRIES``
candidate entries split over ``NUM_WORKERS`` lanes, one lane per worker. A candidate is admitted into one
lane and stays there until its track leaves. While a candidate waits for the results of one layer, other
candidates of the same lane issue their updates, so the worker stays busy.

The track of a candidate depends only on the contents of its beats and on the configuration bank named in
its header. The lane it lands in, the other candidates in flight and any backpressure change when the track
leaves, never what it contains.

Parameters and ports
--------------------

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Parameter
     - Default
     - Meaning
   * - ``NUM_WORKERS``
     - 6
     - Lanes and workers
   * - ``NUM_ENTRIES``
     - 256
     - Candidate entries over all lanes
   * - ``NUM_EVENTS``
     - 4
     - Events whose candidates the scheduler holds at once
   * - ``WORKER_LATENCY``
     - 48
     - Cycles from a request to its result on ``kf``, which must equal ``KfLatency`` of the worker
   * - ``MAX_BURST``
     - 16
     - Longest burst. The worker latency must exceed it, which elaboration checks
   * - ``NUM_COLS``, ``NUM_ROWS``, ``FIT_D0``
     - 32, 64, 0
     - Passed to ``otf_kf_seed``

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Port
     - Type
     - Use
   * - ``clk``, ``rst_n``
     - input
     - Clock and synchronous active-low reset
   * - ``cfg``
     - ``otf_cfg_if.unit``
     - Configuration banks, read for the seed covariance
   * - ``cand``
     - ``otf_cand_if.dst``
     - Candidate beats from the scan
   * - ``kf[NUM_WORKERS]``
     - ``otf_kf_if.sched``
     - One worker per lane
   * - ``track``
     - ``otf_track_if.src``
     - Fitted tracks toward select
   * - ``idle``
     - output
     - High when no candidate is held, staged or in a pipeline

Entries are split over the lanes as evenly as possible, the first lanes taking the remainder. The full build
has 43, 43, 43, 43, 42 and 42 entries.

Filtering
---------

This section is the model of the scheduler. Every track field follows from it.

Candidate hits
~~~~~~~~~~~~~~

A candidate arrives as a header beat and one to three hit beats. Each layer *l* has a hit list, empty at the
header. The hit beats are taken in order, and within a beat the positions *i* = 0 to 7 with ``hit_valid[i]``
set are taken in increasing *i*. Each such hit (``cand_hit_t``: layer, idx, pos) is appended to the list of
its layer. The list of layer *l* has *n*\ :sub:`l` hits, and hit *k* of the list is numbered *k* = 0 to
*n*\ :sub:`l` - 1. The ``counts`` field of the header is not used.

The scan never sends more than four hits of one layer or a layer number above 5. Such a hit is not stored,
and a checker flags it.

Layer order
~~~~~~~~~~~

The layers with at least one hit are processed in increasing order of *n*\ :sub:`l`. Layers with the same
count are processed in increasing layer number. Layers without hits are skipped. For example, counts of
(2, 1, 1, 0, 2, 1) for layers 0 to 5 give the order 1, 2, 5, 0, 4.

Kept states
~~~~~~~~~~~

A state record holds a ``kf_state_t``, and for each layer a chosen flag, the number *k* of the chosen hit and
the chi-square increment of that update. The total chi-square of a record is ``chi2_rphi + chi2_rz`` of its
state as a 17-bit unsigned sum.

The kept list holds one to four records, ordered best first. Before the first layer it holds only the seed.
The seed state is the output of ``otf_kf_seed`` for the header's ``col`` and ``row`` and the configuration
bank ``cfg.bank[hdr.bank]``, and no layer is chosen.

For each layer *L* of the order, one update is requested for every pair of a kept record and a hit of *L*.
The children are numbered in issue order: for each kept record *p* in best-first order, for each hit *k* of
the list in list order, child *c* = *p* x *n*\ :sub:`L` + *k*. A burst therefore has at most 16 children.

Each request carries ``layer`` = *L*, ``bank`` = ``hdr.bank``, ``state`` = the state of record *p* and ``hit``
= ``pos`` of hit *k*. The child record takes the ``state`` of the result and the parent's layer choices, and
adds for layer *L* the chosen flag, the hit number *k* and the increment ``dchi2_rphi + dchi2_rz`` limited to
65,535.

The new kept list is made of the four children with the lowest total chi-square, sorted by total. Children
with equal totals are kept in issue order (lower *c* first), so the list is the first four entries of a
stable sort of the children by total. It replaces the previous list. A child whose ``state.sat`` is set
competes like any other child and keeps its flag.

Track
~~~~~

After the last layer the first record of the kept list is the track. A candidate without any hit gives the
seed as its track.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - ``track_t`` field
     - Value
   * - ``slot``, ``cand``, ``col``, ``row``, ``bank``
     - From the header
   * - ``state``
     - State of the best record
   * - ``layer_mask``
     - Bit *l* set for every layer with at least one hit
   * - ``hit_idx[l]``
     - ``idx`` of the chosen hit of layer *l*, zero for a layer without hits
   * - ``dchi2[l]``
     - Increment of the chosen update of layer *l*, zero for a layer without hits
   * - ``refit``
     - Zero

Order and timing
~~~~~~~~~~~~~~~~

Tracks leave in any order, which is free, because egress places each track by slot and candidate id. The
requests of one candidate appear on the worker of its lane in the order above, each burst in consecutive
cycles. How the bursts of different candidates interleave, and the ``tag`` of each request, depend on
timing and are not part of the model.

Flow control
------------

Admission
~~~~~~~~~

Hit beats are always accepted. A header beat is accepted when both of these hold:

* an entry is free in some lane after the candidates already accepted are counted, and
* the scheduler holds candidates of fewer than ``NUM_EVENTS`` events, or the header's ``slot`` is one of them.

Otherwise ``cand.ready`` stays low until an entry is freed or an event leaves. An event leaves the scheduler
when its last held candidate leaves on ``track``. ``cand.ready`` is low during reset.

Two cycles after the last beat of a candidate, the candidate is committed to the lane with the most free
entries (the lowest lane number on a tie) and to the lowest free entry of that lane.

Issue
~~~~~

Each lane issues one burst at a time, one request per cycle on its worker, and a new burst can follow in
the next cycle. The candidates whose next burst is waiting are served in the order in which they were
admitted, which is oldest event first and then lowest candidate id because the scan sends events in order
and candidates in id order. Each result returns with the tag of its request (lane-local entry and child
number), and the children overwrite the candidate's records in place. This is safe because the worker
latency exceeds the longest burst, so every parent has been read before the first child is written. A
candidate can issue its next burst once the last child of the current one has been inserted.

Retirement
~~~~~~~~~~

After its last layer a candidate's best record is read and sent to a holding register of its lane. Reading
a track takes one cycle of the lane's state memory and is done between bursts, ahead of any waiting burst.
The lanes share the ``track`` output through a round-robin arbiter and a two-entry FIFO. The entry is freed
when the track leaves its holding register. Every admitted candidate produces exactly one track.

With the ``track`` output never held off, a candidate leaves within *B* cycles of its commit, where *E* is
the number of entries of its lane and *L* the worker latency:

   *B* = (*E* - 1)(6 x 16 + 1) + 6(2 x 16 + *E* + *L* + 8) + 8

The first term covers the bursts of every candidate admitted earlier, which are served first, and the
second covers six layer steps of the candidate itself, each waiting for one burst in progress and one track
read per held entry. For 43 entries and a latency of 48 the bound is 4,868 cycles. Cycles in which a track
waits at the output of the lane are not counted.

Lane pipeline
-------------

Each lane works in the stages below. One operation (a burst or a track read) is chosen per cycle in which the
previous one ends, so bursts follow each other without a gap.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Stage
     - Work
   * - Pick
     - The oldest entry waiting for its next burst, or the oldest entry waiting for its track read, is chosen
       from an age matrix over the lane's entries and loaded into the operation register.
   * - Operation
     - The operation register steps through the (kept record, hit) pairs, one per cycle, and starts the
       seed, which takes two cycles.
   * - Fetch
     - The state memory is read at the record of the pair, and the hit memory of the layer (all six for a
       track read) at the entry.
   * - Data
     - The parent is taken from the state memory, or from the seed before the first layer. The request is
       registered and its parent's layer choices are written to the flight memory, which keeps them until the
       result returns.
   * - Result
     - The result is registered and its flight record is read. The child's total and its increment are formed.
   * - Insert
     - The child is placed in the best-four list of the burst being returned.
   * - Write
     - A kept child is written to the state memory at the location it took. After the last child of a burst
       the entry's kept list and layer progress are updated.

A layer step of a burst of *n* updates takes *L* + *n* + 7 cycles from the cycle in which the entry becomes
ready until it is ready again. A candidate of six one-hit layers therefore needs at least 6(*L* + 8) + 10
cycles, about 346 at a latency of 48.

Memories
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Memory (per lane)
     - Words x bits
     - Contents
   * - State
     - 4 *E* x 687
     - Four records per entry (``kf_state_t``, chosen flags, hit numbers and increments per layer)
   * - Hits
     - 6 of *E* x 260
     - Per layer, the four hits of each entry (``idx`` and ``pos``)
   * - Flight
     - 64 x 120
     - Per request in flight, the parent's layer choices, the layer, the hit number and a last-child flag

The entry table (status, header fields, remaining layers, kept list) and the age matrix are held in flops.

Checks
------

Bound checker modules hold these properties as concurrent assertions.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Property
     - Checker
   * - An entry is committed only while free, and released only after its track read
     - ``otf_kfsched_lane_checks``
   * - Every entry leaves within the bound *B*
     - ``otf_kfsched_lane_checks``
   * - Results return exactly ``WORKER_LATENCY`` cycles after their request, with its tag
     - ``otf_kfsched_lane_checks``
   * - No child is written to an entry whose burst is still issuing
     - ``otf_kfsched_lane_checks``
   * - The flight memory never overflows, and no result arrives without a request
     - ``otf_kfsched_lane_checks``
   * - At most ``NUM_EVENTS`` events are held
     - ``otf_kfsched_checks``
   * - Every track belongs to an admitted candidate, and no more candidates are held than entries
     - ``otf_kfsched_checks``
   * - Beats arrive as a header and then hit beats, never more than four hits of a layer
     - ``otf_kfsched_checks``
   * - A track stays valid and unchanged until it is taken
     - ``otf_kfsched_checks``
   * - The output FIFO is never pushed while full or popped while empty
     - ``otf_kfsched_fifo_checks``

Verification
------------

The unit testbench (``make unit-kfsched``) runs the scheduler at full size with six stub workers of latency
48 and the seed module of the worker. The stub worker derives each child and both increments from a hash of
the parent state and the hit, so equal totals are frequent and the tie rule is exercised. A Python model of
the filtering rules above, with the same stub worker, gives the expected track of every candidate, and every
track is compared in full. The test starts with a reset while the first candidates are in the filter, checks
that ``cand.ready`` and ``track.valid`` stay low during it, presents the first beat again in the first cycle
after it, and then runs four phases.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Phase
     - Candidates
   * - Directed
     - Six candidates: the layer order example above, full bursts of 16, a single hit, 24 hits, holes in
       ``hit_valid`` and header counts that disagree with the beats
   * - Random
     - 401 candidates over ten events with random hit counts, random gaps on ``cand`` and the ``track`` output
       held off 20% of the time
   * - Load
     - Twelve events of 100 candidates at the mix of a five-of-six majority (11.7 updates per candidate), one
       event every 240 cycles
   * - Stress
     - Six events of 100 candidates of 6 to 18 hits (32.9 updates per candidate), sent as fast as admitted

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Result
     - Load
     - Stress
   * - Cycles held off at ``cand``
     - 0
     - 534
   * - Updates per cycle over six workers
     - 4.14
     - 5.11
   * - Candidate latency, mean and maximum (cycles)
     - 429, 617
     - 1,074, 1,659
   * - Last candidate of an event to its last track, maximum (cycles)
     - 521
     - 1,592
   * - Fewest free entries
     -
     - 0
   * - Updates per cycle while fewer than 16 entries are free
     -
     - 5.83 (97%)

The test fails if the scan is held off in the load phase, or if the last track of a load event leaves more
than 600 cycles after the event's last candidate, which is the filter's share of the 1,440-cycle output
latency. In the load phase the scheduler keeps up with one event every 240 cycles and never holds off the
scan. Its
workers are busy 69% of the time, with the idle time at the start and the end of the phase. The stress
phase fills the table. While the table is nearly full the workers are busy 97% of the cycles, and the rest
are the one-cycle track reads between bursts. The stress candidates need almost three times the updates of
the generator mix, so their latencies are not held to the output latency requirement.

The formal harness (``formal/kfsched``) runs the scheduler with two lanes, two events and stub workers of
latency three, with one or two entries per lane. Candidates have at most two hits, so no burst is longer than
two updates, and the output is never held off. The contents of the state and hit memories and of the tracks
are left free, because no control decision depends on them, and the workers return free chi-squares below
four so that ties are frequent. The lane checks are bound once more with a retirement bound of 2(*L* + 10) +
4 *E* cycles for these candidates, 30 cycles with one entry per lane and 34 with two. The properties are
those of the checker modules, written in the one-expression form that both Verilator and SymbiYosys accept.
The harness adds two invariants of admission: the free-entry counter of each lane equals the number of its
free entries, and the entries not yet promised plus the candidates still to commit equal the free entries.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Task
     - Depth
     - Result
   * - ``one_entry`` (bounded check)
     - 40
     - No failure
   * - ``two_entries`` (bounded check)
     - 32
     - No failure
   * - ``cover``
     - 26
     - A track after a filtered candidate at step 15, and an entry reused by a third candidate at step 23

These are bounded proofs. An induction proof was tried with the PDR engine and did not converge within 40
minutes, because the retirement bound needs invariants that tie each entry's age to its pipeline state.
A k-induction of the ownership checks, with the two counter invariants of the harness as lemmas, fails at
depth 14 from a state in which a result in flight names a free entry, so invariants over the result pipeline
are still needed.

Reset
-----

A reset empties the table, the staging of a partly received candidate and every pipeline. The workers must be
reset together with the scheduler, because a result of a request issued before the reset would be taken for
a new one. The state and hit memories are not cleared, because an entry is written before it is read.
