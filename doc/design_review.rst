Design review
=============

The architecture was reviewed twice before design work, by reviewers who saw only the requirements and the
plan and worked concrete cases through it. Each row gives the failing case they showed, its severity, the
change made, and the test or run that covers it. A test named here runs under ``make test`` unless the row
says otherwise (``make score`` and ``make random`` run outside CI). The status column says whether that test
passed in the latest run.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 27 22 10

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - 1
     - A marker lost to a full link FIFO puts that link one event ahead for ever, because its next event's
       hits join the current one.
     - high
     - The last four FIFO entries are kept for markers. Alignment is by tag: a link with a newer tag keeps its
       marker for one event and a link with an older tag is flushed.
     - ``unit-ingress`` (overflow case), top case ``fifo_overflow``
     - passes
   * - 2
     - The tag check never resynchronises after a reset or a skipped event, so every later event is flagged.
     - high
     - The event takes the majority tag and the expected tag is reloaded from it. A differing tag is flagged
       as a jump.
     - ``unit-ingress`` (tag jump), top cases ``tag_resync`` and ``reset_dp``
     - passes
   * - 3
     - Output held off for 40 events overflows a 32-entry trailer queue, and later events get no trailer.
     - high
     - A run of dropped events is held as one record and expanded into one trailer per event at the output.
     - ``unit-egress`` (long stall), top case ``stall_drop``
     - passes
   * - 4
     - The remaining hits of a link that missed the marker timeout join the next event unannounced.
     - medium
     - After a timeout the link discards its beats through its next marker and that event is flagged.
     - ``unit-ingress`` (late link), top case ``late_link``
     - passes
   * - 5
     - A beat accepted in the first cycle after ``rst_n`` is written into a FIFO that is still in reset.
     - medium
     - ``tready``, ``tvalid``, ``pready`` and the in-reset check follow reset-done after the last stage of the
       reset tree.
     - Top cases ``reset_dp`` and ``reset_apb`` (first-cycle accesses)
     - passes
   * - 6
     - Six geometry banks of 1,024 entries cannot hold the outer layers' modules.
     - medium
     - 4,096 entries in sixteen blocks of 256, each assigned to a layer by BLOCK_LAYER.
     - ``unit-geom`` (uneven block split), every top case loads an uneven split
     - passes
   * - 7
     - With 70 to 100 candidates per event a scan that builds candidates after the sweep overruns 240 cycles.
     - high
     - Row latch and candidate building overlapped with the sweep, 16 hitstore banks, eight hits per beat.
     - ``unit-scan`` (128-candidate cap, cycles per event), ``make score`` (event period)
     - passes
   * - 8
     - After power-up a mark reads a random count and the scan builds candidates from random bin words.
     - medium
     - Both Hough buffers are cleared through their write ports after ``rst_n`` before either is used.
     - ``unit-hough`` (reset in mid-event), every top case starts from random RAM contents
     - passes
   * - 9
     - Write forwarding that compares the row but not the buffer hands event N's bin word to event N+1.
     - medium
     - Forwarding requires both the buffer and the row to match.
     - ``unit-hough`` (same row across an event boundary)
     - passes

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 27 22 10

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - 1
     - A candidate with counts 1,1,2,1,2,1 reserves four state slots, so 256 slots hold about 60 candidates
       and sustain about 48 per event against the 70 to 100 needed.
     - high
     - Every state-table entry holds one candidate with up to four states, and admission needs only a free
       entry.
     - ``unit-kfsched`` (full load), ``make score`` (throughput)
     - passes
   * - 2
     - A link that loses one marker is removed for ever, because its resynchronisation discards the marker of
       the next event as well.
     - high
     - While a link is flushed, older markers are discarded and a marker with an equal or newer tag stops the
       flush and is kept.
     - ``unit-ingress`` (late link whose next marker belongs to the event after next)
     - passes
   * - 3
     - With extra hits in the inner layers a candidate of eight hits needs 22 updates, and the mean of about
       15 overloads six workers.
     - high
     - Layers are filtered in increasing order of hit count, ties inner first, so branching comes last.
     - ``unit-kfsched`` (update counts), ``make score`` (worker occupancy)
     - passes
   * - 4
     - After ``rst_n`` in mid-event the second half of the event is sent as a complete event.
     - high
     - After ``rst_n`` every link discards through its first marker, then through the newest tag discarded on
       any link.
     - ``unit-ingress`` (reset in mid-event), top case ``reset_mid_event``
     - passes
   * - 5
     - A tag jump during an output stall merges events 10, 11 and 13 into one drop record, which is sent as
       trailers 10, 11 and 12.
     - medium
     - A new drop record starts at every tag jump or bank change. When the queue is full, the trailer is lost,
       counted, and flagged on the next trailer.
     - ``unit-egress`` (stall with tag jumps and a bank change)
     - passes
   * - 6
     - The refit drops a good inner-layer hit when a noise hit was accepted earlier under a loose seed.
     - medium
     - The hit to drop is ranked by its residual against the final state normalised by V - HPH'.
     - Not built: the refit is not part of this release
     - open
