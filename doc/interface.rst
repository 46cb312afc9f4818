Interface specification
=======================

Margaretville-FRB searches a set of beams for dispersed single pulses. Each beam
delivers one 8-bit total-intensity spectrum per sample period on the input
stream. The block cleans and normalizes every spectrum, writes it to rings in
external memory, dedisperses blocks of 32 samples in three passes and reports
candidates and triggers on the output stream. This document gives everything
that is seen at the ports, in the registers and in memory. The front-end
arithmetic that fixes the ring contents is given in *Front-end processing*, and
the dedispersion arithmetic, the FDMT ring layout and the companded byte code in
*FDMT formulation*.

All logic runs on one clock (``clk``, 600 MHz, so a 64 us sample period is
38,400 cycles). The sequence number of a spectrum is its sample index, common to
every beam. Sequence numbers are 48 bits wide and compared modulo 2^48, so
"older" and "newer" refer to the signed 48-bit difference. A sample index of
pass ``p`` (the sequence number shifted right by ``p``) is 48 - ``p`` bits
wide, and the same rule holds for it modulo 2^(48-p). The search runs across
the wrap of the sequence number like anywhere else, whatever the first
sequence number of a beam.

Configurations
--------------

The RTL is one design built in two configurations. The configuration is chosen
by the file list (``rtl/full.f`` or ``rtl/small.f``), which selects the
configuration package and the generated FDMT table package. ``mfrb_top`` has no
parameters.

.. list-table::
   :header-rows: 1

   * - Constant
     - Full
     - Small
     - Meaning
   * - ``NUM_BEAMS``
     - 32
     - 4
     - beams per instance
   * - ``NUM_CHANNELS``
     - 1,024
     - 64
     - channels per spectrum, one byte each
   * - ``NUM_DELAYS``
     - 2,048
     - 128
     - FDMT delays per pass
   * - ``IN_FIFO_DEPTH``
     - 4,096
     - 512
     - input FIFO entries of 128 bits
   * - ``HIST_DEPTH``
     - 16,384
     - 16,384
     - pass-0 ring depth in samples
   * - ``DEC_DEPTH``
     - 1,024
     - 1,024
     - pass-1 and pass-2 ring depth in decimated samples
   * - ``GAP_MAX``
     - 1,024
     - 1,024
     - longest gap filled with missing samples

The small configuration is the one the continuous-integration tests run. The
full configuration is the product.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - clock, rising edge
   * - ``rst_n``
     - in
     - 1
     - hard reset, active low, asserted asynchronously, released through the
       internal synchronizer
   * - ``s_axis_tdata``
     - in
     - 128
     - input stream data
   * - ``s_axis_tvalid``
     - in
     - 1
     - input stream valid
   * - ``s_axis_tready``
     - out
     - 1
     - input stream ready
   * - ``s_axis_tlast``
     - in
     - 1
     - last beat of a packet
   * - ``m_axi_aw*``
     - out/in
     - see below
     - write address channel: ``awid[5:0]``, ``awaddr[33:0]``,
       ``awlen[7:0]``, ``awsize[2:0]``, ``awburst[1:0]``, ``awvalid``,
       ``awready``
   * - ``m_axi_w*``
     - out/in
     - see below
     - write data channel: ``wdata[511:0]``, ``wstrb[63:0]``, ``wlast``,
       ``wvalid``, ``wready``
   * - ``m_axi_b*``
     - in/out
     - see below
     - write response channel: ``bid[5:0]``, ``bresp[1:0]``, ``bvalid``,
       ``bready``
   * - ``m_axi_ar*``
     - out/in
     - see below
     - read address channel: ``arid[5:0]``, ``araddr[33:0]``,
       ``arlen[7:0]``, ``arsize[2:0]``, ``arburst[1:0]``, ``arvalid``,
       ``arready``
   * - ``m_axi_r*``
     - in/out
     - see below
     - read data channel: ``rid[5:0]``, ``rdata[511:0]``, ``rresp[1:0]``,
       ``rlast``, ``rvalid``, ``rready``
   * - ``m_axis_tdata``
     - out
     - 64
     - output record stream data
   * - ``m_axis_tvalid``
     - out
     - 1
     - output stream valid
   * - ``m_axis_tready``
     - in
     - 1
     - output stream ready
   * - ``m_axis_tlast``
     - out
     - 1
     - last word of a record
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``paddr``
     - in
     - 16
     - APB4 byte address
   * - ``pwdata``
     - in
     - 32
     - APB4 write data
   * - ``pstrb``
     - in
     - 4
     - APB4 write strobes
   * - ``pprot``
     - in
     - 3
     - APB4 protection, ignored
   * - ``prdata``
     - out
     - 32
     - APB4 read data
   * - ``pready``
     - out
     - 1
     - APB4 ready, always 1 (no wait states)
   * - ``pslverr``
     - out
     - 1
     - APB4 error, for an address outside the register map
   * - ``irq``
     - out
     - 1
     - interrupt, active high, level

Input stream
------------

Packet format
~~~~~~~~~~~~~

Every spectrum is one packet: a header beat followed by ``NUM_CHANNELS / 16``
data beats, with ``s_axis_tlast`` on the last data beat. Channel ``c`` is byte
``c mod 16`` of data beat ``c / 16``, where byte ``i`` occupies bits
``8i+7:8i``. Channel 0 is the lowest frequency. Samples are unsigned 8-bit
values.

.. list-table:: Header beat
   :header-rows: 1

   * - Bits
     - Field
     - Value
   * - 15:0
     - magic
     - ``0xFB5C``
   * - 23:16
     - version
     - ``0x01``
   * - 31:24
     - beam
     - beam index, below ``NUM_BEAMS``
   * - 79:32
     - seq
     - 48-bit sequence number
   * - 95:80
     - flags
     - upstream flags; bit 0 marks the spectrum bad, the others are ignored
   * - 111:96
     - num_channels
     - must equal ``NUM_CHANNELS``
   * - 127:112
     - reserved
     - ignored

Header checks
~~~~~~~~~~~~~

Ingest checks every packet in the order below. The first check that fails
decides the outcome: the whole packet is dropped, the counter of that check is
incremented once and its event bit is set. A dropped packet changes no beam
state.

.. list-table::
   :header-rows: 1

   * - Check
     - Failure
     - Counter and event
   * - length
     - ``tlast`` on the header beat
     - ``CNT_LEN_ERR``, ``LEN_ERR``
   * - magic
     - magic field differs from ``0xFB5C``
     - ``CNT_HDR_ERR``, ``HDR_ERR``
   * - version
     - version field differs from ``0x01``
     - ``CNT_HDR_ERR``, ``HDR_ERR``
   * - beam
     - beam field at or above ``NUM_BEAMS``
     - ``CNT_BEAM_ERR``, ``BEAM_ERR``
   * - channel count
     - num_channels field differs from ``NUM_CHANNELS``
     - ``CNT_LEN_ERR``, ``LEN_ERR``
   * - length
     - ``tlast`` before the last data beat, or no ``tlast`` on it
     - ``CNT_LEN_ERR``, ``LEN_ERR``

When ``tlast`` comes early, the packet ends there. When it is missing on the
expected last beat, every following beat up to and including the next beat with
``tlast`` is discarded, so the next header is the beat after it. A packet with a
bad header is always consumed up to its ``tlast``.

Sequence rules
~~~~~~~~~~~~~~

Ingest keeps, for each beam, whether it has started, its expected sequence
number ``E`` (one past its last accepted or filled sample), a held sequence
number ``H`` with a valid bit, and a lag-fill count ``F``. The newest position
``N`` is the largest ``E`` over the started beams. For a packet that passes the
header checks, with sequence number ``s`` on beam ``b`` and ``d = s - E``
(signed, 48 bits):

.. list-table::
   :header-rows: 1

   * - Case
     - Action
   * - beam not started
     - start the beam at ``s``: a resync item with reason start, accept ``s``
   * - ``d = 0``
     - accept ``s``
   * - ``1 <= d <= GAP_MAX``
     - insert ``d`` missing samples ``E`` to ``s-1``, then accept ``s``;
       ``CNT_GAP_SAMPLES`` grows by ``d`` and ``GAP`` is set
   * - ``-GAP_MAX <= d < 0``
     - drop the packet as a duplicate or older spectrum; ``CNT_DUP``, ``DUP``
   * - otherwise, ``H`` valid and ``s = H + 1``
     - resynchronize the beam at ``s``: a resync item with reason jump, accept
       ``s``; ``CNT_RESYNC``, ``RESYNC``
   * - otherwise
     - hold: set ``H = s`` and drop the packet; ``CNT_JUMP``, ``JUMP``

Accepting ``s`` sets ``E = s + 1`` and clears ``F`` and the held bit. A packet
inside the window (any of the ``d`` cases) also clears the held bit. A held
packet never changes ``E`` or ``N``, so one corrupt sequence number costs
exactly that spectrum, and a beamformer that restarts at another sequence
number is resynchronized by its second packet, at the cost of the first.

A spectrum whose upstream flag bit 0 is set is accepted as a missing sample:
its sequence number is consumed and its data is discarded. It counts in
``CNT_FLAGGED`` and sets ``FLAGGED``.

Lag fill
~~~~~~~~

After every accepted packet and every resynchronization, and before the next
header is examined, each started beam is checked in ascending beam order. With
``lag = N - E``, a beam is filled when ``LAG_LIMIT < lag <= LAG_LIMIT +
GAP_MAX`` and ``F < GAP_MAX``. It receives ``n = min(lag - LAG_LIMIT, GAP_MAX -
F)`` missing samples from ``E`` onward, and ``E`` and ``F`` grow by ``n``.
``CNT_LAG_SAMPLES`` grows by ``n`` and ``LAG_FILL`` is set. A beam whose ``F``
reaches ``GAP_MAX`` is lost: ``CNT_BEAM_LOST`` is incremented once, ``BEAM_LOST``
is set, and the beam is not filled again until a packet of it is accepted. A
beam that lags by more than ``LAG_LIMIT + GAP_MAX`` is never filled, so it
cannot be flooded by a beam that has just resynchronized far ahead. A
``LAG_LIMIT`` write whose access cycle falls between a packet's last beat and
the end of its lag check may apply to that check or not.

Missing samples
~~~~~~~~~~~~~~~

A missing sample, from a gap, a lag fill or an upstream flag, never passes
through the statistics. It is written to every ring as zero, exactly as a
normalized spectrum of zeros would be, and it changes no RFI statistic. Gaps
travel through the front end as one item per gap, so a long gap costs the
front end one cycle, and the ring writer fills the ring in the background. A
gap item holds up the spectra behind it only while the overflow gap queue of
its pass is full, and the queue is sized to stay below that in real-time
operation (see Flow control and the input FIFO). A spectrum waits at the ring
writer while its write would run more than ``LEAD_MAX`` samples ahead of the
slowest unfinished fill of its beam (*Front-end processing*, section Lead over
the fills). That takes input faster than the real rate, and in real-time
operation no spectrum waits.

A missing sample belongs to the epoch of its beam in which it was inserted. A
start or resynchronization begins a new epoch, and the missing samples of
earlier epochs no longer make a block gapped (*Back-end rules*, section Update
on a row block). This matters after a resynchronization to an earlier sequence
number, when the beam delivers sequence numbers again that were missing
before. They now carry data, and the blocks that hold them are not gapped.

Flow control and the input FIFO
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Checked packets and gap and resync items are written to the input FIFO, which
holds ``IN_FIFO_DEPTH`` entries of 128 bits. A packet enters the FIFO as it
arrives and is committed at its last beat, or removed again when a length check
fails.

Ingest takes ``s_axis`` beats into an input buffer of two beats and checks them
as they leave it, and ``s_axis_tready`` comes from a register. The buffer holds
the beats that cannot go on while the FIFO has no room for the next entry, and
between packets while the lag check runs (a few cycles, plus one for each beam
filled, and up to ``2 * NUM_BEAMS + 3`` cycles after a resync that moves a beam
backward, because the newest position is then recomputed). Once it is full,
``s_axis_tready`` is low. At a packet boundary ``s_axis_tready`` is also low
once a software search reset starts or ``CONTROL.ENABLE`` is cleared, so a
packet that has started is taken whole, and it is low while the block is in
hard reset. The write takes effect at the end of its access cycle, and
``s_axis_tready`` is low from the cycle after the first one in which
``CONTROL`` reads back the new value. A header shown in that first cycle can
still be taken, and it then belongs to the old search. ``CNT_IN_STALL`` counts the cycles in which
``s_axis_tvalid`` is high and ``s_axis_tready`` is low while the buffer is full
and its oldest beat waits for room in the FIFO.
``IN_FIFO_HWM`` holds the highest FIFO level seen.

The FIFO depth covers the longest stall that can remain behind it in real-time
operation. The front end takes one spectrum per ``NUM_CHANNELS / 4`` cycles, so
a full period of 32 spectra needs 8,192 cycles. A gap item never waits for a
fill. The ring writer places it in an entry of its beam or in the overflow gap
queue of its pass (*Front-end processing*, section Ring writing), and it waits
only while that queue is full. In real-time operation a beam adds at most one
queued gap a period, for a stretch of spectra it loses or for a lag fill while
it is silent, and it adds them only while fills of an earlier loss remain. The largest fill backlog follows an outage of every beam.
It holds ``GAP_MAX >> p`` samples of every beam in each pass ``p``, 917,504
beats at the full size, which the ring writer writes in about 25 periods of
38,400 cycles at the real rate. One pass therefore holds fewer than 800 queued
gaps, and the full configuration gives each queue 1,024 entries. The writes
of a beam then lead its slowest fill by at most ``GAP_MAX >> p`` samples and
the 25 periods, far below ``LEAD_MAX``, so no spectrum waits for a fill
either. Without a wait for a fill, one period of input that arrives back to back (about 2,100
entries) is the largest amount the FIFO must hold, and the full configuration
holds 4,096.

Output stream
-------------

Records leave on ``m_axis`` as 64-bit words, word 0 first, with
``m_axis_tlast`` on the last word. Records are never interleaved. Word 0 of
every record is the same header.

.. list-table:: Word 0 of every record
   :header-rows: 1

   * - Bits
     - Field
   * - 63:56
     - kind: 1 candidate, 2 trigger, 3 resync, 4 cut-out completion
   * - 55:48
     - beam
   * - 47:0
     - sequence number, whose meaning the kind gives

.. list-table:: Candidate, 4 words, sequence number is the peak sample
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 1
     - 63:52
     - DM trial index of the peak, 0 to 4,095 across the passes
   * - 1
     - 51:48
     - boxcar width index of the peak, 0 to 11
   * - 1
     - 47:32
     - peak S/N, unsigned 8.8
   * - 1
     - 31:16
     - number of detections in the cluster, saturating
   * - 1
     - 15:8
     - flags: bit 0 evicted, bit 1 trigger raised, bit 2 closed by the window
       limit
   * - 1
     - 7:0
     - passes that contributed, bit ``p`` for pass ``p``
   * - 2
     - 59:48
     - lowest DM trial index in the cluster
   * - 2
     - 47:0
     - first sample of the cluster
   * - 3
     - 59:48
     - highest DM trial index in the cluster
   * - 3
     - 47:0
     - last sample of the cluster

.. list-table:: Trigger, 3 words, sequence number is the peak sample
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 1
     - 63:52
     - DM trial index
   * - 1
     - 51:48
     - boxcar width index
   * - 1
     - 47:32
     - S/N, unsigned 8.8
   * - 1
     - 31:24
     - flags: bit 0 cut-out admitted, bit 1 refused because the span cannot be
       copied in time, bit 2 refused because no slot is free
   * - 1
     - 23:16
     - cut-out slot index
   * - 2
     - 63:48
     - cut-out span length in samples
   * - 2
     - 47:0
     - first sample of the cut-out span

.. list-table:: Resync, 2 words, sequence number is the new start sample
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 1
     - 63:56
     - reason: 0 first packet of the beam, 1 resynchronized after a jump
   * - 1
     - 47:0
     - expected sequence number before the resync, 0 for reason 0

.. list-table:: Cut-out completion, 3 words, sequence number is the trigger's peak sample
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 1
     - 63:56
     - status: 0 complete, 1 incomplete because the ring writer overtook the
       copy or the beam started a new epoch, 2 timed out waiting for durable
       samples
   * - 1
     - 55:48
     - slot index
   * - 1
     - 47:0
     - first sample of the span
   * - 2
     - 63:48
     - span length in samples
   * - 2
     - 31:0
     - bytes written to the slot

Unused bits are zero. When several records are ready, the output takes a
trigger first, then a cut-out completion, then a resync, then a candidate. A
record that has started always completes before another starts. Resync records
wait in a queue of 16. When it is full, a further resync record is dropped and
counted in ``CNT_RESYNC_DROP``, and the beam is resynchronized all the same.
The output stream never stalls the search: records that cannot be queued are
dropped and counted.

Registers
---------

The registers sit on APB4 at byte offsets in a 64 KiB window. Every access
completes in two cycles (``pready`` is always 1). A read returns the value that
the register held in the setup cycle of the access, the cycle in which ``psel``
rises, so a change in the access cycle shows in the next read. An access outside the
registers below returns ``pslverr`` and reads zero. A write to a read-only
register is ignored without error. ``pstrb`` selects the bytes written. Bits
outside the listed fields read 0, and writes to them are ignored.

Access types: RW read and write; RO read only; W1C write 1 to clear; WO write
only, reads zero; RC read-only counter, cleared by any write, whatever its
``pstrb``.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4D465242
     - block identifier
   * - 0x004
     - ``HWCFG``
     - RO
     - by configuration
     - 7:0 ``NUM_BEAMS``, 11:8 log2 ``NUM_CHANNELS``, 15:12 log2 ``NUM_DELAYS``,
       31:24 register map version (1)
   * - 0x008
     - ``CONTROL``
     - RW
     - 0
     - 0 ``ENABLE`` (intake on), 1 ``SEARCH_RESET`` (write 1 to start, reads 1
       until done, writing 0 has no effect)
   * - 0x00C
     - ``STATUS``
     - RO
     - 0x36
     - 0 search reset busy, 1 memory manager idle, 2 input FIFO empty, 3 some
       beam lost, 4 front end idle (no item in ingest, RFI, normalization, the
       pulse injector, the decimators or the ring writer, no fill pending and
       every ring write durable), 5 search idle (no block in the FDMT
       engines, the trial unit or clustering, no candidate or trigger on its
       way into a queue, no cut-out memory access open, and no block whose
       samples are durable waiting to start)
   * - 0x010
     - ``EVENT``
     - W1C
     - 0
     - sticky event bits, see below
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - one enable per ``EVENT`` bit
   * - 0x018
     - ``LAG_LIMIT``
     - RW
     - 256
     - 10:0 lag limit in samples; 0 reads back as 1 and values above 1,024 as
       1,024
   * - 0x01C
     - ``IN_FIFO_HWM``
     - RO, write clears
     - 0
     - highest input FIFO level since reset or the last write; a write sets it
       to the current level
   * - 0x020
     - ``IN_FIFO_LEVEL``
     - RO
     - 0
     - current input FIFO level in entries
   * - 0x024
     - ``RFI_SEED``
     - RW
     - 0x0A00_8000
     - 15:0 seed mean, 31:16 seed scale, unsigned 8.8
   * - 0x028
     - ``MM_WEIGHT``
     - RW
     - 0x1482
     - 3:0 input reader, 7:4 off-chip FDMT, 11:8 trial plane, 15:12 cut-out
       DMA weight; a weight of 0 counts as 1
   * - 0x02C
     - ``MM_STATUS``
     - RO
     - 0x10000
     - 6:0 reads outstanding, 15:8 write bursts outstanding, 16 idle
   * - 0x030
     - ``BEAM_SEL``
     - RW
     - 0
     - 7:0 beam shown by ``BEAM_EXP_LO`` and ``BEAM_EXP_HI``, a beam at or
       above ``NUM_BEAMS`` reads 0 in both
   * - 0x034
     - ``BEAM_EXP_LO``
     - RO
     - 0
     - bits 31:0 of ``E`` of the selected beam
   * - 0x038
     - ``BEAM_EXP_HI``
     - RO
     - 0
     - 15:0 bits 47:32 of ``E``, 16 started, 17 lost, 18 held packet valid

Every event bit of ``EVENT`` has an enable at the same position in
``IRQ_ENABLE``. ``irq`` is high while any bit set in ``EVENT`` is also set in
``IRQ_ENABLE``. It is driven from a flop, so it follows those two registers one
cycle later. An event sets its bit at the end of the cycle in which it happens,
and ``irq`` rises one cycle after that. A write to ``EVENT`` or ``IRQ_ENABLE``
that removes the last enabled bit lowers ``irq`` one cycle after the write takes
effect. The bits are level flags, so an event that repeats while its bit is set
changes nothing. Bits 15 and 26 to 31 read 0 in both registers.

The three sources of missing samples each have an event bit (``GAP``,
``LAG_FILL`` and ``FLAGGED``), as each kind of dropped packet has one. The
counters of normal progress (``CNT_SPECTRA``, ``CNT_BLOCKS``) and
``CNT_IN_STALL`` have none.

.. list-table:: Event bits
   :header-rows: 1

   * - Bit
     - Name
     - Set by
   * - 0
     - ``HDR_ERR``
     - a packet dropped for magic or version
   * - 1
     - ``BEAM_ERR``
     - a packet dropped for its beam index
   * - 2
     - ``LEN_ERR``
     - a packet dropped for length, ``tlast`` or channel count
   * - 3
     - ``DUP``
     - a duplicate or older spectrum dropped
   * - 4
     - ``JUMP``
     - a packet held for a jump
   * - 5
     - ``RESYNC``
     - a beam resynchronized
   * - 6
     - ``GAP``
     - missing samples inserted for a gap
   * - 7
     - ``LAG_FILL``
     - missing samples inserted by lag fill
   * - 8
     - ``BEAM_LOST``
     - a beam declared lost
   * - 9
     - ``RING_OVERRUN``
     - an input-ring sample overwritten before a reader was done
   * - 10
     - ``COMMIT_REFUSED``
     - a commit refused
   * - 11
     - ``MEM_ERR``
     - a memory response other than OKAY
   * - 12
     - ``RESYNC_DROP``
     - a resync record dropped
   * - 13
     - ``SEARCH_RESET_DONE``
     - a search reset finished
   * - 14
     - ``FLAGGED``
     - a spectrum accepted as missing for upstream flag bit 0
   * - 16
     - ``CANDIDATE``
     - a candidate record handed to the output
   * - 17
     - ``TRIGGER``
     - a trigger record handed to the output
   * - 18
     - ``CAND_DROP``
     - a candidate dropped by the rate limit or on a full queue
   * - 19
     - ``TRIG_DROP``
     - a trigger dropped by the rate limit or on a full queue
   * - 20
     - ``CLUSTER_EVICT``
     - a cluster evicted from a full table
   * - 21
     - ``LATE_DROP``
     - a detection dropped below its beam's release floor
   * - 22
     - ``CUTOUT_DONE``
     - a completion record with status 0 handed to the output
   * - 23
     - ``CUTOUT_REFUSED``
     - a cut-out refused
   * - 24
     - ``CUTOUT_INCOMPLETE``
     - a completion record with status 1 handed to the output
   * - 25
     - ``CUTOUT_TIMEOUT``
     - a completion record with status 2 handed to the output

Memory registers
~~~~~~~~~~~~~~~~

A base register holds address bits 33:12 in its bits 21:0, so every region
starts on a 4 KiB boundary. These registers and ``LAG_LIMIT`` take effect at
once. ``MM_WEIGHT`` takes effect one cycle later than them, because the memory
manager registers it where it enters. The ring writer registers
``HIST_BASE``, ``P1_BASE`` and ``P2_BASE`` in the same way, so its writes
take them one cycle later too. Change the bases and the cut-out slot setup
only while ``CONTROL.ENABLE`` is 0, after a search reset, and only when
every cut-out slot has been released (``CUTOUT_RELEASE`` equal to
``CUTOUT_FILL``).

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x040
     - ``HIST_BASE``
     - RW
     - 0x00000
     - pass-0 history ring
   * - 0x044
     - ``P1_BASE``
     - RW
     - 0x20000
     - pass-1 ring
   * - 0x048
     - ``P2_BASE``
     - RW
     - 0x22000
     - pass-2 ring
   * - 0x04C
     - ``FDMT_BASE``
     - RW
     - 0x24000
     - FDMT rings
   * - 0x050
     - ``PLANE_BASE``
     - RW
     - 0x30000
     - DM-time plane
   * - 0x054
     - ``CUTOUT_BASE``
     - RW
     - 0x31000
     - cut-out slots
   * - 0x058
     - ``CUTOUT_SLOTS``
     - RW
     - 16
     - 8:0 number of slots, 1 to 256; 0 reads back as 1 and values above
       256 as 256
   * - 0x05C
     - ``CUTOUT_SLOT_SIZE``
     - RW
     - 0x900
     - 19:0 slot size in 4 KiB pages
   * - 0x060
     - ``CUTOUT_RELEASE``
     - RW
     - 0
     - 7:0 count of slots released by software, modulo 256. Software
       must release only slots already taken, so that ``CUTOUT_FILL -
       CUTOUT_RELEASE`` (modulo 256) stays between 0 and ``CUTOUT_SLOTS``.
       Any other value is taken as written and the admission rule applies
       to it modulo 256 all the same. For example, 0xFD written while
       ``CUTOUT_FILL`` is 0 counts three slots as taken, so with four slots
       one more cut-out is admitted, into the slot under the pointer.
   * - 0x064
     - ``CUTOUT_FILL``
     - RO
     - 0
     - 7:0 count of slots taken by the cut-out DMA, modulo 256

Configuration sets
~~~~~~~~~~~~~~~~~~

The search parameters form one configuration set. Software writes the shadow
set, then the effective sequence number, then ``COMMIT``. The block keeps up to
four committed sets in banks, each with its effective sequence number, and every
unit holds its own copy of the four banks. Every spectrum, block and detection
carries its sequence number, and each unit chooses the bank per sample: the
valid bank with the largest effective sequence number not above the sample's,
or, when every valid bank starts later, the valid bank with the smallest
effective sequence number. A block that straddles an effective sample therefore
uses the old set before it and the new set after it.

The set that a hard or search reset loads into bank 0 has no effective sequence
number of its own. It is taken for every sample before the effective sequence
number of the oldest committed set, and for every sample while it is the only
valid set. In the bank choice above it therefore counts as earlier than every
committed set, and the fallback to the smallest effective sequence number
applies only once it has been freed. For example, if a set is committed at
2^48 - 600 after a reset, samples from 2^48 - 600 on, past the wrap, take the
committed set, while samples 2^47 - 600 to 2^48 - 601 take the reset set.

A commit is refused when its effective sequence number is not above the newest
ingested sequence number (``N - 1``), when it is not above the effective
sequence number of the newest committed set, or when no bank is free. When
more than one applies, ``COMMIT_STATUS`` reports the lowest-numbered reason.
Before any beam has started, reason 1 does not apply. While the set loaded by
the last reset is the newest valid set, reason 2 does not apply, so the first
commit after a reset is refused only when it is not above ``N - 1``. An
accepted commit takes the lowest-numbered free bank. A refused commit changes
no bank. It sets ``COMMIT_STATUS.REFUSED`` with the reason, ``COMMIT_REFUSED``
and ``CNT_COMMIT_REFUSED``. A bank is freed when every beam and pass has passed
the effective sequence number of the next newer set, that is, when no sample
older than it is left anywhere in the search. The set loaded by a reset is
freed by the same rule, and a commit that later takes bank 0 makes it an
ordinary bank with that commit's effective sequence number. Whether a bank is
free at a given moment depends on processing progress, so a test that needs a
certain outcome waits for the progress first (``COMMIT_STATUS`` shows the valid
banks). A commit is decided a few cycles after the write of ``COMMIT``,
because ingest first finishes the header decision it has in flight. Every
header taken on ``s_axis`` before the access cycle of the ``COMMIT`` write is
decided first, so a packet it accepts counts in ``N``. A header taken in the
access cycle or later waits in the input buffer until the commit is decided.
A ``COMMIT`` write whose access cycle follows that of an earlier ``COMMIT``
write, up to that commit's decision, is ignored, and bit 3 of ``COMMIT_STATUS``
is set over that time.

After a hard reset or a search reset, bank 0 holds the shadow set as it then
stands, and the other banks are free. ``BANK_EFF_LO[0]`` and
``BANK_EFF_HI[0]`` read 0 for that set, although it has no effective sequence
number. A commit reaches every unit before ingest checks the next header, so
no item with a sequence number at or above the effective one is ever processed
with the older set.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x080
     - ``COMMIT_SEQ_LO``
     - RW
     - 0
     - bits 31:0 of the effective sequence number
   * - 0x084
     - ``COMMIT_SEQ_HI``
     - RW
     - 0
     - 15:0 bits 47:32
   * - 0x088
     - ``COMMIT``
     - WO
     - 0
     - 0 write 1 to commit the shadow set
   * - 0x08C
     - ``COMMIT_STATUS``
     - RO
     - 0x100
     - 0 last commit refused, 2:1 reason (1 not beyond the newest ingested
       sample, 2 not beyond the newest set, 3 no free bank), meaningful while
       bit 0 is set, 3 commit being decided, 5:4 bank of the last accepted
       commit, 11:8 valid banks
   * - 0x090 + 8k
     - ``BANK_EFF_LO[k]``
     - RO
     - 0
     - bits 31:0 of bank ``k``'s effective sequence number, k = 0 to 3
   * - 0x094 + 8k
     - ``BANK_EFF_HI[k]``
     - RO
     - 0
     - 15:0 bits 47:32

The shadow set follows. Its registers are RW and reset to the values shown.
Formats are unsigned fixed point where a fraction is given (u4.4 has four
integer and four fraction bits).

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Reset
     - Fields
   * - 0x200
     - ``SH_RFI_CLIP``
     - 0x0007_6A50
     - 7:0 clip threshold ``K`` u4.4, 11:8 mean shift ``A_M``, 15:12 scale
       shift ``A_S``, 16 clip enable, 17 automatic mask enable, 18 zero-DM
       enable
   * - 0x204
     - ``SH_RFI_SCALE``
     - 0x4000_0010
     - 15:0 lowest scale, 31:16 highest scale of an unmasked channel, u8.8
   * - 0x208
     - ``SH_NORM_GAIN``
     - 0x300
     - 11:0 normalization gain ``G``, u4.8
   * - 0x20C
     - ``SH_PASS_EN``
     - 0x7
     - 2:0 enable of passes 0, 1 and 2
   * - 0x210
     - ``SH_TRIAL_THRESH``
     - 0x0800
     - 15:0 detection threshold, S/N u8.8
   * - 0x214
     - ``SH_TRIG_THRESH``
     - 0x0C00
     - 15:0 trigger threshold, S/N u8.8
   * - 0x218
     - ``SH_CLUS_LINK``
     - 0x3010_0040
     - 15:0 time link in samples, 27:16 DM link in trials, 31:28 width link in
       width indices
   * - 0x21C
     - ``SH_CLUS_WINDOW``
     - 0x0800
     - 15:0 longest cluster span in samples
   * - 0x220
     - ``SH_RATE``
     - 0x0008_0040
     - 15:0 candidates, 31:16 triggers allowed per beam and rate window
   * - 0x224
     - ``SH_RATE_WINDOW``
     - 0x0400
     - 15:0 rate window in sample periods
   * - 0x240 + 16p
     - ``SH_INJ_CTRL[p]``
     - 0
     - injector program ``p`` (0 to 3): 0 enable, 12:8 beam; a beam at or
       above ``NUM_BEAMS`` matches no spectrum
   * - 0x244 + 16p
     - ``SH_INJ_START_LO[p]``
     - 0
     - bits 31:0 of the sample at which the pulse reaches the bottom of the band
   * - 0x248 + 16p
     - ``SH_INJ_START_HI[p]``
     - 0
     - 15:0 bits 47:32
   * - 0x24C + 16p
     - ``SH_INJ_SHAPE[p]``
     - 0
     - 11:0 DM trial index, 18:12 width in samples, 31:24 amplitude,
       unsigned, added to every channel on the track
   * - 0x400 + 4w
     - ``SH_MASK[w]``
     - 0
     - static channel mask, bit ``c mod 32`` of word ``c / 32`` masks channel
       ``c``; ``NUM_CHANNELS / 32`` words

Counters
~~~~~~~~

Counters are 32 bits, read only, saturate at 0xFFFF_FFFF, and are cleared by a
write of any value. An event in the cycle of the clearing write is counted after
the clear, so no event is lost.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Counts
   * - 0x100
     - ``CNT_HDR_ERR``
     - packets dropped for magic or version
   * - 0x104
     - ``CNT_BEAM_ERR``
     - packets dropped for the beam index
   * - 0x108
     - ``CNT_LEN_ERR``
     - packets dropped for length, ``tlast`` or channel count
   * - 0x10C
     - ``CNT_DUP``
     - duplicate and older spectra dropped
   * - 0x110
     - ``CNT_JUMP``
     - packets held and dropped for a jump
   * - 0x114
     - ``CNT_RESYNC``
     - resynchronizations after a jump
   * - 0x118
     - ``CNT_GAP_SAMPLES``
     - missing samples inserted for gaps
   * - 0x11C
     - ``CNT_LAG_SAMPLES``
     - missing samples inserted by lag fill
   * - 0x120
     - ``CNT_FLAGGED``
     - spectra accepted as missing for upstream flag bit 0
   * - 0x124
     - ``CNT_BEAM_LOST``
     - beams declared lost
   * - 0x128
     - ``CNT_RING_OVERRUN``
     - input-ring samples overwritten before a reader was done with them
   * - 0x12C
     - ``CNT_COMMIT_REFUSED``
     - refused commits
   * - 0x130
     - ``CNT_MEM_ERR``
     - read and write responses other than OKAY
   * - 0x134
     - ``CNT_RESYNC_DROP``
     - resync records dropped on a full queue
   * - 0x138
     - ``CNT_IN_STALL``
     - cycles with input valid held off by a full FIFO
   * - 0x13C
     - ``CNT_SPECTRA``
     - spectra accepted with data
   * - 0x140
     - ``CNT_CANDIDATES``
     - candidate records sent
   * - 0x144
     - ``CNT_TRIGGERS``
     - trigger records sent
   * - 0x148
     - ``CNT_CAND_DROP_RATE``
     - candidates dropped by the rate limit
   * - 0x14C
     - ``CNT_CAND_DROP_FULL``
     - candidates dropped on a full queue
   * - 0x150
     - ``CNT_TRIG_DROP_RATE``
     - triggers dropped by the rate limit
   * - 0x154
     - ``CNT_TRIG_DROP_FULL``
     - triggers dropped on a full queue
   * - 0x158
     - ``CNT_CLUSTER_EVICT``
     - clusters evicted from a full table
   * - 0x15C
     - ``CNT_LATE_DROP``
     - detections dropped below a beam's release floor
   * - 0x160
     - ``CNT_CUTOUT_DONE``
     - cut-outs completed with status 0
   * - 0x164
     - ``CNT_CUTOUT_REFUSED``
     - cut-outs refused
   * - 0x168
     - ``CNT_CUTOUT_INCOMPLETE``
     - cut-outs overtaken by the ring writer or cut short by a new epoch
   * - 0x16C
     - ``CNT_BLOCKS``
     - FDMT blocks completed
   * - 0x170
     - ``CNT_CUTOUT_TIMEOUT``
     - cut-outs that timed out waiting for durable samples (status 2)

Memory
------

Bus use
~~~~~~~

The block is an AXI4 manager with 512-bit data. Every burst is INCR with
``awsize`` and ``arsize`` of 6 (64 bytes a beat), at most 16 beats long, and
never crosses a 4 KiB boundary. Each outstanding read burst has its own
``arid``, so at most 64 reads are outstanding, and read data may return in any
order across IDs. A write burst uses the ID of the client that wrote it (0 ring
writer, 1 input reader, 2 off-chip FDMT, 3 trial plane, 4 cut-out DMA). Write
data follows the order of the write addresses, and the address of a burst is
never later than its first data beat. A response other than OKAY is counted in
``CNT_MEM_ERR`` and sets ``MEM_ERR``. The data of a failed read is used as it
arrives.

Memory map
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Region
     - Base
     - Size, full
     - Size, small
   * - pass-0 history ring
     - ``HIST_BASE``
     - 512 MiB
     - 4 MiB
   * - pass-1 ring
     - ``P1_BASE``
     - 32 MiB
     - 256 KiB
   * - pass-2 ring
     - ``P2_BASE``
     - 32 MiB
     - 256 KiB
   * - FDMT rings
     - ``FDMT_BASE``
     - given in *FDMT formulation*
     - given in *FDMT formulation*
   * - DM-time plane
     - ``PLANE_BASE``
     - 16 MiB
     - 128 KiB
   * - cut-out slots
     - ``CUTOUT_BASE``
     - ``CUTOUT_SLOTS`` x ``CUTOUT_SLOT_SIZE``
     - the same

Regions must not overlap. The reset bases fit both configurations.

Input rings
~~~~~~~~~~~

Each ring holds whole spectra, one byte a channel, channel ``c`` at byte ``c``
of the spectrum. Pass-0 sample ``s`` of beam ``b`` lies at ``HIST_BASE + (b *
HIST_DEPTH + s mod HIST_DEPTH) * NUM_CHANNELS``. Pass-1 sample ``j`` (covering
full-rate samples ``2j`` and ``2j+1``) lies at ``P1_BASE + (b * DEC_DEPTH + j
mod DEC_DEPTH) * NUM_CHANNELS``, and pass-2 sample ``k`` (full-rate samples
``4k`` to ``4k+3``) at ``P2_BASE`` in the same way. The bytes are the signed
8-bit samples of *Front-end processing*. A missing sample is written as zeros.

The ring writer keeps three positions and a generation bit for each beam and
pass, with positions in samples of that pass. A position of pass ``p`` is
published modulo 2^(48-p) with its upper ``p`` bits zero, and ``max`` below
means the later of two positions by the rule above:

.. list-table::
   :header-rows: 1

   * - Position
     - Meaning
   * - epoch
     - first sample since the beam last started or resynchronized; readers
       treat earlier samples as zero
   * - durable
     - one past the last sample whose write response has returned, with every
       earlier sample of the epoch also durable
   * - valid_from
     - oldest sample that has not been overwritten; it is ``max(epoch, w -
       depth)`` where ``w`` is one past the newest sample written
   * - generation
     - one bit that toggles at every start and resynchronization, so that a
       restart at an unchanged epoch is seen. It toggles at most once a
       cycle, so a reader that compares it with its value in the cycle before
       sees every restart. A copy kept over several cycles cannot tell an
       even number of restarts from none.

DM-time plane and cut-out slots
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The plane holds, for every beam and reported DM row, four slots of 32 samples,
one companded byte a sample (the code of *FDMT formulation* with code scale 0,
in quarter S/N units). Slot ``k`` of row
``r`` of beam ``b`` occupies 32 bytes at ``PLANE_BASE + ((b * 4 + k) * R + r)
* 32``, where ``R`` is the number of reported rows (4,096 full, 256 small).
Block ``n`` of a pass uses slot ``n mod 4``.

Cut-out slots form a ring of ``CUTOUT_SLOTS`` buffers of ``CUTOUT_SLOT_SIZE``
pages from ``CUTOUT_BASE``. A cut-out holds the pass-0 spectra of its span,
sample after sample, as they are in the history ring. The DMA keeps a slot
pointer. Each admitted cut-out takes the slot under the pointer, increments
``CUTOUT_FILL`` and moves the pointer to the next slot, or back to slot 0 after
slot ``CUTOUT_SLOTS - 1``. Software reads a slot after its completion record
and then increments ``CUTOUT_RELEASE``, so slots are released in the order in
which they were taken. A cut-out is admitted only when ``CUTOUT_FILL -
CUTOUT_RELEASE`` (modulo 256) is below ``CUTOUT_SLOTS``. Otherwise it is refused
with trigger flag bit 2 and counted, so the DMA never overwrites a slot that
software has not released.

The pointer wraps with the ring of slots and not with ``CUTOUT_FILL``. Where
``CUTOUT_SLOTS`` does not divide 256, ``CUTOUT_FILL mod CUTOUT_SLOTS`` would jump
back to slot 0 when ``CUTOUT_FILL`` wraps and could land on a slot that is still
taken. A hard reset sets the pointer to slot 0. A search reset keeps it, as it
keeps ``CUTOUT_FILL``, because the slots taken before the reset stay taken until
software releases them. A write that changes ``CUTOUT_SLOTS`` returns the
pointer to slot 0, so a new ring of slots starts at its first slot. The trigger
and completion records give the slot of every cut-out.

Resets
------

Hard reset
~~~~~~~~~~

``rst_n`` is asserted asynchronously and released through a two-flop
synchronizer. It clears all control state, the register file included. It is
also the reset of the AXI4 memory port, so the memory subsystem outside must
drop every transaction in flight with it. It is also the reset of the output
stream. A record that is leaving on ``m_axis`` is cut, so the consumer of
``m_axis`` is reset with the block. RAM and external memory contents are
never assumed after a hard reset. Every ring, the FDMT history and the plane
track how many blocks of each beam and pass are valid and read zero before
that. The RFI statistics carry a valid bit per beam, which starts them from
``RFI_SEED``, and the trial statistics carry a three-bit state per beam and row
group and seed after the wait of *Back-end rules*, section Row statistics.
While reset is asserted and until the synchronized reset is released, ``s_axis_tready``, ``m_axis_tvalid``, every AXI valid and ready
output and ``irq`` are low, and no port accepts a transfer. ``pready`` stays 1
so that an APB access during reset completes, but it reads zero and writes
nothing. The first cycle after the synchronized release accepts transfers on
every port that is enabled. ``s_axis`` takes its first beat in the second cycle
after the access cycle of a write that sets ``CONTROL.ENABLE``, because the
register resets to 0 and ``s_axis_tready`` is registered behind it.

An APB transfer is taken in its access cycle. A write whose setup cycle falls
in reset and whose access cycle is the first cycle after the release is
therefore taken, by every register alike, ``CUTOUT_RELEASE`` included. A write
whose access cycle falls in reset writes nothing.

Search reset
~~~~~~~~~~~~

Writing 1 to ``CONTROL.SEARCH_RESET`` resets the search while the register file
keeps its values and counters. Ingest stops taking packets at the next packet
boundary and holds ``s_axis_tready`` low. Every unit finishes the memory bursts
it has started and issues no new ones. The FDMT engines and the trial unit
start no new block or row group, and the cut-out DMA requests no new chunk and
starts no new cut-out. Detections already computed still pass through
clustering and the rate limiters into the queues, but the output stream starts
no new record. A record that is leaving on the output stream completes first.

The search state is cleared in one cycle once the input FIFO is empty and the
front end has passed on every item it held, the memory manager reports that no
read or write is outstanding, the ring writer, the FDMT engines and every
back-end unit are idle, and no packet or record is half transferred. Spectra
that leave the input FIFO after ingest has stopped are dropped by the ring
writer and never written. The clear covers beam tracking, the input FIFO, the
RFI valid bits, the decimators, the ring positions, the FDMT state, the row
statistics valid bits and plane slot counts, the cluster tables, floors and rate
windows, the cut-out finish times, and the resync, candidate, trigger and
cut-out queues. Records still in a queue are dropped. Cut-outs queued or being
copied are dropped without a completion record, their slots stay taken until
software releases them, and ``CUTOUT_FILL`` and the slot pointer keep their
values. Bank 0 is then loaded from the shadow set as after a hard reset, with
no effective sequence number (Configuration sets). From the cycle after the
clear, ``SEARCH_RESET`` reads 0 and ``SEARCH_RESET_DONE`` is set. Intake
resumes in the cycle after that if ``CONTROL.ENABLE`` is 1, so
``s_axis_tready`` is low at a packet boundary in the access cycle of every
``CONTROL`` read that returns ``SEARCH_RESET`` 1.

A search reset returns ``COMMIT_STATUS`` to its reset value 0x100. Loading bank
0 from the shadow set acts as a commit into bank 0, and the other banks are
free, so the register reads as it does after a hard reset: no refusal, bank 0
as the last bank taken and bank 0 alone valid. ``BANK_EFF_LO[0]`` and
``BANK_EFF_HI[0]`` read 0. The record of earlier refusals stays in
``COMMIT_REFUSED`` and ``CNT_COMMIT_REFUSED``, as with every other event and
counter, while ``COMMIT_STATUS``, like ``STATUS``, shows the state as it
stands.

Concurrent requests
-------------------

.. list-table::
   :header-rows: 1

   * - Meeting
     - Outcome
   * - ring writer and a reader on one ring slot
     - The writer never waits for readers. A reader checks ``valid_from`` again
       when its data has returned and uses zero for every sample below it. The
       writer raises ``valid_from`` before it issues the overwriting burst, so
       data read before that is intact. An overwrite of a sample a reader still
       needs is counted in ``CNT_RING_OVERRUN``.
   * - reader and ring writer on a sample not yet durable
     - A reader never requests a sample at or above ``durable``.
   * - two clients of the memory manager on one address
     - The order is free. The memory manager orders nothing across clients, and
       every read-after-write dependency waits for the writer's own write
       completion.
   * - one client's requests
     - Read data returns in request order. Write completions return in write
       order.
   * - commit and a packet header in the same cycle
     - The commit is taken first and compared with ``N`` before that packet.
       Ingest holds the header until the commit is decided.
   * - commit and a unit using a bank
     - A committed bank is never an older bank's replacement while it is in
       use, because only free banks are written.
   * - commit of injector programs and a pulse in progress
     - Spectra before the effective sequence number take the old programs and
       spectra from it on the new ones, so a pulse can change at that sample
       boundary.
   * - counter clear and a counted event in one cycle
     - The counter reads 1 afterwards.
   * - ``EVENT`` clear and a new event of that bit in one cycle
     - The bit stays set.
   * - hard reset and open bursts
     - Every transaction in flight is dropped on both sides. After reset the
       block starts with no outstanding transaction and reuses every ID.
   * - search reset and open bursts
     - Open bursts complete and their responses are taken before the state is
       cleared.
   * - a trigger record dropped on a full trigger queue
     - An admitted cut-out is still copied and its completion record sent.
   * - software slot release and the cut-out DMA
     - A slot counts as free from the cycle after the write of
       ``CUTOUT_RELEASE``.
