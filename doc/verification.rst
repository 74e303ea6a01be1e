Verification plan
=================

The block has one transaction-level reference model, ``dv/model/otf_model``, written from this
specification without reference to the RTL. It turns the link beats, the register writes and the table loads
of a case into the exact list of output words. The top-level testbench (``dv/tb/tb_top.sv``) drives the
case into ``otf_top`` and requires every output word to match, bit for bit, in order. Where an outcome
depends on timing, the case marks the affected words with a mask as described under Timing-dependent
outcomes in the interface specification, and every other word is still compared exactly.

The hardest units have testbenches of their own in ``dv/unit/``. Their expected values come from the model
or from an independent reference written from the unit's section of the specification. Every run starts from
random register and RAM contents (``+verilator+rand+reset+2``) on a fixed seed, with the assertions of the
bound checker modules enabled. The design's checkers are held off until both resets have reached every leaf
of their trees, because before that the logic has not been reset.

Top-level cases
---------------

Each case is described in ``dv/tests/cases/`` or by a scenario of the model, and is built by
``python3 dv/model/make_case.py NAME DIR``. The geometry is the generator's, with the sixteen blocks split
unevenly over the layers (one to five blocks each and one unowned block).

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Case
     - What it covers
   * - ``smoke``
     - Three small generator events end to end
   * - ``random_bp``
     - Generator events with random output backpressure
   * - ``phi_wrap``
     - A track crossing the phi wrap at the sector edge, sector centre near plus or minus pi
   * - ``overlap_hits``
     - Two hits of one track on overlapping modules of one layer
   * - ``bin_full``
     - A fifth hit landing in a full bin layer
   * - ``row_forward``
     - The same bins marked by the last hits of one event and the first hits of the next
   * - ``hit_cap``
     - An event at the 2,048-hit cap followed by an empty event
   * - ``link_overflow``
     - A link FIFO overflow in mid-stream and realignment by tag (first review, finding 1)
   * - ``tag_resync``
     - A skipped tag upstream and the expected tag reloaded from the vote (first review, finding 2)
   * - ``late_link``
     - A link whose marker misses the timeout and its resynchronisation (first review, finding 4)
   * - ``rst_n_mid``
     - ``rst_n`` alone in mid-traffic, then a link beat, an output transfer and an APB access in the first
       cycle after it ends (first review, finding 5)
   * - ``presetn_mid``
     - ``presetn`` alone in mid-traffic, then first-cycle accesses
   * - ``reset_mid_event``
     - ``rst_n`` in the middle of an event from random RAM contents, the post-reset flush, and a clean event
       after it (first review, finding 8, second review, case 4)
   * - ``commit_mid``
     - A shadow-register write and COMMIT in mid-event
   * - ``output_stall_drop``
     - An output stall long enough to force whole-event drops, every tag in exactly one trailer (first
       review, finding 3)
   * - ``link_errors``
     - Malformed, missing and skipped markers, bad and foreign-layer hits, an older tag, a late link
   * - ``bank_changes``
     - Three committed banks with different majority, window, cuts, seed and variances, and a link disabled
   * - ``trailer_loss``
     - Output held off while the dropped events jump tags, so the drop record queue overflows (second
       review, case 5)
   * - ``startup``
     - Start-up after each reset with older, malformed and newer first markers on some links
   * - ``enable_changes``
     - ENABLE cleared and set again, a link leaving and rejoining, counters cleared
   * - ``random_long``
     - 200 generator events with 10 % backpressure (``make random``)
   * - ``score``
     - 2,000 generator events scored against the requirements' targets (``make score``)

Every case ends by reading STATUS, BUILD, the written shadows, BLOCK_LAYER and the counters, and by making
ten accesses that must end with PSLVERR.

Unit testbenches
----------------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - What it covers
   * - ``unit-ingress``
     - Every alignment and recovery case of the ingress section at 12 and 4 links, random error soaks and
       the 700-hit throughput case
   * - ``unit-geom``
     - Random and extreme table entries, all four quadrants, phi wrap, an uneven block split, saturation and
       clamps, a reset in mid-event and a table read in the first cycle after it
   * - ``unit-hough``
     - Two-row marks, back-to-back marks with forwarding, the same row across an event boundary (first
       review, finding 9), queue-full stall, the fifth hit, a reset in mid-event, and an 8-column array
   * - ``unit-scan``
     - Candidate order, the 128 cap, dropped events, bank conflicts in the hit store, majority 0 and 6,
       backpressure and a reset in mid-event
   * - ``unit-kfupd``
     - 8,100 updates, seeds and exports against the model, saturation, the five-parameter build, the
       covariance invariants and a reset with updates in flight
   * - ``unit-kfsched``
     - Expansion and best-four order against an independent model, one 100-candidate event every 240
       cycles, and a nearly full state table (second review, cases 1 and 3)
   * - ``unit-egress``
     - Out-of-order retirements, backpressure with stable data, long stalls with tag jumps and bank changes,
       a full drop record queue
   * - ``unit-cfg``
     - Every register's reset value and access type, byte strobes, PSLVERR cases, COMMIT with events in
       flight, table writes while enabled, first access after each reset

Checkers
--------

The bound checker modules in ``rtl/*/`` hold the handshake, FIFO and invariant assertions of each unit. The
testbench adds two more in ``dv/checkers/``. One checks after every worker update that every covariance
diagonal is positive and every 2x2 principal minor is nonnegative, in exact integer arithmetic. The other
checks that every hit index of an event enters the Hough array exactly once.

Planned for features not yet built
----------------------------------

The refit is not part of this release. When it is built, its test must include the case of the second
review: a track with five good hits and a noise hit in layer 1, 2 mrad off in phi but inside the bin, with a
seed covariance of one bin width and 0.2 mrad hit errors. The refit must drop layer 1, because the hit to drop
is ranked by its residual against the final state normalised by V - HPH', not by the increment recorded
during filtering. The five-parameter fit needs the same accuracy run as the four-parameter one, with d0 in
the comparison.

Mutation runs
-------------

``dv/mutants/mutants.tsv`` holds thirty deliberate test bugs: one-line faults in the RTL, each with its old
text, its new text and the test that must catch it. ``scripts/mutants.py draw`` drew the lines once with
``shuf`` on a fixed random source, half of them in control logic, and took each fault from a fixed list of
operators. ``make mutants`` applies every fault to a copy of the tree under ``build/mutants/`` and runs its
test there. The design itself is never changed. A fault is killed when its test fails, through a check or the
testbench's cycle watchdog. A fault whose copy does not build, or whose line has changed, fails the run and
its row must leave the table. Later draws only add rows. A unit's faults run in CI once its own tests pass,
as listed in ``dv/mutants/enabled.txt``.
