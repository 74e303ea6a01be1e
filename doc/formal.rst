Formal verification
===================

The ordering and accounting rules that simulation misses most easily are checked with SymbiYosys. Each
unit with such rules has a folder under ``formal/`` holding a harness, a checker module with the properties
and a ``.sby`` file with one task per group of properties. The harness drives the unit from free inputs
under assumptions that follow the interface contract, so the solver explores every legal input sequence up
to the stated depth.

Every property is written twice in the checker module. The proof uses a single clocked expression per
property, which is the form the Yosys front end accepts, and simulation uses the same condition as
concurrent SVA with an implication and a message. The checker binds itself to the unit, so listing
``formal/egress/otf_egress_props.sv`` or ``formal/ingress/otf_ingress_props.sv`` in a testbench file list
runs the properties in that testbench. The egress unit testbench passes with its checker bound. The
ingress unit testbench stops at the first event record, for the reason given under Known failures and
limits, and passes its other cases with that one assertion left out.

Running the proofs
------------------

You run every task of every ``formal/*/*.sby`` with::

    make formal

The script behind it, ``scripts/formal.sh``, starts the tasks in parallel in ``build/formal/`` (or in
``formal/`` under the folder named by ``BUILD``), each under a time limit of ``FORMAL_TIMEOUT`` seconds (1,800
by default). ``FORMAL_JOBS`` limits how many tasks run at once, and by default all of them do. CI runs
``NPROC`` tasks at a time, because the limit is on wall-clock time and a task started beside every other one
on a small machine can run out of it. The script prints one line per task with PASS or FAIL, the mode and
depth and the wall-clock time of the task, then the total time and ``N passed, N failed``, and it exits with a
nonzero status when any task failed.

A task passes only when SymbiYosys returns PASS, or FAIL for a reachability task that expects its
counterexample. A failed property, a timeout, an undecided result (UNKNOWN), an error in elaboration, a task
that leaves no status and a missing tool all count as failures, and so does a task whose model holds no
assertion (no cover statement for a cover task), which would otherwise pass without checking anything. A
cover task passes only when every cover statement is reached.

Bounded runs use ``abc bmc3``. A bound of *k* steps means that every input sequence of *k* clock cycles,
the first of which is the reset cycle, was checked. Cover and reachability tasks show that the harness
reaches the interesting cases within the bound, so that a bounded pass is not vacuous. The ingress cover
task uses ``smtbmc`` with yices. The egress reachability tasks are described with the egress properties.

Egress
------

Harness
~~~~~~~

``otf_egress_formal`` drives ``otf_egress`` in two configurations. ``NUM_SLOTS`` must equal the slot
field of the package, so the reduced configuration reads a copy of the package with ``NumSlots`` = 2,
which ``scripts/formal.sh`` derives from ``rtl/common/otf_pkg.sv`` before the run. With two slots (three
drop records), dropped events, drop records and lost trailers are all reached within the bound. The full
configuration keeps eight slots, and its bound ends before a dropped event's trailer can leave, because
eight sent trailers come first. The environment obeys the slot and retirement contract:

* a request holds its valid and its contents until it is taken;
* tags of successive starts rise by one or two, so both extended and new drop records occur;
* an event record carries only ingress flags, and a done handshake only ``FlagBinFull`` and
  ``FlagCandCap``;
* every granted slot gets one done with a count of at most three, and candidate ids below three;
* every candidate retires at most once, in any order, before or after the done, and never at an id at or
  above the count;
* an accepted retirement carries a track word with ``is_trailer`` = 0 and its own candidate id;
* ``out_tready`` is free in every cycle.

Two reductions keep the proof small. The region RAMs are replaced by a model
(``otf_ram_1r1w_abstract.sv``) that stores only the four lowest words and returns a free value for any
other address, which only adds behaviour. The checker compares a slice of every output word (the word
type, the tag or candidate id, both counts, ``FlagDropped`` and the lowest byte), so the other bits drop
out of the cone of influence. The data path handles every bit alike, but a fault confined to an unchecked
bit is left to simulation, where the checker compares whole words.

Properties
~~~~~~~~~~

The checker numbers events in start order and keeps, for each, its tag, whether it was dropped, its done
count, its retired and accepted counts, the accepted candidate ids and their words. The head event is the
oldest one whose trailer has not left. A dropped event whose trailer is reported lost is removed again.
This is exact because ``start_ready`` stays low until the drop has been reported.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Property
     - Statement
   * - ``a_owned``
     - A slot is granted again only after every candidate of its previous event has retired and its done
       has been seen
   * - ``a_drop_blocked``
     - No event starts while a drop waits to be reported
   * - ``a_lost``
     - A trailer reported lost has not been sent
   * - ``a_trailer_pending``
     - A trailer leaves only while some started event is due
   * - ``a_trailer_tag``
     - Each trailer carries the tag of the head event, so trailers leave in start order, each once
   * - ``a_trailer_kind``
     - ``FlagDropped`` of each trailer matches whether the head event was dropped
   * - ``a_trailer_counts``
     - The trailer of a sent event leaves only when the event is complete, with ``track_count`` equal to
       its accepted candidates and ``cand_count`` equal to its done count
   * - ``a_trailer_tracks``
     - Every accepted track of an event has left before its trailer
   * - ``a_track_head``
     - A track word leaves only while a sent event is due
   * - ``a_track_accepted``
     - Each track word belongs to an accepted candidate of the head event
   * - ``a_track_once``
     - No track word leaves twice
   * - ``a_track_data``
     - Each track word equals the word given at its retirement
   * - ``a_progress``
     - While ``out_tready`` is high in every cycle, the trailer of the head event leaves within *n* + 10
       cycles, where *n* is its number of accepted tracks. The count starts in the first cycle in which the
       event is both the head and complete (a dropped event is always complete)
   * - ``a_hold``
     - ``out_tdata`` and ``out_tlast`` hold while ``out_tvalid`` waits for ``out_tready``
   * - ``a_capacity``
     - The checker never holds more events than its depth (16 in the proof, 1,024 in simulation)

The slack of ``a_progress`` was lowered to find the tightest bound. With eight slots the property fails at
*n* + 5 (on an event with no tracks) and holds at *n* + 6 to depth 20. The
checker keeps *n* + 10.

Each configuration also has a reachability task. It asserts that the listed cases have not all occurred
yet and expects a counterexample, which shows in one trace that the bound reaches them. With two slots the
trace has a sent trailer with two tracks, a slot granted again, a dropped event's trailer and a lost trailer
by step 20. With eight slots it has a sent trailer with two tracks and a slot granted again by step 15. The
same cases are cover points in simulation.

Ingress
-------

Harnesses
~~~~~~~~~

Ingress needs more than 20 cycles from reset to its first close (start-up, the FIFO read and the vote),
which is beyond the depth that a bounded run of the whole unit reaches. Its properties are therefore
checked on three harnesses, each at four links:

``otf_ingress_align_formal``
    The link heads, the zippers and ``otf_ingress_align`` without the FIFOs. Each head is a free beat that
    holds until it is popped, as a FIFO head does, and ``fifo_empty`` is free but never set under a valid
    head. The enabled link set is any nonzero constant and MARKER_TIMEOUT any constant from 0 to 6. The end
    of event follows the close at a free time once the lanes are empty.

``otf_ingress_alloc_formal``
    ``otf_ingress_alloc`` with free staged hits that hold until popped, a close that holds until its end of
    event, free flow control and a scan that releases only a busy buffer. Staged hits may also arrive
    during a close, which the zipper never does, so a popped hit counts as taken in the cycle in which it
    is issued.

``otf_ingress_formal``
    The whole unit with free link beats, the same configuration constants and any ``blk_layer``. The link
    FIFO RAMs use the abstract model with 32 stored words, which the bound never exceeds. The bound covers
    start-up and the beats through the FIFOs and link heads but no close, so the event properties rest on
    the other two harnesses.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Property
     - Statement
   * - ``a_marker_pop``
     - A marker leaves a link head only when the event closes and the link is running (``consume``), during
       start-up (the link's first marker), or by a flush when it is malformed or older than the expected tag
   * - ``a_consume_close``
     - Markers are consumed only in the closing cycle
   * - ``a_close_ready``
     - At a close, every enabled link has its marker at the head or is listed in ``late_links``
   * - ``a_late_timeout``
     - Late links occur only with ``FlagMarkerTimeout`` and a nonzero MARKER_TIMEOUT
   * - ``a_take_hit``
     - A beat delivered to a lane is a hit beat and leaves its FIFO
   * - ``a_consume_marker``
     - A consumed beat is a marker and is never delivered as a hit in the same cycle
   * - ``a_bad_hit``
     - A beat counted as a bad hit is a non-hit beat that is not delivered
   * - ``a_input``
     - A beat on an enabled link is discarded exactly when its FIFO has no room by the rule of the Ingress
       specification, section Link FIFOs
   * - ``a_shadow``
     - Every beat that is not discarded reaches the head of its FIFO in order, with its type, marker tag and
       validity, module id and bend unchanged
   * - ``a_link_full``
     - ``stat.link_full`` pulses once per discarded beat, one cycle later
   * - ``a_index``
     - The first hit of each lane cycle has the index equal to the number of hits issued before it in the
       event
   * - ``a_record``
     - Each record follows an end of event, in order, with the buffer of that end of event
   * - ``a_record_count``
     - The hit count of each record equals the hits issued on the lanes for its event
   * - ``a_record_after``
     - A record is offered no earlier than its end-of-event cycle
   * - ``a_take_count``
     - The hits taken from the links for an event equal the hits issued for it, unless the cap cut it

Results
-------

The table lists the last run of ``make formal``. It ran all 19 tasks at once on an eight-core machine shared
with other jobs, at a load average of 25 to 45, so each task had a fraction of a core. The time of each task
is its wall-clock time, followed by its CPU time in parentheses. The whole run took 1,391 s (23 minutes). The
CPU times add up to 1,831 s and the longest is 285 s.

.. list-table::
   :header-rows: 1
   :widths: 24 34 12 30

   * - Task
     - Properties
     - Result
     - Mode, depth and time
   * - ``egress`` small_order
     - ``a_owned`` to ``a_trailer_kind``, ``a_capacity``
     - PASS
     - bmc, 20 steps, 1,387 s (285 s)
   * - ``egress`` small_tracks
     - ``a_trailer_counts`` to ``a_track_data``
     - PASS
     - bmc, 17 steps, 1,198 s (175 s)
   * - ``egress`` small_progress
     - ``a_progress``, ``a_hold``
     - PASS
     - bmc, 24 steps, 339 s (23 s)
   * - ``egress`` small_reach
     - reachability, two slots
     - PASS
     - trace at step 20, 385 s (26 s)
   * - ``egress`` order
     - ``a_owned`` to ``a_trailer_kind``, ``a_capacity``
     - PASS
     - bmc, 15 steps, 756 s (67 s)
   * - ``egress`` tracks
     - ``a_trailer_counts`` to ``a_track_data``
     - PASS
     - bmc, 15 steps, 808 s (77 s)
   * - ``egress`` progress
     - ``a_progress``, ``a_hold``
     - PASS
     - bmc, 20 steps, 313 s (22 s)
   * - ``egress`` reach
     - reachability, eight slots
     - PASS
     - trace at step 15, 376 s (28 s)
   * - ``ingress`` align
     - ``a_marker_pop`` to ``a_consume_marker``
     - PASS
     - bmc, 40 steps, 1,094 s (140 s)
   * - ``ingress`` align_cover
     - late close, full close, resynchronising marker
     - PASS
     - cover, reached by step 21, 70 s (5 s)
   * - ``ingress`` alloc
     - ``a_index``, ``a_record``, ``a_record_count``, ``a_take_count``
     - PASS
     - bmc, 30 steps, 796 s (71 s)
   * - ``ingress`` record_after
     - ``a_record_after``
     - PASS
     - bmc, 10 steps, 14 s (0 s)
   * - ``ingress`` unit
     - every ingress property but ``a_record_after``
     - PASS
     - bmc, 14 steps, 948 s (110 s)
   * - ``kfsched`` one_entry
     - every scheduler property, one entry per lane
     - PASS
     - bmc, 30 steps, 919 s (98 s)
   * - ``kfsched`` two_entries
     - every scheduler property, two entries per lane
     - PASS
     - bmc, 24 steps, 802 s (74 s)
   * - ``kfsched`` bound
     - ``a_retire``, ``a_decision``, one entry per lane, one-hit candidates
     - PASS
     - bmc, 51 steps, 1,349 s (248 s)
   * - ``kfsched`` bound_two
     - ``a_decision``, two entries per lane, one-hit candidates
     - PASS
     - bmc, 42 steps, 886 s (91 s)
   * - ``kfsched`` bound_reach
     - reachability, refitted candidate released
     - PASS
     - trace at step 36, 732 s (66 s)
   * - ``kfsched`` cover
     - filtered track, entry reuse, refit decision and restart
     - PASS
     - cover, reached by step 27, 1,309 s (225 s)

No property is proved unbounded. ``abc pdr`` was tried on the alignment and allocation harnesses and had
not converged after 20 minutes, and it stalled on the scheduler's bound harness as well, so every result
above is bounded.

Known failures and limits
-------------------------

``a_record_after`` first failed with a record offered in the same cycle as its ``lane.eoe``, while the
Ingress specification then offered it from the cycle after. The specification now offers the record from
the end-of-event cycle on, which the scan accepts because it waits for the fill to complete, and the
property was relaxed to match.

The bounds are shallow, because the solver time roughly doubles with every step past about 14. With eight
egress slots, a dropped event's trailer cannot leave within the bound, because eight sent trailers come
first, so drop records and lost trailers are covered by the two-slot configuration and by simulation.

The ingress FIFO depth is the package constant ``FifoDepth`` and not a parameter, so no bounded run
reaches a full FIFO. ``a_input`` and the loss marks are therefore exercised only in simulation.

The scheduler's harness and properties are described in the Kalman scheduler document. Its retirement bound
with a refit is proved over its whole depth only for the first candidate of each lane, with one entry per
lane, because every step past the point where an entry can exceed the bound costs minutes of solver time.
With two entries per lane only the part before the refit is proved. Candidates admitted later, and the
full-size bound, are checked in simulation.
