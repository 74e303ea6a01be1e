Otoro-TF vertex finder
======================

Vertex finder
-------------

otf_pvfind finds the primary vertex of each event from the z0 of its output tracks. It sits between the sideband unit and
the track output port, so it sees every accepted track of an event in candidate-id order and then the event's
trailer. Each track word adds its weight to one bin of a 256-bin z0 histogram. When the trailer arrives, the
unit stops taking words, searches the histogram for the window of adjacent bins with the largest weight, and
writes the vertex into the reserved bits of the trailer. Track words pass through unchanged. The unit holds the
registers of the output port, and it is present in every build.

.. list-table:: otf_pvfind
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
     - Banks, read for the vertex settings of the bank of each word
   * - ``in``
     - ``otf_word_if.dst``
     - Track and trailer words from the sideband unit, with the event's bank, valid/ready
   * - ``out_tdata``, ``out_tvalid``, ``out_tlast``, ``out_tready``
     - AXI4-Stream master
     - The block's track output, driven from registers
   * - ``stat``
     - output
     - ``event_out``, ``event_out_bank``, ``event_vertex``
   * - ``idle``
     - output
     - No word in the unit and the histogram empty

Egress sends each word with the bank of its event (``bank``), because a track word does not carry it. Every
setting that the unit uses is read from that bank.

Histogram
~~~~~~~~~

The histogram has 256 bins of width 2^s z0 LSB, where s is PV_BIN_SHIFT (0 to 8). The bins are placed
symmetrically about z = 0: bin 128 starts at z0 = 0. For a track word with the signed 16-bit field ``z0``:

* zb = z0 >>> s, an arithmetic shift, so zb = floor(z0 / 2^s);
* the track is in range when -128 <= zb <= 127, and its bin is b = zb + 128;
* its offset in the bin is o = z0 - zb * 2^s, which is the low s bits of ``z0`` (0 to 2^s - 1).

A track word adds nothing when its ``sat`` flag is set or it is out of range. At s = 8 every z0 is in range.

The weight of a track is w = PV_WEIGHT[k], an 8-bit entry of a 16-entry table indexed by the track's
\|q/pT\|. With Q = \|``qopt``\| taken as a 17-bit magnitude (\|-32768\| = 32768), k = min(15, Q >> 11). Entry *k*
therefore covers \|q/pT\| from k/32 to (k + 1)/32 c/GeV, the same buckets as the multiple-scattering tables.

Each bin holds three values, all zero at the start of an event:

.. list-table::
   :header-rows: 1
   :widths: 16 12 72

   * - Value
     - Bits
     - Contents
   * - W[b]
     - 12
     - Weight sum, saturating at 4,095
   * - S[b]
     - 20
     - Sum of w * o over the tracks whose weight was added in full
   * - N[b]
     - 8
     - Number of tracks added to the bin

A track added to bin b updates it as follows. If W[b] + w <= 4,095, then W[b] becomes W[b] + w and S[b]
becomes S[b] + w * o. Otherwise W[b] becomes 4,095 and S[b] is unchanged. N[b] is incremented in both cases,
and also for a weight of zero. Because S[b] only takes the tracks that fit, the mean offset S[b] / W[b] of a
saturated bin stays within the bin and is biased toward its low edge by less than w / 4,095 of its width.
S[b] is at most 4,095 * 255, so it never overflows, and N[b] is at most 128, the candidate cap.

The unit takes one word per cycle, and consecutive track words may fall into the same bin. The histogram is
cleared in the cycle after the event's trailer has left the output port, and the first word of the next
event is taken no sooner than the cycle after that transfer, so every event starts from an empty histogram.

Vertex search
~~~~~~~~~~~~~

Let W be PV_WINDOW (1 to 7). The search considers every window of W adjacent bins that lies inside the
histogram, with first bin i = 0 to 256 - W. For each window:

* A[i] = min(4,095, W[i] + ... + W[i + W - 1]), the window sum, saturating;
* the chosen window i* is the one with the largest A[i], and the one with the lowest i among equal sums.

Over the W bins of the chosen window, with k = 0 to W - 1 the position of bin i* + k in the window:

* D = sum of W[i* + k], the exact weight sum (at most 28,665, 15 bits);
* M = sum of S[i* + k] + ((k * W[i* + k]) << s), the weighted offset from the window's low edge (25 bits);
* T = sum of N[i* + k], the track count.

The vertex z0 is the weighted mean low(i*) + M / D, where low(i*) = (i* - 128) * 2^s is the z0 of the window's
low edge. The quotient is formed without a divide, from a reciprocal table and one Newton step:

#. e is the position of the leading one of D (0 to 14), and Dn = D << (14 - e), so bit 14 of Dn is set;
#. j = Dn[13:6], and r0 = RecipTable[j], where RecipTable[j] = floor(2^26 / (513 + 2j) + 1/2) (17 bits,
   from 130,816 at j = 0 to 65,600 at j = 255);
#. t = Dn * r0 (32 bits) and u = (2^32 - t) >> 14 (18 bits);
#. r1 = (r0 * u) >> 17 (18 bits);
#. q = (M * r1 + 2^(16 + e)) >> (17 + e);
#. z = low(i*) + q, saturated to the signed 16-bit range.

All shifts are of non-negative integers and drop the bits shifted out. q is the quotient M / D rounded to the
nearest LSB in every case that the relative error of r1 (below 2^-15) does not move across a rounding
boundary, so it can differ from the exactly rounded quotient by one LSB. The bit-exact model follows these
steps.

The search is a pipeline with a fixed latency. The trailer is offered at the output PvSearchLatency (32)
cycles after it is transferred on ``in``, when the output register is free, and the unit takes no word in between.
The pipeline has no loop that waits on data, so its latency does not depend on the histogram.

Trailer fields
~~~~~~~~~~~~~~

The trailer leaves with the fields it had on arrival (from egress and the sideband unit, including
``sb_removed``) unchanged and these fields added:

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - Bits
     - Field
     - Value
   * - 61:46
     - vtx_z0
     - z, signed, in the track word's z0 format (LSB 2^-6 mm)
   * - 45:34
     - vtx_sum
     - A[i*], the chosen window's saturated weight sum
   * - 33:26
     - vtx_tracks
     - T, the tracks in the chosen window

Flag NO_VERTEX (bit 13 of the event flags) is set when A[i*] is zero or below PV_MIN_SUM. When A[i*] is
zero, the three vertex fields are zero. When A[i*] is below PV_MIN_SUM but not zero, the fields hold the
window found, so you can see how close the event came to the minimum.

Dropped events
~~~~~~~~~~~~~~

A trailer with DROPPED set skips the search. It is offered at the output 2 cycles after it is transferred on ``in``,
like a track word, with zero vertex fields and NO_VERTEX set. A run of dropped trailers therefore drains at
one per cycle, as it did before the unit was added, so an output that is released after a long stall drops no
further event beyond those whose slots were taken. The histogram is already empty at a dropped trailer, because
a dropped event has no track words.

Timing and throughput
~~~~~~~~~~~~~~~~~~~~~

A track word is offered at the output 2 cycles after it is transferred on ``in``, when the output is free. The unit
takes one word per cycle while its output is not held off. An event with n tracks therefore occupies the unit
for about n + PvSearchLatency + 2 cycles, at most 162 for the 128-candidate cap, which is within the
240-cycle event period. The trailer's hold delays the next event's words, not the event's own tracks, so the
latency limit of the block applies to the last track as before. Output backpressure reaches egress through
``in.ready`` and leads to the whole-event drop there as before.

Pipeline
~~~~~~~~

The output FIFO and register are the same module as egress's, otf_out_fifo with a depth of 4 (Egress,
Output FIFO). Every word that is not held for the search is written into the FIFO in the cycle of its
transfer, with bit 127 as its side bit, which becomes ``out_tlast``. The held trailer is the module's held
word. It is offered when the search latency has passed, the FIFO has drained and the output register is free.
The unit takes a word while the FIFO's ``room`` is high and no trailer is held. ``in.ready`` is that flag
registered and ANDed with ``rst_n``, so it does not depend on ``out_tready`` in the same cycle. When the output
is stalled with words arriving at full rate, the FIFO stays full, and each word then waits up to 4 more cycles
until a gap in the input lets the FIFO drain.

A track word also goes through three stages toward the histogram: its z0, q/pT and ``sat`` are registered, then
its bin, range, offset and weight are formed, and then the bin is decoded to one select line per bin and
w * o is formed. Each bin adds the broadcast weight and product itself when its select line is set, so
consecutive words into one bin need no forwarding.

The search has no valid bits. It runs every cycle on the histogram, which holds still from the last bin update
of the event until the clear, and the held trailer takes the result once PvSearchLatency has passed. The table
gives the stage of each cycle, counted from the trailer's transfer in cycle 0. Each stage is registered at the
end of its cycle.

.. list-table:: Search stages
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Stage
   * - 2
     - Bin update of the event's last track word, taken in cycle -1
   * - 3
     - Sums of neighbouring bin pairs, saturating
   * - 4
     - Window sums A[i] of every start from two pairs, a pair and a single bin, as the bits of W ask
   * - 5 to 8
     - Maximum tree, two levels per cycle, the lower index on equal sums
   * - 9, 10
     - Chosen window's bins, shifted down by the upper and the lower four bits of i*, and bins past W - 1
       cleared
   * - 11, 12
     - D, the sum of S, T and the sum of k * W[i* + k], in pairs and then in total
   * - 13
     - M, from the sum of S and the sum of k * W shifted left by s, and the leading one e of D
   * - 14, 15
     - Dn, then r0 from the table
   * - 16 to 18
     - t = Dn * r0 over two cycles, then u
   * - 19, 20
     - r0 * u and r1
   * - 21, 22
     - M * r1
   * - 23, 24
     - The product shifted right by 16 + e, then one added and halved, which equals the rounding of step 5,
       and low(i*)
   * - 25
     - z with saturation, the trailer fields and NO_VERTEX
   * - 31
     - Trailer written into the output register with the result
   * - 32
     - Trailer offered

The result is ready in cycle 26, five cycles before the trailer takes it. Each multiply is split into 9-bit
slices of one operand, whose partial products are registered and added in the next cycle.

The status pulses ``event_out``, ``event_out_bank`` and ``event_vertex`` are registered and follow the transfer
of the trailer by one cycle, as ``event_out`` did in egress. ``event_out_bank`` is the ``bank`` that came with
the trailer. ``idle`` is high when the FIFO and the output register are empty, no trailer is held, and the
histogram has been cleared or has taken no track word since the last clear.

Synthesis
~~~~~~~~~

The unit's row of the synthesis results is given in the implementation document (Synthesis results). There
are no RAM macros, and 10,240 of its flops hold the histogram.

The parameter NUM_BINS of ``otf_pvfind`` sets the number of bins to 64, 128 or 256. Every build of the block
uses 256. The layout runs at 64 bins, with the same widths, stages and latency, and its bins then cover a
quarter of the z0 range. A smaller histogram leaves the last levels of the maximum tree with fewer than four
windows, and the missing windows count as empty. The word and trailer control (``otf_pvfind_ctrl``) with the
histogram, the window sums with the maximum tree, and the chosen window with the mean are laid out as separate
parts (``otf_pvfind_front``, ``otf_pvfind_peak`` and ``otf_pvfind_vertex``).

The connection with egress is budgeted from the needs of a first run (314 ps after
``in_word`` and 134 ps before ``in_ready``) and egress's own (348 ps on its outputs and 516 ps on its inputs).
Egress therefore drives ``in_valid``, ``in_word`` and ``in_bank`` against an output delay of 1,049 ps and takes
``in_ready`` with an input delay of 876 ps. ``in_ready`` also depends on ``rst_n``, which leaves that path 378 ps
inside the unit. The track stream keeps the 675 ps of the block's port.

Banks and commit
~~~~~~~~~~~~~~~~

PV_BIN_SHIFT and PV_WEIGHT are read for each track word from the bank that comes with it, and PV_WINDOW,
PV_BIN_SHIFT and PV_MIN_SUM for the search from the bank of the trailer. An event counts as in flight for the
commit rule until its trailer has left the output port (Registers, Commit), so a commit never rewrites a bank
while a search or a held trailer still reads it. A dropped event stops counting when egress drops it, because
its trailer reads no bank setting.

Counters and status
~~~~~~~~~~~~~~~~~~~

The unit reports ``event_out`` with ``event_out_bank`` when the trailer of a sent event is transferred at the
output port, and ``event_vertex`` in the same cycle when that trailer has NO_VERTEX clear. EVENTS_OUT and
VERTICES count them. ``event_out`` and egress's ``event_drop`` can pulse in the same cycle, each with its own
bank.

Reset
~~~~~

``rst_n`` clears the histogram, the search pipeline and the output register. A word or trailer in the unit is
lost with its event. ``in.ready`` is low while the reset is in effect, and the top holds ``trk_tvalid`` low
until the reset tree has released every unit, so the first word after a reset can be taken and offered from
the first cycle after the reset ends.

Checks
~~~~~~

The bound checker ``otf_pvfind_checks`` asserts the following:

* the output word and ``out_tlast`` hold while ``out_tready`` is low, and ``out_tlast`` matches bit 127;
* egress holds its word and bank until they are taken;
* every word taken leaves once and in order, with at most 6 words inside the unit. Track words leave unchanged,
  and trailers unchanged outside the vertex fields and NO_VERTEX;
* a dropped trailer leaves with zero vertex fields and NO_VERTEX set;
* a held trailer is offered no sooner than PvSearchLatency cycles after its transfer, and no later than that
  plus the cycles in which the output was stalled;
* ``in.ready`` is low while a trailer is held;
* the histogram is empty when the first word of an event reaches the bin update;
* ``event_out`` pulses exactly once, one cycle after each held trailer leaves.

Float reference
~~~~~~~~~~~~~~~

The score compares the unit with a float64 version of the same algorithm on the same tracks. It takes the
tracks of the event that the block sent without the ``sat`` flag, and for each one the z0 and q/pT of the
float64 Kalman fit of the same hits. It uses the same bins (zb = floor(64 z0 / 2^s) with z0 in mm), the same
weight table (k = min(15, floor(32 \|q/pT\|)) with q/pT in c/GeV), the same window width and the same
minimum, with exact sums and no saturation. Its vertex is the exact weighted mean of the float z0 of the tracks
in its chosen window.

Generator vertex mode
~~~~~~~~~~~~~~~~~~~~~

The finder is scored on the generator's vertex mode. Each event has a hard-scatter vertex with 10 tracks
whose pT follows a 1/pT^2 spectrum between 2 and 100 GeV, and 30 pileup vertices with 3 tracks each whose pT
follows a 1/pT^3 spectrum between 1 and 100 GeV, so 100 tracks in all. Every vertex has its z drawn from the
5 cm Gaussian of the default mode, and every track has \|eta\| below 1. The hits, multiple scattering, smearing
and noise are those of the default mode. About 17 tracks per event are above the 3 GeV threshold. The default
mode's events do not change.

The targets on 2,000 vertex-mode events are:

* the block reports a vertex (NO_VERTEX clear) in exactly the events in which the float version does, and for
  99% of them its vtx_z0 differs from the float vertex by less than 10% of the float version's core
  resolution, which is the RMS of the float vertex's error against the true hard-scatter z over the events
  where that error is below 1 mm;
* the reported vertex lies within 1 mm of the true hard-scatter z in at least 95% of the generated events, an
  event without a vertex counting as a miss;
* every trailer is bit-exact with the model, and the block's throughput and latency targets hold.
