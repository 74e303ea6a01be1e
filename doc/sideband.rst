Otoro-TF sideband
=================

Sideband duplicate removal
--------------------------

A track near a sector edge can be found by the chips of both sectors. otf_sideband exchanges such tracks with
the two neighbouring chips over two pairs of 64-bit sideband links, and removes a track when the neighbour has
a matching track that belongs to the neighbour. The unit sits between egress and the vertex finder, so it sees
every event's accepted tracks in candidate-id order and then the trailer. It sends each overlap track to the
neighbour on that track's side as it arrives, sends an end-of-event marker on each side when the trailer
arrives, and holds the event until the neighbours' markers for the same tag have arrived or a timeout has
expired. It then passes the event on without the removed tracks and writes the number removed into the
trailer.

The lower neighbour is the chip of the sector whose centre is 20 degrees below SECTOR_PHI, the upper
neighbour the one 20 degrees above. Both sides are disabled after reset, and the unit then passes every word
on unchanged and sends nothing.

.. list-table:: otf_sideband
   :header-rows: 1
   :widths: 22 26 52

   * - Port
     - Type
     - Use
   * - ``clk``, ``rst_n``
     - input
     - Clock and synchronous active-low data path reset
   * - ``cfg``
     - ``otf_cfg_if.unit``
     - Banks, read for the sideband settings of the bank of each word
   * - ``in``
     - ``otf_word_if.dst``
     - Track and trailer words from egress, with the event's bank, valid/ready
   * - ``out``
     - ``otf_word_if.src``
     - Words to the vertex finder, with the event's bank, valid/ready
   * - ``tx[s]``
     - ``otf_sb_if.src``
     - Sideband beats to the neighbour of side *s* (0 lower, 1 upper), driven from registers
   * - ``rx[s]``
     - ``otf_sb_if.dst``
     - Sideband beats from the neighbour of side *s*, registered at the top before the unit
   * - ``stat``
     - output
     - ``sb_removed``, ``sb_missing``, ``sb_rx_bad``, ``sb_rx_lost``
   * - ``idle``
     - output
     - No own word in the unit

Sideband links
~~~~~~~~~~~~~~

A sideband link carries ``tdata`` (64 bits), ``tvalid`` and ``tlast``, and has no ready. The receiver takes
every beat, one per cycle at most, like a link behind a serial receiver. An event on a link is the track beats
since the previous marker followed by one marker beat with ``tlast`` set. The upper transmit link of one chip
connects to the lower receive link of its upper neighbour, and so on.

.. list-table:: Sideband track beat (``tlast`` = 0)
   :header-rows: 1
   :widths: 14 18 68

   * - Bits
     - Field
     - Format
   * - 63:62
     - reserved
     - 0, ignored by the receiver
   * - 61:48
     - z0
     - Bits 15:2 of the track word's ``z0``, signed, LSB 2^-4 mm
   * - 47:34
     - cot_theta
     - Bits 15:2 of the track word's ``cot_theta``, signed, LSB 2^-12
   * - 33:16
     - phi0
     - The track word's ``phi0``, signed, LSB 2^-17 rad, relative to the sender's sector centre
   * - 15:0
     - qopt
     - The track word's ``qopt``

.. list-table:: Sideband marker beat (``tlast`` = 1)
   :header-rows: 1
   :widths: 14 18 68

   * - Bits
     - Field
     - Format
   * - 63:17
     - reserved
     - 0, ignored by the receiver
   * - 16
     - dropped
     - The sender's event was dropped whole (its trailer has DROPPED)
   * - 15:8
     - count
     - Track beats sent for the event on this link, 0 to 32
   * - 7:0
     - tag
     - Event tag

Sending
~~~~~~~

A word is taken from egress when the event buffer has room for it. Each enabled side is handled on its own.
A track word is sent on side *s* when all of these hold:

* its ``overlap`` flag is set;
* its ``phi0`` is negative for the lower side, or zero or positive for the upper side;
* side *s* is enabled in SB_CTRL of the word's bank;
* fewer than 32 tracks of the event have been sent on side *s* (SbCap).

The beat leaves on ``tx[s]`` in the cycle after the word is taken. When the trailer is taken, a marker with
the trailer's tag, the number of tracks sent on that side and the trailer's DROPPED flag leaves on every
enabled side in the cycle after. A disabled side sends nothing for the event, not even a marker. Only a sent
track can be removed later.

Receiving
~~~~~~~~~

Each side has a receive FIFO of 128 beats (SbRxDepth). A beat that finds the FIFO full is lost and counted in
SB_RX_LOST, and the next beat written to the FIFO after a loss carries a lost mark. A beat counts as in the FIFO
until it is loaded into the hold register. From the FIFO, the beats of
one neighbour event at a time are loaded into the side's hold register of 32 tracks, with the marker's tag,
dropped flag and a bad flag. The neighbour event is bad when more than 32 track beats arrive before its
marker, when the marker's count differs from the track beats loaded, or when one of its beats carries the lost
mark. A bad event is counted in SB_RX_BAD once, when it is released, and its tracks are never used. The hold
register keeps the event until the rules below release it, and the next event is loaded only after that, at
one beat per cycle. Beats of disabled sides are loaded and released in the same way, so the FIFO of a side
drains whatever its enable.

Tags are compared as 8-bit differences. With t the tag of the own event and m the tag of the held neighbour
event, d = (m - t) mod 256 taken as a signed value from -128 to 127. The neighbour event is the same event
when d = 0, newer when 1 <= d <= 64, and older otherwise. A neighbour event more than 64 tags ahead is taken
as a stale event from before a long stall or a reset, not as a future one, so it is released. A stale event is
counted in SB_RX_BAD once, when it is released, as a bad event is. Its tag is compared with that of the oldest
undecided own event at the release. An event that is both bad and stale is counted once.

Waiting and timeout
~~~~~~~~~~~~~~~~~~~

Events are decided one at a time in the order in which their trailers were taken, apart from their read-out,
so a held-off output does not delay a decision. The buffer holds at most four events whose trailers have been
taken and which have not left it (SbEvents), and a trailer is taken only while fewer than four are held. While
four are held, a track word is taken no sooner than the cycle after egress first offers it, because the
unit's ready does not depend on the offered word. An event has left the buffer when its trailer has been
read from it.

Each event gets a deadline when its trailer is taken: the cycle in which its markers leave on ``tx``, plus
SB_TIMEOUT of the event's bank. Side *s* is needed when at least one of the event's tracks was sent on it. When
the event is the oldest undecided one, each needed side applies these rules until it is ready or missing:

* a held event that is older is released, and the next one is loaded;
* a held event with the same tag that is not bad makes the side ready;
* a held event with the same tag that is bad, or a held event that is newer, makes the side missing;
* with no complete held event, the side is missing once the deadline has passed and no marker beat is waiting
  in the side's FIFO or being loaded. Otherwise loading goes on.

A marker therefore counts as in time when it is taken at the ``sb_rx`` pins no later than SB_TIMEOUT cycles
after the cycle in which the own chip sends its marker for the same tag on ``sb_tx``, whatever the state of the
output. The event is decided when every needed side is ready or missing, and an event that needs no side is
decided at once. After the decision, every held event whose tag is the decided event's tag or older is
released, on both sides and whether the side was needed or not.

Decision
~~~~~~~~

On a ready side, every track that the own event sent on that side is compared with every track held for it.
The unit keeps the beat fields of the tracks it sends, 32 per side, for this. All the values below are beat
fields, with the neighbour's phi0 moved into the own frame by SectorPhi0 = 45,753 = round(2^17 * 2 pi / 18).
With o an own track and n a neighbour track on side *s*:

* dq = o.qopt - n.qopt;
* dp = o.phi0 - n.phi0 + SectorPhi0 for the lower side, o.phi0 - n.phi0 - SectorPhi0 for the upper side;
* dc = o.cot_theta - n.cot_theta, dz = o.z0 - n.z0.

For example, a track 10.2 degrees above the centre of the lower sector has phi0 = 23,334 there and -22,419 in
the upper sector, and the upper chip finds dp = -22,419 - 23,334 + 45,753 = 0. The pair matches when \|dq\| <=
SB_TOL_QOPT, \|dp\| <= SB_TOL_PHI0, \|dc\| <= SB_TOL_COT and \|dz\| <= SB_TOL_Z0, all differences computed
without overflow (dq 17 bits, dp 20, dc and dz 15).

Only pairs that match one to one are resolved: an own track that matches exactly one held track, which in turn
matches exactly one own track of the side. A track that matches two or more tracks of the other chip, or whose
partner does, is kept, so a group of nearby tracks passes whole and no real track is lost to an ambiguous
match. A one-to-one pair belongs to the lower sector of the two when o.phi0 + n.phi0 <= 0 (both in their own
frames), and to the upper sector otherwise, which places it in the sector that holds the mean phi0 of the
pair. The own track of a one-to-one pair is removed when the pair belongs to the neighbour, which on the lower
side is when o.phi0 + n.phi0 <= 0, and on the upper side when o.phi0 + n.phi0 > 0.

The unit compares one own track with all 32 held tracks of its side in a cycle, both sides at once, so the
comparison of an event takes at most 32 cycles after its sides are ready. Tracks not sent, tracks on a missing
side and all tracks of an event that needs no side are never removed.

Both chips see the same pairs and apply the same rule, so when both decide with each other's tracks, exactly
one track of every one-to-one pair is kept and every other track is kept. A chip whose side is missing removes
nothing on that side, so at least one track of every one-to-one pair is kept whatever the timing. Both chips
must use the same tolerances. Two cases can still lose or keep both copies, and are left to the user:

* a reset of one chip after its neighbour has removed its copy of a track loses that track;
* the two chips can switch to a new bank at different events, because the event that first uses a bank
  depends on timing, so while the tolerances or enables differ, a pair can match in one chip only. Change the
  sideband settings with the facing sides disabled in both chips.

Output
~~~~~~

Once decided, the event is read from the buffer in order and every word that is not removed passes to the
vertex finder with its bank. The trailer is changed as follows and keeps every other field:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - track_count
     - The trailer's track_count less the tracks removed
   * - sb_removed (25:18)
     - Tracks removed
   * - flags bit 14, SB_LO_MISSING
     - The lower side was needed and missing
   * - flags bit 15, SB_HI_MISSING
     - The upper side was needed and missing

The event buffer holds 256 words (SbBufDepth), just under two events of the largest size (129 words each). A word is taken only while the
buffer has a free entry. An event whose bank has both sides disabled is not held: each of its words can be read
from the buffer as soon as it has been written, once the events ahead of it have left. Every word takes the
same path through the buffer, so a word of such an event is offered to the vertex finder SbLatency (4) cycles
after it is transferred on ``in`` when nothing is ahead of it and the vertex finder is ready. An event with a side enabled is read no
sooner than its decision.

Counters
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Status bit
     - Pulses when
   * - ``sb_removed``
     - A track is removed, once per track
   * - ``sb_missing``
     - A needed side of an event is missing, once per side
   * - ``sb_rx_bad``
     - A bad or stale neighbour event is released, once per event
   * - ``sb_rx_lost``
     - A beat is lost to a full receive FIFO, once per beat and side

Resets
~~~~~~

``rst_n`` empties the event buffer, the receive FIFOs and the hold registers, and holds ``tx`` and the
receive side idle. A beat that arrives while the data path is in reset is not taken. The ready of ``in``
comes from a register that the reset clears, so it is low from the second cycle of a reset through the
first cycle after it. A word taken in the first cycle of a reset is lost at the next edge, which resets
the unit and egress alike. After the reset the first
beats of a side can belong to an event whose start was missed, so its marker's count does not match and the
event is bad. A neighbour that is reset in mid-event causes the same. The neighbour of a chip in reset sees no
marker and times out, or sees a newer tag and treats the side as missing at once.

Timing-dependent outcomes
~~~~~~~~~~~~~~~~~~~~~~~~~

Whether a needed side is ready or missing depends on when the neighbour's marker arrives relative to the
deadline, and therefore on timing. The rest of the decision depends on the contents alone. A testbench that
sends every needed marker before the own chip sends its marker for the same tag, and withholds every marker
that it wants missing, makes the output a function of the contents.

Latency
~~~~~~~

The budget below starts from the trailer leaving egress. In ``make score`` (both sides disabled) the trailer
reaches the port at most 1,148 cycles after the event's last hit, so it leaves egress at most 1,142 cycles
after it, less the unit's 4 cycles and the vertex finder's 2. With the steps below and a wait that runs to the
reset deadline of 128 cycles, an event of up to 92 words still leaves within the 1,440-cycle target. A larger
event that waits the full deadline in the worst event of the score can miss the target, so the target with a
side enabled depends on the neighbours' markers arriving before the deadline.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Step
     - Cycles, at most
   * - Trailer taken to markers sent
     - 1
   * - Wait for the neighbours' markers (deadline)
     - SB_TIMEOUT, 128 by default
   * - Loading of a marker in the FIFO at the deadline, one beat per cycle
     - 33
   * - Comparison of 32 sent tracks, from the cycle in which the last needed side is ready to the first read
       of the event
     - 39, 32 reads and 7 pipeline stages (counted from the RTL, not measured)
   * - Read-out of the event, one word per cycle
     - the event's words, 129 at most
   * - Read of the last word to its offer to the vertex finder
     - 3

A neighbour that is silent on a needed side costs each event the full SB_TIMEOUT, and an event whose
words do not all leave before 1,440 cycles then breaks the target. This is why SB_TIMEOUT accepts only 1 to
255. The read-out adds one cycle per word after the decision, so an event of many tracks that waits for a
late marker is the worst case.

Settings
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Register
     - Use
   * - SB_CTRL.LO_EN, SB_CTRL.HI_EN
     - Sides that send and remove
   * - SB_TIMEOUT
     - Cycles after the own markers that an event waits for the neighbours' markers
   * - SB_TOL_QOPT, SB_TOL_PHI0, SB_TOL_COT, SB_TOL_Z0
     - Match tolerances, in the LSB of the beat fields

The match tolerances must be the same in both chips of a pair, and so must the enables of the sides that face
each other. A side enabled in one chip and disabled in its neighbour makes every event that needs it wait for
the timeout.
