Front-end processing
====================

The front end turns each accepted spectrum into one signed 8-bit normalized
spectrum and writes it, with its two decimated versions, to the three input
rings. It runs at four channels a cycle, so one spectrum of the full
configuration takes 256 cycles and a period of 32 beams 8,192 cycles. The
arithmetic below is exact: every ring byte follows from the input bytes, the
configuration sets and ``RFI_SEED``, whatever the timing.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
   * - ingest (``mfrb_ingest``)
     - input buffer, header checks, sequence rules, lag fill, input FIFO
   * - RFI excision (``mfrb_rfi``)
     - channel statistics, masks, clipping, replacement, zero-DM subtraction
   * - normalization (``mfrb_norm``)
     - scaling and requantization to signed 8 bits
   * - pulse injector (``mfrb_inj``)
     - programmed dispersed pulses added to the normalized spectra
   * - decimators (``mfrb_decim``)
     - pass-1 and pass-2 samples
   * - ring writer (``mfrb_ring_writer``)
     - the three input rings, gap fill, durable and valid positions

Ingest hands on three kinds of item: a spectrum, a gap of one or more missing
samples, and a resync. Only a spectrum carries data. A missing sample never
enters the statistics and is written to the rings as zero.

Input buffer
------------

Ingest takes ``s_axis`` into a two-beat buffer (``mfrb_ingest_skid``), and
``s_axis_tready`` is driven straight from a register, so no input of the unit
reaches it through logic. The header checks, the FIFO room and the commit hold
are applied to the beat at the buffer's output. An empty buffer hands an
arriving beat on in the same cycle, so it adds no latency. The ready register
is set for the next cycle when at most one beat will be left in the buffer,
which keeps a stream of one beat a cycle moving. At a packet boundary it also
needs ``CONTROL.ENABLE`` set and no search reset running, so intake closes
and opens one cycle after either changes. The halt ends in the cycle after the
search clear, when ``CONTROL.SEARCH_RESET`` first reads 0, and intake resumes
in the cycle after that.

A beat taken while the commit hold is high is marked, and a marked header
stays in the buffer until the hold ends. The marks are cleared whenever the
hold is low. A header taken before the hold rose is passed on, and the commit
waits for its decision. The buffer is always empty when a search clear comes,
because the clear waits for ingest to go idle and for the open packet on
``s_axis`` to end.

At the full size the buffer has 264 flops: two beats of 128 data bits, each
with its last flag and commit mark, a two-bit count, the ready register and
the packet boundary flag.

Input FIFO
----------

The input FIFO (``mfrb_ingest_fifo``) holds checked packets, gap items and
resync items until the RFI unit takes them. Ingest writes the entries of a
packet as they arrive and commits them with its last beat, or rolls them back
when the length check fails, and only committed entries are read. The level
counts every entry written and not yet taken, committed or not, and ingest
never lets it pass ``IN_FIFO_DEPTH``.

The RAM uses the pipelined RAM wrapper, so a read returns four cycles after it
is issued. Entries are read ahead into a six-entry flop stage, which drives
``ing_rfi_valid`` and the item. A read is issued when committed entries wait
in the RAM and the stage has room for the new read and every read in flight.
The decision looks at registers only. In a steady stream four reads are in
flight and one entry waits in the stage, so the claim stays below six, a read
is issued every cycle and the RFI unit can take one item every cycle. Writes go through the same request registers as reads, so an entry
committed in one cycle can be read in the next.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Work
   * - 0
     - read decision and part decode, request registered beside every macro
       group of the part
   * - 1
     - macro read
   * - 2
     - row select, word registered beside the group, one 32-bit slice at a
       time
   * - 3
     - eight-way group select into the output register of the part
   * - 4
     - two-way part select, word written to the stage
   * - 5
     - item offered to the RFI unit

A first entry written into an empty FIFO therefore reaches the RFI unit six
cycles after its write, where a directly read RAM took three.

At the full size the FIFO holds 4,096 entries of 130 bits. Each pipelined RAM
can serve at most eight macro groups, so the FIFO is split by its top address
bit into two parts of 2,048 words. A part is 16 rows of three 128 x 64
register-file macros (48 macros, 96 in all), and the wrapper puts two rows in
a group, so a part has eight groups of six macros. The widest select in one
cycle is the eight-way group select, and no register drives more than one
group. The small configuration (512 entries) has one part of 12 macros in two
groups. The resync queue holds 16 entries in flops and is read directly.

Channel statistics
------------------

For every beam ``b`` and channel ``c`` the RFI unit keeps a running mean ``M``
and a running scale ``S``, both unsigned 8.8 (16 bits), where ``S`` estimates
the mean absolute deviation. Each beam also has a valid bit. A spectrum of a
beam whose valid bit is clear uses the seed values of ``RFI_SEED`` for every
channel (a seed scale of 0 is taken as 1) and sets the bit. The bits are clear
after a hard reset or a search reset, and a resync item clears the bit of its
beam.

Each spectrum of beam ``b`` with sequence number ``s`` uses the configuration
bank chosen for ``s``. Its fields are named as in the shadow registers (``K``,
``A_M``, ``A_S``, ``G``, the mask and the enables). For every channel, with the
input byte ``x`` and the stored ``M`` and ``S``:

#. Form the deviation ``D = 256 x - M``.
#. The channel is masked when its static mask bit is set, or when automatic
   masking is enabled and ``S`` is below the lowest scale, at or below
   ``r(A_S)`` (defined in step 4), or above the highest scale.
#. With clipping enabled, the limit is ``L = (K * S) >> 4`` and the clipped
   deviation is ``Dc = min(max(D, -L), L)``. With clipping disabled,
   ``Dc = D``. A masked channel has ``Dc = 0``, which replaces it by the
   channel mean.
#. An unmasked channel updates its statistics:
   ``M' = clamp(M + ((Dc + r(A_M)) >>> A_M), 0, 65535)`` and
   ``S' = clamp(S + ((|Dc| - S + r(A_S)) >>> A_S), 1, 65535)``, with the
   rounding term ``r(A) = 2^(A-1)`` for a shift ``A`` of 1 or more and
   ``r(0) = 0``. A masked channel keeps ``M`` and ``S``.

Here ``>>>`` is an arithmetic right shift, which rounds toward minus infinity,
so the rounding term makes each step round to nearest. Without it, ``M`` and
``S`` would settle ``2^(A-1) / 256`` counts low, half a count at a shift of 8,
and ``S`` would fall to its floor at a shift of 12 or more. A constant channel
now stops its decay at ``S = r(A_S)`` instead of 1, so the automatic mask
compares ``S`` with ``r(A_S)`` as well as with the lowest scale. The clipped
deviation feeds the update, so a single outlier moves the mean by at most
about ``L >> A_M``.

The mean also follows a pulse while it lasts. After ``k`` samples of a pulse
it has moved by about ``k / 2^A_M`` of the pulse's amplitude, so a pulse of
``W`` samples loses about ``(W - 1) / 2^(A_M + 1)`` of its S/N. The reset
value of ``A_M`` is therefore 10, which costs a pulse of 64 samples about 3 %
and lets the mean follow a change of the bandpass within a few thousand
samples (a 2-sigma step settles to 0.1 sigma in about 3,100). A shift of 6
would cost the same pulse about half of its S/N.

Zero-DM subtraction
-------------------

With zero-DM enabled, the spectrum mean ``Z = (sum of Dc over all channels)
>>> log2(NUM_CHANNELS)`` is subtracted from every unmasked channel,
``E = Dc - Z``. Masked channels keep ``E = 0``, and they count as zero in the
sum, so the divisor is always the channel count. With zero-DM disabled,
``E = Dc``. The sum is known only after the last channel, so the RFI unit holds
one spectrum of ``Dc`` and ``S`` values locally and subtracts ``Z`` in a second
pass over them. It keeps two such buffers, so the first pass of the next
spectrum overlaps the second pass of this one.

RFI pipeline
------------

The RFI unit admits one item a cycle, either a descriptor or a beat of four
channels, so a spectrum takes ``NUM_CHANNELS / 4 + 1`` cycles (257 at the full
size). A beat is admitted when the zero-DM buffer of its spectrum has room for
it. The input port holds one ingest beat and has a skid register for a second,
so ``rfi_ing_ready`` comes from a register and is low only while the skid is
full. The first pass then runs through twelve stages:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Stage
     - Work
   * - 1
     - beat, bank and static mask registered, statistics read issued
   * - 2 to 5
     - read in flight in the statistics RAM
   * - 6
     - both RAM halves registered, half and seed select, ``D``, automatic
       mask, the two nibble products of ``K * S``
   * - 7
     - clip limit ``L``
   * - 8
     - clip and replacement, giving ``Dc``
   * - 9
     - ``Dc``, ``S`` and the mask bit written to the zero-DM buffer, mean step
       and ``|Dc|``
   * - 10
     - ``M'``
   * - 11
     - ``S'``
   * - 12
     - statistics word written back

The statistics RAM holds one word per beam and beat, with ``M`` and ``S`` of
its four channels (32 x 256 words of 128 bits at the full size). It is split
into two halves by the top address bit, and each half uses the pipelined RAM
wrapper. The wrapper registers the request and the read data beside every
group of up to eight macros and selects the group in a second register, so a
read returns four cycles after it is issued and a write lands one cycle after
it is issued, in order with the reads. Every 32-bit slice of the read word has
its own copy of the row select, the group select and their enables, so the
copy that picks among the four macro rows of a group drives 32 bits only. The
flop view of the small configuration has the same latency. The half is
selected in stage 6.

A word is written back eleven cycles after it is read. The next read of the
same word belongs to the next spectrum of the same beam and comes at least
``NUM_CHANNELS / 4 + 1`` cycles after the first, because the rest of the
spectrum and the next descriptor are admitted in between. Every read
therefore sees the previous update, and the unit has no forwarding path and
no stall for it. A configuration with fewer than 44 channels fails to
elaborate, and the checker asserts that no word is read again before its
write-back.

The zero-DM sum of a spectrum is complete two cycles after its last beat
leaves stage 9. Its second pass then reads the buffer at one beat a cycle
while the output FIFO has room, and the next spectrum fills the other buffer
meanwhile. The buffer word is registered before ``Z`` is subtracted, so a beat
enters the output FIFO two cycles after its read, and the room check counts
both cycles in flight. With a depth of four, the FIFO still takes one beat a
cycle while the normalization unit is ready.

The buffer RAM holds two spectra (512 words of 140 bits at the full size, on
twelve register-file macros in four rows of three) and is read directly, with
a read latency of one cycle. Every macro column keeps its own copy of the row
of the last read, so a row select drives only the 64 bits of its column.

In the small configuration the front end takes 18.41 cycles a spectrum over
1,200 spectra sent back to back, against the 17 items of a 64-channel
spectrum (``make test``, ``fe_normal``).

Normalization
-------------

The normalized sample is ``q = sat8(round(E * (G / 256) / S))`` with the ``S``
that the spectrum used, computed without a divide as follows:

#. Let ``n`` be the position of the leading one of ``S`` (0 to 15).
#. Take the 8-bit mantissa ``m = S >> (n - 7)`` when ``n >= 7``, otherwise
   ``m = S << (7 - n)``, so that ``128 <= m <= 255``.
#. Look up ``R = floor((65536 + floor(m / 2)) / m)`` in a 128-entry constant
   table indexed by ``m - 128``.
#. Form ``P = E * R * G`` exactly.
#. ``q = sat8((P + 2^(16+n)) >>> (17 + n))``, where ``sat8`` clamps to -128
   to 127.

A masked channel therefore gives 0. A missing sample gives 0 in every channel.
With Gaussian input of standard deviation ``sigma`` counts, ``S`` settles near
``0.8 sigma``, so the default gain of 3.0 gives ``q`` a standard deviation of
about 3.75.

Decimation
----------

Pass-1 sample ``j`` combines pass-0 samples ``2j`` and ``2j+1``, and pass-2
sample ``k`` combines pass-1 samples ``2k`` and ``2k+1``, channel by channel:

``dec(a, b) = sat8((181 * (a + b) + 128) >>> 8)``

The factor 181/256 is close to the inverse square root of 2, so noise keeps its
scale in every pass. A missing input sample counts as 0, and so does a sample
before the beam's epoch. A decimated sample is written once its second input is
known. When a beam resynchronizes, a decimated sample of the old epoch that
still waits for its second input is discarded.

A gap that starts on an odd sample first completes the pending pair. When the
even sample holds data, the pair is emitted as a spectrum ``dec(even, 0)``, and
the rest of the gap goes on as a gap of the decimated pass.

Each of the two decimators (``mfrb_decim_pass``) keeps the even sample of every
beam in a partial RAM until the odd sample arrives. The macros have no write
mask, so two beats of an even sample are written together as one 64-bit word
when the second of them arrives, and the first waits in a register. The RAM
holds ``NUM_BEAMS * NUM_CHANNELS / 8`` words (4,096 at the full size, on 32
``fakeregfile_128x64`` macros in one column) and uses the pipelined RAM wrapper
described in the section RFI pipeline above. Its read returns four cycles
after it is issued, and its selects are an 8-way row select beside each of the
four macro groups and a 4-way group select. Every beat of an odd sample reads
the word of its pair as it is admitted, and so does every beat of a pair that a
gap completes as it is formed. The beat takes its half of the word in stage 5:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Stage
     - Work
   * - 1
     - beat or descriptor registered, partial read issued as it is admitted
   * - 2 to 4
     - read in flight in the partial RAM
   * - 5
     - half of the read word registered as the even sample, or 0 for a
       missing partner
   * - 6
     - ``181 * (a + b)``
   * - output FIFO
     - rounded, shifted and saturated on the way in

A counter follows the beats in stages 1 to 6, and an item is admitted only
while those beats and the eight-entry output FIFO leave a free entry. The
stage therefore takes one beat a cycle while its output is taken, and the
beats inside the pipeline move on every cycle.

Ring writing
------------

The ring writer writes every pass-0 sample from the beam's epoch ``e`` on, every
pass-1 sample from ``floor(e / 2)`` and every pass-2 sample from ``floor(e /
4)``, at the addresses of *Interface specification*, section Input rings. A
spectrum is written as soon as it is normalized. A gap is filled with zeros in
the background, at a lower priority than live spectra. In real-time operation
live spectra never wait behind a fill (see Lead over the fills below).

Each beam and pass publishes its epoch, durable and valid-from positions. The
durable position advances only when every sample below it, filled or live, has
its write response. The ring writer never waits for a reader. It raises
``valid_from`` to ``max(epoch, w + 1 - depth)`` in the cycle the first beat of
sample ``w`` is offered to the memory manager. When a reader reports that it
still needs a sample below the new ``valid_from``, the overwrite is counted in
``CNT_RING_OVERRUN`` and sets ``RING_OVERRUN``. It is counted once for each
sample write that raises ``valid_from`` above the oldest sample the reader
needs. The reader then uses zeros for that sample, as *Interface
specification*, section Concurrent requests, requires.

Each beam and pass has one active fill and two pending gap entries, which are
filled in the order the gaps arrived. A gap that directly follows the newest
gap of its beam, with no spectrum of the beam between them, is added to that
gap (the active fill or the newest pending entry) as long as it then holds no
more than ``GAP_MAX >> p`` samples of pass ``p`` left to write. Any other gap
of a beam with an active fill takes the next free entry. Once every write of
the active fill has its completion, the older entry becomes the active fill
and the newer one moves up. ``durable`` never passes the first incomplete
sample of the active fill, and the pending gaps lie above that sample, so
later spectra of the beam never become durable ahead of a fill below them.
Spectra of every beam are written while the fills wait.

A gap that finds both entries of its beam in use, and does not extend the
newer one, goes to the overflow gap queue of its pass (``mfrb_ring_gapq``).
Every later gap of that beam follows it there while the beam has a gap in the
queue or is filling one taken from it, so the gaps of a beam stay in order.
The queue keeps the beam, first sample and size of each gap in a RAM of
``GAP_QUEUE_DEPTH`` entries and never merges two gaps. The head waits in a
register beside the RAM, so a queue holds ``GAP_QUEUE_DEPTH + 1`` gaps until
they are handed to their trackers. It reports no room exactly while it holds
that many, from the cycle after the push that fills it. ``GAP_QUEUE_DEPTH`` is
32 in the small configuration, 128 in the four-beam configuration and 1,024 at
the full size. The head of the queue
is handed to the tracker of its beam as the new active fill once that beam has
no fill of its own. While the head waits for a fill, the queue asks the fill
engine to write that fill ahead of the others. ``durable`` of a beam with queued gaps stays at or below the first
sample of its oldest one. A gap waits at the packer only while the queue of
its pass is full, and the spectra behind it then wait too.

Every gap also waits until the earlier samples of its pass have left the
packer for memory. Each tracker offers the packer the size of gap it can take
without the queue from a register, which sees an item one cycle after the
tracker does. A gap therefore also waits for one cycle after the previous gap,
spectrum or resync of its pass has reached the trackers. Only these items
lower the room, so the room offered is never more than the room the gap finds.
A resync waits until its beam and pass have no write
outstanding. The tracker reports that state to the packer with a quiet flag
from a register, one cycle behind the tracker, so a resync also waits for one
cycle after the previous item of its pass, as a gap does. Only the packer's
items end the quiet state, so the flag never shows a beam as quiet when a
resync reaches its tracker. While the resync waits, the active fill of its beam is cancelled and the
beam's queued gaps are marked as left over from the old epoch. A beam that had
queued gaps then keeps its ``durable`` until the resync. The queue drops the leftover gaps when they
reach its head, without filling them, and the gaps of the new epoch queue
behind them. The part of a fill or pending gap that is not yet written when
the resync arrives is dropped, because it belongs to the old epoch. A search
clear empties the queues.

The queued and leftover flags also leave each tracker from registers, one
cycle behind its counts. The quiet flag is set while the beam and pass have no
live write outstanding, no open fill and no gap in the queue. The queued flag
is set while the beam has a gap in the queue or its open fill came from the
queue, and the leftover flag while a leftover of the beam is still in the
queue. A fill stays open, with the pending gaps behind it, until one cycle
after its last sample is taken and complete. After a cancel it closes one
cycle after the samples already taken are complete. A gap or a fill take that
reaches the tracker in that cycle keeps the fill open for one more cycle. The
queued flag rises only with a gap that the packer sends to the queue, and the
next gap waits a cycle behind it, so no gap overtakes a queued one. When a beam's last queued fill ends, the packer may
still send the gap of the next cycle to the queue, which only delays that gap.
The queue hands a beam its next head at least two cycles after the previous
one, so it never mistakes a gap of the new epoch for a leftover. A head that
the queue hands over in the cycle of a cancel is dropped with the leftovers.

Each pass enters the ring writer through a two-entry input buffer in its
packer (``mfrb_ring_pack``). ``rw_dec_ready`` is driven straight from the
buffer's register, and the decimator's valid and beat only enter flops. The
rules above apply to the item at the buffer's output, so an item reaches the
packer one cycle after it is taken. The buffer takes one beat a cycle while its
output moves. An item that waits at the output holds the items of its pass
behind it, and ``rw_dec_ready`` goes low once both entries are full. While the
ring writer drops its input during a search reset, the buffer hands on one
beat a cycle to be dropped. The search clear does not empty the buffer, so
``rw_ctrl_idle`` stays low while any buffer holds a beat, during a search reset
too. At the full size the three buffers add 615 flops: two entries of 100 bits
per pass (the item without its pass and flags) and five control flops.

The issue stage (``mfrb_ring_issue``) takes the beats of each packer and the
samples of the fill engine (``mfrb_ring_fill``) into two-entry buffers of its
own. Their registered readies are the takes (``iss_pack_pop`` and
``iss_fill_take``), so a take never depends on a valid of the same cycle, and
the second entry keeps one beat a cycle flowing. A live sample may start
once it is whole, either because its last beat is held in the issue stage or
because the packer counts a whole sample. The fill engine offers one sample at
a time from a register and reports it to the tracker as taken in the next
cycle. A fill sample offered just before a cancel is still written, and the
tracker keeps the fill open until it completes. The issue stage also decides
every raise of ``valid_from``, so a tracker only loads the candidate when it
is told to. The decision is made in the cycle a sample starts, for the head
of each packer buffer and of the fill buffer, each compared with the
``valid_from`` of its own beam and pass, and it is kept in stage A until the
first beat moves on. With one beat a sample, the sample that leaves stage A
in that cycle may raise the same ``valid_from``, and its candidate then
takes the place of ``valid_from`` in the compare. A ``valid_from`` moves
only by these raises while a write of its ring is in flight, so the outcome
is that of a compare made as the first beat moves on. During
a search reset the issue stage raises the drop (``wr_pack_drop``) from a
register, one cycle after its last started sample has gone out, and the
packers and the issue stage's buffers then discard what they hold. Every handshake signal between the
packers, the fill engine and the issue stage thus comes from a flop, and a
receiving part only loads it into flops, except that the packer also gates its
cancel request with the drop. Counted from the RTL at the full
size, the issue stage's buffers and drop add 3,569 flops, nearly all of them
the two held beats of 570 bits per pass, and the fill engine's offer adds 57.

At the full size the overflow gap queues cost three RAMs of 1,024 entries of
64 bits, each tiled onto eight 128 x 64 register-file macros, and 7,653 flops
counted from the RTL:

.. list-table::
   :header-rows: 1

   * - Part
     - Flops
   * - Queue pointers, counts, head and hand-over registers (214 a pass)
     - 642
   * - Tracker queue count and its non-empty flag, leftover count,
       queued-fill flag, durable bound and the registered queued and leftover
       flags (74, 73 and 72 a beam in passes 0, 1 and 2)
     - 7,008
   * - Packer queue flag (one a pass)
     - 3

The queue hands its head to the trackers from registers, and the trackers'
queued flag reaches the packer from their own flops.

The urgent request of each queue (``gapq_fill_urgent``) selects the fill
flag of the head's tracker in the same cycle and reaches the fill engine late,
while the head's beam (``gapq_fill_urgent_beam``) comes straight from the head
register. The fill engine applies the request per pass only. It takes the
urgent entry of the lowest pass whose fill is pending, and the entry that it
holds keeps running despite its floor hold while that entry is urgent. Its
scan over all entries ignores the request, because a pending urgent entry is
always taken ahead of the scan. The held entry is also kept as a one-hot
register (96 flops at the full size), so the flags of that entry are selected
by an AND-OR rather than a mux.

Lead over the fills
~~~~~~~~~~~~~~~~~~~

A reader waits on durable, and the scheduler takes the blocks of a beam in
key order across the passes, so the reader of one pass also waits on the
slowest other pass of its beam. Each tracker therefore keeps a floor: the
lowest durable full-rate sample of its own pass and of every other pass of
the beam that has a fill active or gaps in its queue, taken at its own rate
(``floor >> p`` in pass ``p``). A reader that waits there may still be
reading the block before the one that holds the floor, with the input
overlap of the FDMT tables (``INPUT_OVERLAP``, 3 samples) before that block,
so it may need samples down to 66 below the floor. A write of sample ``w``
therefore waits while ``w`` lies more than ``LEAD_MAX`` samples above the
floor:

.. list-table::
   :header-rows: 1

   * - Pass
     - Ring depth
     - ``LEAD_MAX`` (``depth - 2 * BLOCK_LEN - INPUT_OVERLAP``)
   * - 0
     - 16,384
     - 16,317
   * - 1 and 2
     - 1,024
     - 957

``valid_from`` then stays at least 66 samples below the floor, and no write
overtakes a sample that a reader waiting on the fills still needs. A spectrum
waits at the output of its packer's input buffer and holds the items of its
pass behind it. A fill waits in the fill engine, which meanwhile serves other
entries. The fill that holds up the head of a gap queue is exempt, because
the heads of two passes could otherwise wait on each other through the
fills of two beams. Another pass is left out of the floor while it has
nothing to fill, because it then keeps up with the input, and while the
passes of the beam are in different epochs (their start counts modulo 4
differ), so that a resync that reaches the passes one by one never compares
positions of two epochs.

The slowest pass of a beam is never held by its own floor, and its fills
need nothing from the input, so the floor always rises again and every wait
ends. In real-time operation the writes of a beam lead its floor by at most
``GAP_MAX >> p`` samples plus the periods that the fill backlog takes (about
25, see *Interface specification*, section Flow control and the input FIFO),
far below ``LEAD_MAX``, and no spectrum waits. Input that arrives faster than
the real rate can reach the limit. The input FIFO then fills and
``s_axis_tready`` goes low, as for a full gap queue, and ``CNT_RING_OVERRUN``
stays 0.

Each tracker offers the spectrum hold and the fill hold from registers that
follow its floor register, so both flags trail the durable positions by two
cycles. Within an epoch the floor falls only when another pass starts a fill,
and then only to that pass's newest sample, so a late flag never lets a
spectrum or a fill through too early. A spectrum, like a gap, waits for one
cycle after the previous item of its pass has reached the trackers, because
the flag is worked out for the sample that follows that item.

The fill hold compares the first sample of the fill that the tracker has not
yet counted as taken. The fill engine acts on the flag one cycle later, and
by then it may have offered two samples beyond that one, so the flag is set
while that sample lies more than ``LEAD_MAX - 3`` above the floor. A fill
sample is then offered at most ``LEAD_MAX - 1`` above the floor that its flag
was worked out from, one sample inside the rule. The fill engine offers the
first sample of a new fill range no sooner than three cycles after the range
loads in the tracker, so the flag has already seen the range. The ring pointer
proof checks the lead of every fill sample against the floor that its flag
was worked out from.

A fill sample that is not yet written lies at or above the ``durable``
position of its pass, and so at or above the floor. A spectrum of the same
beam and pass waits while it lies more than ``LEAD_MAX`` above the floor, and
the fills of one beam and pass are written in order, so no write raises
``valid_from`` above an unwritten fill sample and no fill sample finds its
slot taken. The issue stage therefore writes every fill sample it takes. The
bound checker asserts that a fill sample is at or above ``valid_from`` when
the issue stage takes it (``a_fill_slot_free``).

At the full size the lead rule adds 4,896 flops counted from the RTL: the
floor registers (48, 47 and 46 bits a beam in passes 0, 1 and 2, 4,512 in
all), a spectrum hold flag, a fill hold flag and a two-bit start count for
every beam and pass. The floor compares three 48-bit positions in the ring
writer's glue, and the holds subtract it from the tracker's positions into
the hold flags.

Bank selection
--------------

The RFI unit chooses the bank once per spectrum from its sequence number and
passes the bank index with the spectrum to normalization. A decimated sample
takes no configuration. Masks, clipping, scale limits, zero-DM and gain of a
spectrum all come from the one bank.
