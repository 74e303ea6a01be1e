Hough array and scan
====================

The Hough array (``otf_hough``) fills one of two bin buffers from the hits of an
event while the scan (``otf_scan``) reads the other buffer, finds the bins that
reach the layer majority and sends them to the scheduler as candidates with
their hit coordinates. The array has one lane per layer. Each lane has an input
FIFO followed by ``NUM_COLS`` column cells (32 in the full build, 8 for layout
and formal). A hit moves through the cells one column per cycle. Each cell adds
the hit's phiT step once and marks one or two rows of its own bin memory when
the column lies in the hit's bend window.

Every cell owns one 64 x 47 bin memory per buffer, so the full build contains
32 x 6 x 2 = 384 memories (each mapped to one ``fakeregfile_64x64`` macro). A
row address of a memory is one phiT bin, and the memory of column *c*, layer *l*
holds the bins of that column for that layer only.

Fill
----

Each cycle geom delivers up to one hit per lane as an ``ht_hit_t``, and after
the last hit of an event one cycle with ``eoe`` set and no valid lane. Every lane
writes its hit, or an end-of-event token when ``eoe`` is set, together with
``hbuf`` into its input FIFO. Geom cannot be stalled, so the FIFO must always
accept. The array raises ``fill.hold`` while any lane FIFO has fewer than
``FillHoldMargin`` (48) free entries.

.. list-table:: Fill parameters
   :header-rows: 1

   * - Item
     - Value
   * - Lane FIFO depth
     - 128 entries of 60 bits (``otf_ram_1r1w``)
   * - ``fill.hold``
     - registered, high while any FIFO holds more than 80 entries
   * - Cell write queue
     - 6 entries, lane paused while any queue holds 4 or more
   * - Cell pipeline
     - 1 cycle per column, then 1 cycle to the write queue
   * - Read-modify-write
     - read, register, modify and write, 3 cycles, 1 per cycle per cell

Rows marked in a column
~~~~~~~~~~~~~~~~~~~~~~~

``phit`` and ``step`` are two's complement numbers with 12 fractional bits, in
units of one row. Compute everything below on the raw integers.

1. The left edge of column *c* is ``L = phit + c * step`` and the right edge is
   ``R = L + step``. Column *c* of the array therefore receives the right edge of
   column *c* - 1, which is the one add per cell.
2. The row of an edge is ``floor(x / 4096)``, which is an arithmetic shift right
   by 12. It rounds toward minus infinity, so a raw value of -1 gives row -1 and
   -4096 gives row -1, while -4097 gives row -2.
3. Let ``a = row(min(L, R))`` and ``b = row(max(L, R))``. The rows marked are the
   members of ``{a, b}`` that lie in 0..63. When ``a = b`` at most one row is
   marked. A row below 0 or above 63 is ignored, so a hit near the sector edge
   can mark one row, or none, in a column.
4. Column *c* is marked only when ``win_valid`` is 1 and
   ``col_lo <= c <= col_hi`` (unsigned). A hit with ``win_valid`` = 0, a window
   with ``col_lo > col_hi`` or a column outside the window passes through the
   cell without a memory access. Columns are 0..``NUM_COLS`` - 1 and window
   bounds beyond the last column have no effect.

Geom clamps the step to ``|step| <= 4095`` whatever the registers hold, so
``b - a`` is at most 1. A checker asserts this. The array keeps ``L`` in 21
bits and lets it wrap. Because ``|L| < 288`` rows, a wrapped edge always lands
outside 0..63 where the exact edge was also outside, so the rows marked equal
the ones from exact arithmetic.

Bin word
~~~~~~~~

A bin word is a ``bin_word_t`` of 47 bits.

.. list-table:: Bin word
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 46:44
     - ``count``
     - number of hits stored, 0 to 4
   * - 43:33
     - ``idx[3]``
     - fourth hit
   * - 32:22
     - ``idx[2]``
     - third hit
   * - 21:11
     - ``idx[1]``
     - second hit
   * - 10:0
     - ``idx[0]``
     - first hit

A mark appends the hit index in slot ``idx[count]`` and increments ``count``.
Slots at and above ``count`` read zero, because a clear writes zero and a mark
writes only its own slot. The readout word is therefore fully defined by the
event contents.

Because each memory belongs to one layer, the hit list of a bin only ever holds
hits of one lane. Hits of a lane pass every cell in lane order, which is the
order ingress issued them and therefore increasing hit index, and each cell
applies its marks in that order. A bin thus holds the first four hits of its
layer, in increasing index order, that mark it. There is no order to define
between lanes.

A mark that finds ``count`` = 4 (the fifth or a later hit in a bin) is not
stored and leaves the word unchanged. It sets FlagBinFull for the event, which
is reported as ``fill_bin_full`` with ``fill_done``. ``stat.bin_full`` pulses
once per event with the flag set, together with ``fill_done``.

Write forwarding
~~~~~~~~~~~~~~~~

A mark reads its bin, appends and writes it back three cycles later, so two
marks of one row in close succession would lose an update. The cell forwards
the words written in the two previous cycles to the modify stage, and a pending
word is forwarded only when both its buffer and its row match. The last marks of
one event and the first of the next meet in a cell at the event boundary and
use different buffers, so a row match alone must not forward.

A hit that marks two rows queues two read-modify-writes. Each cell has a
write queue of six entries, and a lane pauses all of its cells and its FIFO
read two cycles after any of its queues reaches four entries. The pause does not
change the order of hits in a lane, so bin contents do not depend on it.

End of event
~~~~~~~~~~~~

The end-of-event token of each lane follows the lane's last hit through the
cells. When all six tokens of a buffer have left the last column and no write
of that buffer is queued or in flight, the array pulses ``bin.fill_done`` for one
cycle with ``fill_buf`` and ``fill_bin_full``. Completions are reported in event
order. The array never writes a buffer after its ``fill_done``.

Reset and clearing
~~~~~~~~~~~~~~~~~~

After ``rst_n`` the array writes zero to all 64 rows of both buffers through the
write ports of every memory, one row per cycle. ``fill.ready`` stays low until
the last of those writes is made and then stays high. A reset in mid-event
drops everything in flight and the clear then removes every mark of the lost
event, so nothing depends on memory contents at power-up or after a reset.

Readout port
~~~~~~~~~~~~

The scan reads and clears only the buffer it is sweeping, which the fill does
not touch. A read (``rd_en``, ``rd_buf``, ``rd_row``) returns ``rd_data`` exactly
``BinRdLatency`` (2) cycles later, ``rd_data[c][l]`` being the word of column
*c*, layer *l*. ``rd_data`` comes straight from the memory outputs through the
buffer select, so you must register it in the first stage that uses it. A clear
(``clr_en``, ``clr_buf``, ``clr_row``) writes zero to that row of every memory of
the buffer one cycle later. A read and a clear of the same row issued in the
same cycle return the old word.

Scan
----

The scan has a front end that starts events and sweeps their buffers, and a
builder that turns the candidates into beats. It holds the completions of the
Hough array per buffer, and starts the oldest event record from ``ev`` once the
fill of the record's ``hbuf`` is complete. The front end takes the next event as
soon as the sweep of the previous one is done, while the builder is still
sending the previous event's beats, so the beats of consecutive events follow
each other without a gap.

Event slot
~~~~~~~~~~

The scan presents ``slot.start_valid`` with ``start_rec`` equal to the event
record, with FlagBinFull added when the fill reported a full bin. The event
record is popped in the handshake cycle. If egress answers ``start_drop``, the
event is swept and cleared like any other but no candidate is picked or sent,
so FlagCandCap is not raised. No ``done`` is given, because the event holds no
slot. Otherwise the slot number from ``start_slot`` is placed in every
candidate header.

After the last beat of the event has been accepted, the scan presents
``done_valid`` with the slot, the number of candidates sent (0 to 128) and the
flags FlagBinFull and FlagCandCap. No other flag bit is set in ``done_flags``.
Done handshakes are given in event order. Note that the start handshake of the
next event can come before the done of the previous one, and that its beats
can be in flight while the previous ``done_valid`` waits for ``done_ready``.

Sweep and majority
~~~~~~~~~~~~~~~~~~

The sweep reads rows 0 to 63 of the readout buffer, one row of all
``NUM_COLS`` x 6 memories per read, into a row latch. For each column it counts
the layers whose ``count`` is nonzero. The bin is a candidate when that number
is at least M, where M is ``MAJORITY`` of the event's configuration bank
(``cfg.bank[rec.bank].majority``), taken when the event is started. M = 0 is
treated as 1, so a candidate always has at least one hit, and M = 7 gives no
candidate.

The row masks go to a picker, which takes the candidates of a row one per
cycle, lowest column first, and reads the row again for each of them to copy
the six bin words of that column into the candidate queue. Candidates are
therefore taken in sweep order: row 0 to 63 and, within a row, column 0 to
``NUM_COLS`` - 1. Candidate ids count from 0 in that order. Only the first 128
candidates of an event (ids 0 to 127) are sent. If a further bin passes the
test, FlagCandCap is set for the event and ``stat.cand_cap`` pulses once. The
sweep still reads and clears every row.

A row is cleared together with the read of its last candidate, or when the
picker reaches it and it has none. Once all 64 rows are cleared and the last
beat of the event has been accepted by the scheduler, the scan pulses
``fill.release_valid`` for one cycle with ``release_buf`` equal to the event's
``hbuf``. The release frees both the Hough buffer and the hitstore buffer.

Candidate beats
~~~~~~~~~~~~~~~

A candidate of n hits, where n is the sum of the six bin counts (1 to 24), is
sent as ``ceil(n / 8)`` beats. The first beat has ``header`` = 1 and the last
has ``last`` = 1, so a candidate of up to eight hits is a single beat with both
set. Every beat carries the same ``hdr``.

.. list-table:: Candidate header (``cand_hdr_t``)
   :header-rows: 1

   * - Field
     - Value
   * - ``slot``
     - event slot from egress
   * - ``cand``
     - candidate id
   * - ``col``, ``row``
     - the bin
   * - ``counts[l]``
     - ``count`` of the bin word of layer l (0 to 4)
   * - ``bank``
     - ``rec.bank`` of the event

The hit list is layer 0 to 5 and, within a layer, the bin order. Hit k of the
list goes to beat ``k / 8``, position ``k mod 8``, so the header beat holds hits
0 to 7. ``hit_valid`` marks the positions used, which always start at position
0. Every beat but the last is full, and unused positions of the last beat are
zero. Each hit is a ``cand_hit_t`` with the layer, the index and ``pos``, bits
53:0 of the hitstore word.

The scan reads hit coordinates through ``otf_hs_rd_if`` from the event's
``hbuf``. Index i is read from bank ``i mod 16`` at address ``i / 16`` and the
word arrives ``HsRdLatency`` (2) cycles later. The builder holds a current and a
next beat, and the next beat may belong to the next candidate. Each cycle it
reads every remaining hit of the current beat whose bank no earlier remaining
hit of that beat uses, and fills the banks left free with hits of the next beat
chosen by the same rule. A beat is sent once all of its hits have been read.
Because the hitstore reads one buffer per cycle, the next beat is not read ahead
while the current beat belongs to an event of the other buffer. Beat contents do
not depend on this timing.

Throughput
~~~~~~~~~~

The sweep and the picker share the bin read port, and the picker reads a row
again for each candidate it takes. An event therefore holds the port for
64 + C cycles, where C is the number of candidates sent. About ten more cycles
per event go to draining the read pipeline at the end of the sweep and to the
start handshake of the next event. The builder sends one beat per cycle unless
bank conflicts hold a beat back, which costs one cycle for about one beat in
seven. A typical candidate needs 1.3 to 1.4 beats, so at 100 candidates the port
sets the period, and at 128 candidates the builder and the port take about as
long.

You can measure the figures below with ``make unit-scan``. An event's period is
the time from the release of the previous event's buffer to the release of its
own, with the next record and fill ready before the previous sweep ends. The
testbench fails when the period of an event of 100 or 128 candidates exceeds 240
cycles, the interval at which events arrive at full rate.

.. list-table:: Scan timing (``NUM_COLS`` = 32, measured with ``make unit-scan``)
   :header-rows: 1

   * - Case
     - Cycles
   * - Start handshake to first beat
     - about 20
   * - Event without candidates, start to release
     - 74
   * - 100 candidates in 130 to 137 beats, period
     - 175 to 177
   * - 100 candidates of one beat each, period
     - 175
   * - 100 candidates, start to release
     - 182 to 185
   * - 128 candidates in 173 beats (140 bins pass), period
     - 212
   * - 128 candidates, start to release
     - 219

Output backpressure stops the builder and, when its queues fill, the picker and
the sweep.

Ports
-----

.. list-table:: ``otf_hough``
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``NUM_COLS``
     - parameter
     - columns per lane, 32 or 8
   * - ``clk``, ``rst_n``
     - in
     - clock, synchronous active-low reset
   * - ``geo``
     - ``otf_geom_if.hough``
     - hits, end-of-event marker and ``hbuf`` from geom
   * - ``fill``
     - ``otf_fill_ctl_if.hough``
     - ``hold`` and ``ready`` toward ingress
   * - ``bin``
     - ``otf_bin_if.hough``
     - fill completion, readout and clear port toward the scan
   * - ``stat``
     - out
     - ``bin_full`` pulse, other fields zero
   * - ``idle``
     - out
     - nothing in flight and the reset clear finished

.. list-table:: ``otf_scan``
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``NUM_COLS``
     - parameter
     - columns, 32 or 8
   * - ``clk``, ``rst_n``
     - in
     - clock, synchronous active-low reset
   * - ``cfg``
     - ``otf_cfg_if.unit``
     - ``bank[].majority``
   * - ``ev``
     - ``otf_event_if.dst``
     - event records from ingress
   * - ``bin``
     - ``otf_bin_if.scan``
     - fill completion, readout and clears
   * - ``hs``
     - ``otf_hs_rd_if.scan``
     - hitstore reads
   * - ``fill``
     - ``otf_fill_ctl_if.scan``
     - buffer release
   * - ``slot``
     - ``otf_slot_if.scan``
     - event start and done toward egress
   * - ``cand``
     - ``otf_cand_if.src``
     - candidate beats
   * - ``stat``
     - out
     - ``cand_cap`` pulse, other fields zero
   * - ``idle``
     - out
     - no event held or in progress

Checks
------

Bound checker modules assert the following in every simulation: no FIFO or
write queue overflows or underflows, the step bound, that the word each mark
modifies equals the last word written to that buffer and row (a shadow copy of
every memory), that fill accesses never meet a scan access or clear in one
buffer, that every hit index enters a lane once per event with indices
0..n-1, valid and ready handshakes that hold their payload, and the candidate
beat structure (header first, positions used from 0, every beat but the last
full, at most three beats, hits equal to the sum of the header counts, and ids
in sweep order).

Results
-------

Both unit testbenches compare against an independent Python reference written
from this page and run with random RAM contents at power-up. The Hough
testbench reads out and clears each buffer as the scan does and compares every
bin word of a 32-column array and columns 0 to 7 of an 8-column array fed with
the same hits. It also counts, per buffer, the marks, two-row marks and
fifth-hit marks made by the 32-column array and compares them with the
reference, so each case sees only its own marks.

.. list-table:: Named cases of ``make unit-hough``
   :header-rows: 1

   * - Case
     - Checked against the reference
     - Also required in the case
   * - ``two-row``
     - bin words, mark and two-row counts, including hits at rows 0 and 63
       whose second row lies outside the array
     - at least one two-row mark
   * - ``forward``
     - bin words and counts for seven hits on the same rows of columns 3 to 9,
       one and two cycles apart, and ``fill_bin_full``
     - forwarding from one and from two cycles back, a fifth hit
   * - ``boundary-w1-b``, ``boundary-w2-b``
     - bin words of an event whose first mark meets, one or two cycles later,
       the last mark of the previous event on the same row and column
     - a pending write of the other buffer on the same row
   * - ``queue-stall``
     - bin words and counts for 40 hits marking two rows in every column of
       one lane
     - a stalled lane
   * - ``fifth-hit``
     - five hits of one lane in one bin read from memory, the word holding the
       first four, ``fill_bin_full`` and one fifth-hit mark
     - a fifth hit
   * - ``dense-hold``
     - bin words and counts for 200 cycles of wide hits in every lane
     - ``fill.hold`` raised
   * - ``after-reset``
     - bin words of the hits of the ``reset`` case sent again, into the buffer
       that case had marked before ``rst_n`` fell in mid-event
     - marks made before the reset

The remaining events (``random-a`` to ``random-d``, ``empty`` and the first
event of each boundary pair) are compared in the same way.

.. list-table:: Named cases of ``make unit-scan``
   :header-rows: 1

   * - Case
     - Checked
   * - ``typical-1``, ``typical-2``
     - beats, done and release of 100 candidates with noise bins, and a period
       of at most 240 cycles
   * - ``cap``
     - 140 bins that pass, 128 candidates sent, FlagCandCap, one
       ``stat.cand_cap`` pulse, every row cleared, and a period of at most 240
       cycles
   * - ``one-beat``
     - 100 candidates of at most eight hits, one beat each, sent back to back,
       and a period of at most 240 cycles
   * - ``boundary``
     - beats of an event that starts while the output is held, so that its
       first beat waits next to the last beat of the previous event
       (``tail``), which uses the other buffer

Every event of ``make unit-scan`` is compared beat by beat with the reference,
together with its start record, done and release. The other events cover a
dropped event, full bins, a candidate whose hits share one bank, majority 0 and
6, an empty event, output backpressure, and a reset in mid-event followed by a
clean event.

.. list-table:: Unit test results
   :header-rows: 1

   * - Test
     - Result
   * - ``make unit-hough``
     - passes with 16 events, 29,744 nonzero bin words and the eight named
       cases
   * - ``make unit-scan``
     - passes with 17 events, 1,184 beats and the five named cases

.. list-table:: Hough array timing (``NUM_COLS`` = 32, measured with ``make unit-hough``)
   :header-rows: 1

   * - Case
     - Cycles
   * - ``rst_n`` released to ``fill.ready``
     - 67
   * - End-of-event marker at geom to ``fill_done``, typical event
     - 42
   * - Same, 40 hits marking two rows in every column of one lane
     - 112

A lane whose hits mark two rows in every column can take at most one hit per two
cycles, because each cell makes one read-modify-write per cycle. Typical hits
mark a few columns of their window and pass at one per cycle.
