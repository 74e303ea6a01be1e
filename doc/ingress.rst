Ingress
=======

Ingress (``otf_ingress``) takes the beats of the twelve hit links, forms events from them and hands each event
to the front end as six lanes of hits, one lane per layer. Every link has its own FIFO. The two links of a
layer are merged into the layer's lane by a zipper, so the order of hits in a lane depends only on what the
links carried. Links are aligned on the tags of their end-of-event markers, and a missing, late, malformed or
out-of-step marker is recovered from at the next event boundary. Every accepted hit gets an 11-bit index,
and every event gets a record that the scan receives in event order.

The links are never stalled. Every beat that arrives is written into its FIFO or discarded in the same cycle,
and every discard is counted or flagged as described below.

Parameters and ports
--------------------

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Parameter
     - Default
     - Meaning
   * - ``NUM_LINKS``
     - 12
     - Links, two per layer. The unit serves ``NUM_LINKS``/2 lanes and drives the other lanes of ``lane``
       with zeros.
   * - ``FIFO_DEPTH``
     - 256
     - Beats per link FIFO, a power of two. Every build and harness keeps the default, for which the
       figures below are given.

.. list-table::
   :header-rows: 1
   :widths: 25 25 50

   * - Port
     - Type
     - Use
   * - ``clk``, ``rst_n``
     - input
     - Clock and synchronous active-low data path reset
   * - ``link_tdata[NUM_LINKS]``
     - input, 64 bits each
     - Beat of each link
   * - ``link_valid[NUM_LINKS]``
     - input
     - A beat is transferred (``tvalid`` and ``tready`` at the top)
   * - ``link_tlast[NUM_LINKS]``
     - input
     - The beat is a marker
   * - ``cfg``
     - ``otf_cfg_if.unit``
     - ``enable``, ``active_bank``, ``link_enable`` and ``marker_timeout`` of each bank, ``blk_layer``
   * - ``lane``
     - ``otf_lane_if.src``
     - Hits toward geom, one per lane and cycle, and the end-of-event cycle
   * - ``ev``
     - ``otf_event_if.src``
     - Event records toward the scan
   * - ``fill``
     - ``otf_fill_ctl_if.ingress``
     - ``hold`` and ``ready`` from the Hough array, buffer releases from the scan
   * - ``stat``
     - ``otf_pkg::stat_t``
     - Counter pulses listed under Counters, the other fields are zero
   * - ``idle``
     - output
     - High when no event is open, no hit or end-of-event is waiting to be issued and no record is waiting
       on ``ev``

Structure
---------

``otf_ingress`` holds the link FIFOs, the lane allocator and the counters. Everything between the FIFO
heads and the lane allocator is placed in ``otf_ingress_merge``, which the alignment formal harness
instantiates as well, so the proof covers the same wiring that ships.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Contents
   * - ``otf_ingress_fifo``
     - One link FIFO, which checks markers and classifies hits as each beat is written
   * - ``otf_ingress_merge``
     - One ``otf_ingress_head`` per link, one ``otf_ingress_zipper`` per lane and ``otf_ingress_align``
   * - ``otf_ingress_head``
     - Hit removal, marker flushes and start-up discards at the head of one FIFO
   * - ``otf_ingress_zipper``
     - Merge of the two links of a layer into one lane
   * - ``otf_ingress_align``
     - Event opening and closing, the marker timeout and the link modes, with the tag vote in
       ``otf_ingress_vote``
   * - ``otf_ingress_alloc``
     - Hit indices, the hit cap, the end-of-event cycle, flow control and event records

Link beats
----------

A beat with ``tlast`` = 1 is a marker. It is well formed when ``btype`` = ``BeatMarker``, ``tag_n`` =
``~tag`` and ``rsvd`` = 0, and malformed otherwise. A beat with ``tlast`` = 0 is a hit when ``btype`` =
``BeatHit`` and a bad hit otherwise. Only the tag of a well-formed marker is ever used.

Tags are compared modulo 256. Tag *t* is newer than tag *r* when (*t* - *r*) mod 256 lies in 1 to 127, and
older when it lies in 128 to 255.

Link FIFOs
~~~~~~~~~~

Each link has a FIFO of 256 beats. Its occupancy counts the beats written and not yet taken out by the lane
logic. The last four entries are kept for markers:

* a hit is written when the occupancy is below 252, and discarded otherwise;
* a marker is written when the occupancy is below 256, and discarded otherwise.

A discarded beat pulses ``stat.link_full[i]``, and the next beat written on that link carries a loss mark.
The mark stands for a gap in the link's stream in front of that beat. The gap can hold hits, markers or both.
A link that lost a marker delivers the hits behind the gap to an event that is older than theirs and then
keeps its next marker through the closes that come before that marker's tag, as described under Closing. How
many events a gap touches therefore depends on how many markers it held, which the mark does not record.

From the first discarded beat until the next beat is written, the link has a pending loss mark. Whenever the
FIFO is emptied, because the link is disabled or by ``rst_n``, the pending mark is cleared with it, so the first
beat written after the link is enabled again carries no mark.

Each link has a loss state, which follows the link from its gap until it is back in step:

* The link enters the loss state when a beat with a loss mark reaches the head of its FIFO while the link is
  running, being resynchronised or catching up. A pending loss mark counts in the same way while the FIFO is
  empty, because the gap itself is then at the head. A mark on a beat that leaves the FIFO during start-up, up
  to and including the link's first marker, is ignored. A mark on a beat behind the first marker counts once
  the link runs or catches up.
* The link leaves the loss state at a close that removes its marker with tag *M*. From the next event on, the
  link delivers its hits to the events they belong to.
* The loss state is also cleared when the link is disabled, when start-up begins and at ``rst_n``.

A marker that is kept at the head, removed as malformed or removed as older than *M* does not end the loss
state. Neither does a marker timeout, so the events in which a link in the loss state is resynchronised are
flagged as well.

Every event that is open while at least one link is in the loss state gets ``FlagLinkFull``. This includes the
event that is open when the link enters the state, and every later event up to the one whose close removes
the link's marker with tag *M*. An event is open from its opening until it closes (see Events). A link that
enters the loss state while no event is open, for example because a flush meets a marked beat after a close,
flags the next event that opens.

A late link (see Marker timeout) always has an empty FIFO. If its loss mark is pending at that moment, it
enters the loss state in the event that is being closed, so that event gets ``FlagLinkFull`` together with
``FlagMarkerTimeout``. The link is then resynchronised and leaves the loss state at the close that removes its
marker with tag *M*, so the events in between are flagged as well.

The following cases show the rule for one link *i*, where the other links are in step and the events carry the
tags *n*, *n* + 1 and so on.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Beats discarded on link *i*
     - Events with ``FlagLinkFull``
   * - Hits of event *n*, but not its marker
     - *n*
   * - Hits at the end of *n* and marker *n*, followed by written hits of *n* + 1
     - *n* and *n* + 1. The hits of *n* + 1 go to event *n*. Marker *n* + 1 is newer than *M* = *n* and kept,
       so link *i* sits out *n* + 1 and leaves the loss state at its close. Event *n* also gets
       ``FlagTagMismatch``.
   * - Markers *n* and *n* + 1, with or without hits
     - *n*, *n* + 1 and *n* + 2
   * - Marker *n*, followed by written marker *n* + 1 with no hit of *n* + 1 written
     - *n* and *n* + 1. The marked beat is marker *n* + 1, which reaches the head during *n*, is kept at that
       close and is removed at the close of *n* + 1.
   * - The last hits of *n*, with marker *n* written only after link *i* was late
     - *n* and *n* + 1. Event *n* also gets ``FlagMarkerTimeout``. The resynchronisation discards the marked
       marker *n* as older than *X* = *n* + 1 and stops at marker *n* + 1, which is removed at the close of
       *n* + 1. Event *n* + 1 also gets ``FlagLinkResync``.
   * - Marker *n*, with no beat written on link *i* afterwards and the marker timeout on
     - *n* and every later event until link *i* sends again and a close removes its marker with tag *M*.
       Link *i* is late in each of them, so each also gets ``FlagMarkerTimeout``, and each after *n* gets
       ``FlagLinkResync``.
   * - Marker *n* on every link
     - The event expected with tag *n* gets the hits of *n* + 1, closes with *M* = *n* + 1 and gets
       ``FlagTagJump``. No trailer carries tag *n*. The next event is not flagged.
   * - Beats up to and including the first marker, during start-up
     - None
   * - Beats behind the first marker, while the link waits for the others in start-up
     - From the event that is open when the link reaches the marked beat up to the close that removes its
       marker with tag *M*, normally the first event alone
   * - Any beat of a disabled link
     - None, because a disabled link discards its beats without counting them
   * - Beats behind the last written marker, followed by the link leaving the set of enabled links
     - None. The FIFO is emptied and the pending mark cleared.
   * - Any beat, followed by ``rst_n``
     - None. The reset empties the FIFO and clears the pending mark and the loss state.

A gap at the end of a link's stream marks no beat, but its pending mark counts once the FIFO has drained. If
the gap held a marker and MARKER_TIMEOUT is 0, the open event waits for that link with ``FlagLinkFull`` until a
beat is written.

A link outside the set of enabled links (see Configuration) discards every arriving beat without counting
it, and its FIFO is emptied.

Lanes
-----

Lane *L* carries the hits of links 2\ *L* and 2\ *L* + 1 and is served by geom as layer *L*.

Hit removal
~~~~~~~~~~~

Bad hits and wrong-layer hits are removed at the head of their link FIFO, before the zipper, and the zipper
never sees them. A hit is wrong-layer when ``cfg.blk_layer[module_id[11:8]]`` differs from *L*. A block
owned by no layer (value 7) therefore makes all of its hits wrong-layer. A removed bad hit pulses
``stat.bad_hit[i]`` and sets ``FlagBadHit`` on the open event. A removed wrong-layer hit is counted by
WRONG_LAYER and sets ``FlagWrongLayer``.

Zipper
~~~~~~

For each event, let *A* be the hits that link 2\ *L* delivers to the event after removal, and *B* those of
link 2\ *L* + 1, each in link order. The lane takes one hit from each link in turn, starting with link
2\ *L*: *a1*, *b1*, *a2*, *b2*, and so on. When one link has delivered its last hit of the event, the rest of
the other link follows in order. The zipper waits for the hit whose turn it is, so the lane order is the same
however the beats of the two links are spaced in time.

A link delivers no hits to an event when it is disabled, when it holds a marker from an earlier close (see
Closing), or while it is being resynchronised. While it catches up after start-up or after being enabled,
the zipper waits for it.

Hit indices and the cap
~~~~~~~~~~~~~~~~~~~~~~~

Hits are issued on ``lane`` with at most one hit per lane and cycle. The hits of one cycle get consecutive
indices in increasing lane order over the valid lanes, continuing from the previous cycle, starting at 0 for
each event. The index a hit receives depends on which lanes have hits in the same cycle, so it depends on
timing. The order of hits within a lane does not.

An event accepts at most 2,048 hits (indices 0 to 2,047). In the cycle in which the cap is reached, the hits
of the higher lanes beyond the cap are discarded, and every later hit of that event is discarded too. The
event then carries ``FlagHitCap`` and a hit count of 2,048. Which hits are cut depends on timing.

End of event
~~~~~~~~~~~~

After the last hit of an event, ingress issues one cycle with ``eoe`` = 1 and ``valid`` = 0. The
``hbuf`` and ``bank`` fields of ``lane`` hold the event's values in every cycle with a hit or ``eoe``. An
event with no hits is issued as its ``eoe`` cycle alone.

Flow control
~~~~~~~~~~~~

Ingress reacts to the fill control two cycles late. A cycle with a hit or an ``eoe`` on ``lane`` appears
only if, two cycles earlier, ``fill.ready`` was high, ``fill.hold`` was low and the event's buffer was free.
Buffer *b* is busy from the ``eoe`` cycle of an event in buffer *b* until a cycle with
``fill.release_valid`` and ``fill.release_buf`` = *b*. Both buffers are free after ``rst_n``. The event of
count *k*, counted from 0 after ``rst_n``, uses buffer *k* mod 2. A release of a buffer that is not busy
is a protocol error.

The event record is offered on ``ev`` from the event's ``eoe`` cycle on, in event order. Ingress holds up
to two records and issues no ``eoe`` while two are waiting.

Events
------

Opening
~~~~~~~

An event opens in the first cycle in which all of these hold: ``cfg.enable`` is set, start-up is over, the
previous event's ``eoe`` has been issued, and some enabled link that is neither being resynchronised nor
catching up has a beat at its FIFO head. When it opens, the event takes ``cfg.active_bank`` as its bank, and
the link set and marker timeout of that bank hold until the event closes. ``stat.event_in`` pulses in the
cycle after the opening, with ``stat.event_in_bank`` set to the bank.

Closing
~~~~~~~

The event closes when every enabled link has a marker at its FIFO head, or earlier after a marker timeout as
described below. A link that reaches its marker stops there and delivers nothing more until the event
closes.

The voters are the links with a well-formed marker at the head when the event closes. The event's tag *M* is
the tag held by the most voters. If several tags are held by equally many voters, *M* is the expected tag
*X* if *X* is one of them, and otherwise the tag of the lowest-numbered voter holding one of them. With no
voter, *M* = *X*.

Each link with a marker at its head is then treated as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Marker
     - Action
   * - Tag *M*
     - Removed
   * - Malformed
     - Removed, ``stat.bad_marker[i]`` pulses, ``FlagBadMarker``
   * - Newer than *M*
     - Kept at the head, so the link delivers no hits to the next event and votes again at its close.
       ``FlagTagMismatch``
   * - Older than *M*
     - Removed, ``stat.stale_marker[i]`` pulses, ``FlagTagMismatch``, and the link is resynchronised

The event gets ``FlagTagJump`` when *M* differs from *X*. The expected tag *X* then becomes *M* + 1 modulo
256 in every case, so a skipped or reset source is followed from the next event on.

Marker timeout
~~~~~~~~~~~~~~

The timeout runs from the first cycle in which any enabled link has a marker of the event at its head,
including a marker kept from the previous close. Once MARKER_TIMEOUT cycles have passed without a close, an
enabled link that has not reached its marker is late as soon as its FIFO is empty, either at that moment or
later while the event is still open. A late link is resynchronised at once, so the zipper no longer holds
back the other link of its lane. The event closes when every enabled link has reached its marker or is late.
A link whose beats are held in its FIFO by backpressure from the front end is therefore never late. If any
link was late, the event gets ``FlagMarkerTimeout`` and its ``late_links`` field holds the late links. Hits
that a late link delivered before it became late stay in the event. MARKER_TIMEOUT = 0 turns the timeout
off. The register's reset value is 512.

Resynchronisation
~~~~~~~~~~~~~~~~~

A resynchronised link discards every beat that reaches its FIFO head. Each marker met on the way is compared
with the expected tag *X* of the open event, which is the previous event's tag plus one:

* a well-formed marker older than *X* is discarded, pulses ``stat.stale_marker[i]``, and the flush goes on;
* a malformed marker is discarded, pulses ``stat.bad_marker[i]``, sets ``FlagBadMarker`` on the open event,
  and the flush goes on;
* a well-formed marker with tag *X* or newer ends the flush and stays at the head as the link's marker.

The link therefore delivers no hits to the event during which it is flushed. A late link whose marker
arrives before its event has closed stops at that marker and takes part in the vote. From the cycle in which
the event closes until its ``eoe``, a well-formed marker at the head of a flushing or catching-up link waits
there and is compared with the new *X* afterwards. A late link's marker with the event's tag that arrives in
the closing cycle is therefore discarded as older than the new *X*. The event that follows an event with a
late link or with a marker older than its tag gets ``FlagLinkResync``. A link still being flushed when the
following event closes by timeout is late again, so that event's successor is flagged again.

When the late link's next marker belongs to the event after next, that marker is newer than *X*. It stops
the flush, the link sits out the open event, and it rejoins with that marker.

Catching up
~~~~~~~~~~~

Catching up is used after start-up and when a link is enabled. It discards beats like a resynchronisation,
with two differences. A well-formed marker with tag *X* - 1 is discarded and ends the catch-up, so the link
delivers the following hits to the open event. Markers discarded during a catch-up are not counted and set no
flag.

Event record
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``tag``
     - *M*
   * - ``flags``
     - Flags of the event, bits named by ``otf_pkg::ev_flag_e``, listed below
   * - ``late_links``
     - Links late at a timeout close, otherwise 0
   * - ``hit_count``
     - Hits accepted, 0 to 2,048
   * - ``bank``
     - ``cfg.active_bank`` when the event opened
   * - ``hbuf``
     - Event count since ``rst_n``, modulo 2

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Flag
     - Set when
   * - ``FlagLinkFull``
     - A link was in the loss state while the event was open (see Link FIFOs)
   * - ``FlagHitCap``
     - A hit was cut by the 2,048-hit cap
   * - ``FlagMarkerTimeout``
     - The event was closed by the marker timeout
   * - ``FlagLinkResync``
     - The previous event had a late link or a marker older than its tag
   * - ``FlagBadMarker``
     - A malformed marker was removed at the close or discarded by a resynchronisation during the event
   * - ``FlagTagMismatch``
     - A voter's tag differed from *M*
   * - ``FlagTagJump``
     - *M* differed from the expected tag *X*
   * - ``FlagWrongLayer``
     - A wrong-layer hit was removed
   * - ``FlagBadHit``
     - A bad hit was removed

A flag raised while no event is open, for example by a flush between two events, goes to the next event that
opens. Ingress never sets ``FlagBinFull``, ``FlagCandCap``, ``FlagDropped`` or ``FlagTrailerLost``.

Configuration
-------------

The set of enabled links is LINK_ENABLE of the active bank. It follows that register while no event is open
and holds while an event is open. A link that leaves the set is disabled at once. A link that joins the set
catches up with the current *X*, and during start-up it starts its own start-up flush. An empty set behaves
like ``cfg.enable`` = 0.

``cfg.enable`` is looked at only while no event is open. When it is low, no event opens, start-up stops, and
every link behaves as disabled. When it rises, start-up begins. An open event always runs to its close.

``cfg.blk_layer`` is applied to each hit as it is written into its FIFO. Software changes it only while the
block is disabled and idle, when every FIFO is empty.

Start-up
~~~~~~~~

Start-up follows a data path reset with ``cfg.enable`` set, and every rise of ``cfg.enable``. Each enabled
link discards its beats through its first marker and records that marker's tag if it is well formed. Beats
behind the first marker wait in the FIFO. Start-up ends when every enabled link has discarded its first
marker, or MARKER_TIMEOUT cycles after the first link did.

The newest recorded tag *Tn* is then found in link order. It starts as the lowest-numbered link's recorded
tag and is replaced by each later link's recorded tag that is newer than it. If no link recorded a tag,
start-up begins again on every enabled link. Otherwise *X* becomes *Tn* + 1. A link whose first marker
carried *Tn* delivers its following hits to the first event. Every other enabled link catches up, which
discards its beats through its marker with tag *Tn*. The first event after start-up therefore starts clean
on every link.

Data path reset
~~~~~~~~~~~~~~~

``rst_n`` empties every FIFO and drops the open event with its staged hits and waiting records, without an
``eoe``. It marks both buffers free, restarts the event count at 0 and clears *X*. After the reset,
ingress starts up when ``cfg.enable`` is set and issues nothing until ``fill.ready`` is high.

Counters
--------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field of ``stat``
     - Pulses
   * - ``link_full[i]``
     - Once per beat of link *i* discarded by its full FIFO, markers included
   * - ``bad_hit[i]``
     - Once per bad hit of link *i* removed from an event
   * - ``bad_marker[i]``
     - Once per malformed marker of link *i* removed at a close, discarded by a resynchronisation, or met as
       the first marker in start-up
   * - ``stale_marker[i]``
     - Once per well-formed older marker of link *i* removed at a close or discarded by a resynchronisation
   * - ``wrong_layer``
     - Once per wrong-layer hit. Several removals in one cycle are pulsed in later cycles, one per cycle.
   * - ``hit_cap``, ``marker_timeout``, ``tag_mismatch``, ``tag_jump``
     - Once per event with the flag, a few cycles after its ``eoe``
   * - ``event_in``, ``event_in_bank``
     - Once per opened event, with its bank

Bad hits and markers discarded by a disabled link, during a catch-up or in start-up, other than the first
marker, are not counted.

Timing-dependent outcomes
-------------------------

These outcomes depend on when beats arrive and on the backpressure from the front end, not only on the link
contents. Everything else that ingress produces is a function of the link contents, the configuration and
the order of resets and enables.

* Which beats a full FIFO discards, and so which events carry ``FlagLinkFull``.
* Which hits the 2,048-hit cap cuts, and which index each hit receives.
* Whether a link is late, where the marker timeout closes the event, and how many hits a late link delivered
  before it.
* Which event first sees a new active bank, link set, marker timeout or ``cfg.enable``.
* Which marker is a link's first after a reset or an enable.
