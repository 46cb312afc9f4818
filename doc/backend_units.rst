Back-end units
==============

Clustering unit
---------------

The clustering unit (``mfrb_cluster``) applies the clustering rules of
*Back-end rules*, section Clustering, to the detections and block-end markers of
the trial unit. It keeps the cluster table of the beam in progress in flops and
the tables of the other beams in a RAM, one word per entry. Detections are
decided at one a cycle. Block starts, block ends, evictions and merges of several
clusters are stepped through by a small sequencer that stalls the detection
pipeline while it works. Every candidate, trigger and beam restart leaves on its
own cycle, in the order of the rules, and nothing waits for the candidate
queue.

Ports
^^^^^

=======================  =========  ===========================================================
Port                     Direction  Meaning
=======================  =========  ===========================================================
``trl_clu_valid``        in         detection or block-end marker valid
``trl_clu_det``          in         ``det_t``
``clu_trl_ready``        out        item taken, low in reset and in the first cycle after it
``clu_cq_cand_valid``    out        one-cycle candidate strobe
``clu_cq_cand``          out        ``rec_candidate_t``, complete candidate record
``clu_cq_cand_blk``      out        ``clu_blk_t`` of the candidate
``cq_clu_cand_ready``    in         must be high whenever ``clu_cq_cand_valid`` is, not used
``clu_cq_trig_valid``    out        one-cycle trigger strobe
``clu_cq_trig``          out        ``cut_req_t``, the peak when the trigger is raised
``clu_cq_trig_blk``      out        ``clu_blk_t`` of the trigger
``cq_clu_trig_ready``    in         must be high whenever ``clu_cq_trig_valid`` is, not used
``clu_cq_beam_clear``    out        one-cycle strobe, clear the rate windows and ``Fb`` of a beam
``clu_cq_clear_beam``    out        beam of ``clu_cq_beam_clear``
``clu_ctrl_evict``       out        ``CLUSTER_EVICT`` event, with the evicted candidate
``clu_ctrl_late_drop``   out        ``LATE_DROP`` event
``clu_ctrl_idle``        out        no item held or in flight, no strobe pending
``rw_clu_generation``    in         generation bit of every beam's pass-0 ring
``fdmt_clu_issue``       in         one-cycle strobe, the scheduler has issued a block
``fdmt_clu_issue_beam``  in         beam of the block of ``fdmt_clu_issue``
``ctrl_all_clear``       in         clears every table, floor and last key
``ctrl_all_halt``        in         not used, the unit does no memory work
=======================  =========  ===========================================================

``clu_blk_t`` is defined in ``mfrb_pkg``, because both units use it. It
carries the settings of the block being clustered when the record was released
or raised, because the candidate queue applies the rate limits of that block
and the cut-out DMA needs its end sample ``E``.

.. table:: Fields of ``clu_blk_t``, most significant first

   ===============  ====  ================================================
   Field            Bits  Contents
   ===============  ====  ================================================
   ``cand_rate``    16    ``SH_RATE`` bits 15:0 of the block
   ``trig_rate``    16    ``SH_RATE`` bits 31:16 of the block
   ``rate_window``  16    ``SH_RATE_WINDOW`` of the block
   ``block_end``    48    end sample ``E`` of the block
   ===============  ====  ================================================

At most one of ``clu_cq_cand_valid``, ``clu_cq_trig_valid`` and
``clu_cq_beam_clear`` is high in a cycle, so the cycle order is the order of
the rules. A trigger always leaves before the candidate of its cluster.
``clu_cq_beam_clear`` follows the last candidate of the flush that caused it,
and you must apply it to both rate windows and to ``Fb`` of that beam before the
next record. The candidate record is complete, with kind 1, the beam in the
header and zeros in the reserved fields.

Input order
^^^^^^^^^^^

Every item of a block carries the beam, pass, ``block_end_seq``, ``first``
flag, ``epoch_count`` and ``cfg`` of its block, detections as much as the
marker. The unit needs the key and the ``first`` flag at the first item of a
block, because a flush and the time check come before the block's detections.
The items of one block are contiguous, and the block ends with its marker. The
trigger bit of a detection is ``snr >= trig_thresh``, taken from the
detection's own ``trig_thresh``.

Pipeline
^^^^^^^^

The input passes a two-entry FIFO, so ``clu_trl_ready`` is a flop. The next item
then goes through four stages:

#. Load. The link bounds ``t + Lt``, ``t - Lt``, ``u + Ld``, ``u - Ld``,
   ``x + Lx`` and ``x - Lx``, the width code ``x``, the trigger bit and the
   watermark offset of the block key are computed on the way into the first
   stage register.
#. Compare. All 48-bit comparisons of the detection with the 16 entries run in
   parallel: the two time conditions of a friend and the detection time
   against ``first``, ``last`` and the peak time. The detection is also
   compared with the times of the two detections ahead of it. The results are
   registered.
#. Friend search. The DM and width conditions (13 and 5 bits) are evaluated
   against the current entries, the friend set and the free set are formed
   and the placement is picked: the lowest friend, or the lowest free entry
   when there is none. The time is tested against the beam's floor. The
   friend set, the placement, the floor test and the time relations are
   registered.
#. Decide. The registered placement is applied: the detection joins its
   friend, starts a cluster in the free entry, or is dropped below the floor.
   More than one friend starts a merge, and no friend with no free entry an
   eviction.

A detection in the compare or friend stage sees the table before the write
that the decide stage makes in the same cycle. A placement changes one entry,
and each bound of that entry either stays or moves to the placed detection: a
join keeps the earlier ``first``, the later ``last`` and the wider DM and width
range, and a start replaces the entry by the detection. A bound test against
the new entry is therefore the OR of the old test and the test against the
placed detection alone for the outer bounds of a friend, and their AND for
"earlier than ``first``" and "later than ``last``". The peak relations become
those of the placed detection where its peak wins. The compare stage applies
this to its results with its compare against the detection being decided. The
friend stage applies it with the time compare against the detection ahead,
which it registered one cycle earlier, and with a DM and width test of its own
against that detection. It forms the friend test of every entry as the entry
stands, as joined by the placed detection and as started by it, and the
placement only selects one of the three. Back-to-back detections of one beam
are thus decided at one a cycle, and the placement of the cycle reaches either
stage only as the select of a multiplexer.

While the decide stage runs a sequence, the next detection waits in the friend
stage and the compare stage is not loaded. The waiting detection's time
relations follow every table write of the sequence. A fold copies the
relations of the folded entry where its ``first``, ``last`` or peak time wins,
and the start that follows an eviction is applied like a placement. The DM and
width bounds, the valid and closed bits and the floor are read from the table
in the cycle that the detection moves on, so it moves on in the last cycle of
the sequence without a new compare. A fold or an eviction start therefore
never falls in a cycle that loads the compare stage, and no detection moves on
in a cycle with a fold, so the friend search applies a placement only.

The placement comes from a register. It drives only the write enables of its
entry, and the value written is prepared for every entry regardless of the
decision: the merge with the detection for an entry in use, and the new
cluster for a free one. Whether a merge or an eviction follows is registered
with the placement, and so is a flag that the next cycle places a detection,
so neither the write enables nor the stall of the stages behind depend on a
decode of the sequencer state. The lowest entry of a set is found by testing
the bits below each one directly rather than through a carry chain.

Cluster table
^^^^^^^^^^^^^

The working table holds the 16 entries of *Back-end rules*, section Cluster
table (231 bits each), their valid bits and a 16 x 16 bit order matrix. Bit
``(i, j)`` of the matrix is set when the peak time of entry ``i`` is strictly
earlier than that of entry ``j``. The entry with the earliest peak of any set,
the lower index on a tie, is then found in one cycle without a 48-bit
comparison. The matrix row and column of an entry are written whenever its peak
changes, from the compare results of the detection or by copying the row and
column of the folded entry.

When the first item of a block belongs to another beam than the working table,
the sequencer swaps the working table with the RAM one entry a cycle. Entry
``i`` of the old beam is written in the cycle that entry ``i`` of the new beam
is read, and the word read is loaded four cycles later, so no entry is
overwritten before it has been written back. A swap takes 21 cycles. The RAM
is an ``mfrb_ram_1r1w`` of ``16 * NUM_BEAMS`` words of 247 bits (an entry and
its row of the matrix) on the pipelined wrapper, with a read latency of 4. The
valid bits of every beam stay in flops. Consecutive blocks of one beam swap
nothing.

.. table:: Storage, full configuration

   =========================================  ========================  =======
   Item                                       Kind                      Bits
   =========================================  ========================  =======
   working table, valid bits and matrix       flops                     3,968
   valid bits, floors and last keys of beams  flops                     3,712
   tables of all beams                        RAM, 512 x 247 bits       126,464
   =========================================  ========================  =======

In the full configuration the table RAM tiles onto 16 ``fakeregfile_128x64``
macros, four rows of four, and the wrapper registers the request beside each
group of two rows (eight macros) and the read data beside each group before
its select. In the small and four-beam configurations it is 64 words deep and
takes four ``fakeregfile_64x64`` macros in one row. The earlier organization,
one word of 3,952 bits per beam, tiled onto 86 macros in one row that were read
directly from one address register.

Size and placement
^^^^^^^^^^^^^^^^^^

Most of the logic is the working table, because its 16 entries are compared,
merged and searched in parallel every cycle. The beams add only their valid
bits, floors and last keys, so a smaller ``NUM_BEAMS`` would not make the unit
much smaller. The earlier unit, with one table word per beam and the friend
search in its decide cycle, gave 102,245 cells and 20,030 um2 in a flat
synthesis of the full configuration, of which 7,090 um2 were the 86 macros of
the table RAM. The present unit has not been synthesized at full size.

Every register-to-register path of the unit holds at most one of these: a
48-bit add or compare, a 14-bit compare with the friend search and the pick of
the lowest entry, or a 16-bit compare with the merge of one entry. The 48-bit
steps are the time bounds on the way in, the compares of the compare stage, the
floor test of the friend stage and the watermark steps of a block end, each in
a cycle of its own. A one-hot pick of an entry reaches the table or an output
register only from a register.

The unit is placed whole, as one unit of the design. Its modules exchange the
whole working table, which gives ``mfrb_cluster_table`` 5,061 pins in the full
configuration, too many for a die sized for its cells.

Sequencer
^^^^^^^^^

The sequencer runs one of the sequences below while the detection pipeline
waits. A trigger run and a release run pick their first entry in a cycle of
their own and register it with its closed bit, and every later pick is formed
from the registered one while that entry is emitted, so records leave at one a
cycle and no table operation waits for a pick. An eviction registers whether
its victim owes a trigger in the same way. A release run releases the valid
entry with the earliest peak while it is closed. Each release sets the beam's
floor.

The sequencer also registers, from its next state, which of its table steps
runs in the next cycle: load, close, trigger, release, eviction or fold. Each
group of four entries has its own copy of these flags, so the write enables
and multiplexer selects of an entry come from its group's registers, and no
decode of the sequencer state is spread over the whole table. A further copy
forms the table operation and the entry masks of the cycle (the target,
source and close masks), each from registers through an AND and an OR.

.. table:: Sequences

   =============================  =========================================================
   Case                           Steps (one cycle each unless a loop)
   =============================  =========================================================
   first item of a block          swap tables (21 cycles, only on a beam change), compare
                                  the key with the beam's last key, store the key, then
                                  the flush if ``first = 1``
   flush                          close every open cluster, raise every owed trigger in
                                  peak order (loop), release every cluster (loop), then
                                  clear the floor and strobe ``clu_cq_beam_clear`` when
                                  time has gone back
   block-end marker               form ``Wm``, form ``Wm - Lt`` and ``Wm - Wc``, compare
                                  all entries, close, raise triggers in peak order (loop),
                                  release run
   detection, no friend, no room  pick the earliest peak, raise its owed trigger, release
                                  it as evicted, release run, compare ``t`` with the new
                                  floor, then drop it or start it in the lowest free entry
   detection, several friends     join the lowest friend in the decide cycle, then fold
                                  each further friend into it: pick, read, compare, apply
                                  (4 cycles a friend)
   =============================  =========================================================

Detections of one beam that need no sequence are decided at one a cycle, also
back to back, and the detection behind a sequence is decided in the cycle after
it ends. A block start takes 3 cycles, or 23 with a swap, and a block end with
``n`` triggers and ``m`` releases takes ``9 + n + m`` cycles, a flush a few
cycles more. The trial unit sends at most one detection a row, and a row takes
it 4 cycles, so the unit keeps up with it with a wide margin. Its share of the
period budget is well below that of the trial unit.

The watermark offset ``Wm - E`` lies between -127 and 1 and depends only on the
low seven bits of ``E`` and on the pass. It is computed on the way in, so the
48-bit work at a block end is one add and two subtracts, each in its own cycle.

Special cases
^^^^^^^^^^^^^

A block whose key is not greater than the beam's last key counts as time going
back only when it has ``first = 1``. The first block of a beam after a reset or
a search clear has no last key, so it clears nothing and sends no
``clu_cq_beam_clear`` (the queue side starts cleared anyway). The last key is
stored at the start of every block.

A restart of a beam is a change of the generation bit of its pass-0 ring. The
unit keeps one flag a beam that marks the beam's clusters as belonging to an
earlier epoch. Every restart of the beam sets the flag. When a block has
started, after its flush, the flag is set if the block was issued before the
beam's last restart and cleared otherwise. A trigger carries the flag in
``cut_req_t.old_epoch``. The triggers of a flush are raised before the flag
takes the new block, so they are judged by the block before it. The clusters
of a beam always belong to its last block, because a new epoch begins with a
flush.

Whether a block was issued before the last restart is decided by counting
blocks, so the rule holds for any number of restarts. The scheduler asserts
``fdmt_clu_issue`` with the beam in the cycle after it issues a block, and the
blocks of one beam start their clustering in the order of issue (*Back-end
rules*, section Block order into clustering). A skipped block of a disabled
pass is not reported, because it never reaches clustering. For every beam the
unit counts the blocks issued and not yet started. At each restart it copies
that count into a count of older blocks, and a strobe in the cycle of the
restart is included, because its block was issued in the cycle before. A block
that starts while the older count is not zero, or in the cycle of a restart of
its beam, belongs to an earlier epoch, and the older count steps down.

At most 18 blocks of a beam lie between issue and the start of their
clustering: one a pass until the off-chip engine reports it done, four in the
contexts of the trial unit, eight in its record FIFO, and three in the input
FIFO and first stage of this unit. Both counts of a beam are therefore 5 bits
wide.

The unit also counts the restarts of every beam modulo ``2^EPOCH_COUNT_W``
(64), as the scheduler does, and a trigger carries the count of the cycle it
is raised in ``cut_req_t.epoch_count``. Only the cut-out admission decides by
this count (section Admission below). The count in the block records serves
the checker only.

``ctrl_all_clear`` clears every valid bit, floor and last key and forgets which
beam is in the working table. It is given only when the unit is idle, so no
item is half done. RAM contents are not cleared, because the valid bits in
flops cover them.

Checker
^^^^^^^

``mfrb_cluster_chk`` is bound to ``mfrb_cluster``. It checks the ports in reset,
the input handshake and the fields that must be equal across a block, that at
most one record leaves a cycle and the queue side is ready for it, that the
candidates of each beam leave in non-decreasing peak time until a beam clear,
that a trigger is raised only for a cluster that owes one, that a detection is
placed in one entry with no other table operation in the cycle, a new cluster
in the lowest free entry and a join in an open one, that releases and folds
use entries in use, that a detection enters the decide stage only behind a
finished one, that no fold or eviction start falls in a cycle that loads the
compare stage, and that every detection taken is joined, started or dropped and
counted once the unit is idle. In the decide cycle it also searches the table
afresh and checks that the registered friend set, placement, floor test and
time relations equal that search, so a fault of the forwarding is caught in the
cycle where it happens. For the epochs it checks that both block counts of
every beam stay within 18, that no block starts with none issued, and that a
block judged to be of the present epoch carries the epoch count of its beam.

Candidate queue and cut-out DMA
-------------------------------

The candidate queue (``mfrb_cq``) and the cut-out DMA (``mfrb_cutout``) take
the candidates and triggers that the cluster unit releases and turn them into
records on the output stream and cut-outs in memory. Both work one record a
cycle and never hold up the cluster unit. A record is taken, or it is dropped
and counted. The rules they implement are those of *Back-end rules*, sections
Candidate queue and triggers and Cut-out DMA. This section describes how they
are built and fixes the details that those sections leave open.

Data flow
^^^^^^^^^

A candidate passes the candidate rate limiter (``mfrb_cq_rate``) and is written
to the candidate queue, 256 entries of 256 bits in a RAM. A trigger passes its
own rate limiter and is then offered to admission (``mfrb_cutout_adm``) inside
the DMA. Admission returns the finished trigger record with its flags, slot and
span, and the candidate queue writes it to the trigger queue of 16 entries. An
admitted cut-out also goes into the request queue of the DMA, 256 entries of
128 bits. The copy engine (``mfrb_cutout_copy``) takes the cut-outs from that
queue in admission order, one at a time, and sends a completion record when the
last write of the slot has its completion.

.. table:: Latency from the cluster port

   ============================================  ======
   Path                                          Cycles
   ============================================  ======
   record to rate decision (drop event)          3
   trigger to admission decision                 9
   candidate or trigger into its queue to the    3
   head of the queue
   ============================================  ======

Every queue is a RAM FIFO (``mfrb_cq_fifo``) built on ``mfrb_ram_1r1w`` with a
three-entry flop stage at its output. It has a clear input, so
``ctrl_all_clear`` empties it in one cycle.

Ports toward the cluster unit
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Both readies are low in reset and in the first cycle after it, and high from
then on. Each record carries the rate settings of the block being clustered in
a ``clu_blk_t``. The candidate limiter uses ``cand_rate`` and ``rate_window``.
The trigger limiter uses ``trig_rate`` and ``rate_window``, and admission takes
``block_end`` as the end ``E`` of the block during which the trigger was
raised.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clu_cq_cand_valid``, ``clu_cq_cand``
     - in
     - ``rec_candidate_t``
     - released candidate, kind and all fields filled in
   * - ``clu_cq_cand_blk``
     - in
     - ``clu_blk_t``
     - rate settings for the candidate
   * - ``cq_clu_cand_ready``
     - out
     - 1
     - high except in reset
   * - ``clu_cq_trig_valid``, ``clu_cq_trig``
     - in
     - ``cut_req_t``
     - raised trigger
   * - ``clu_cq_trig_blk``
     - in
     - ``clu_blk_t``
     - rate settings and block end for the trigger
   * - ``cq_clu_trig_ready``
     - out
     - 1
     - high except in reset
   * - ``clu_cq_beam_clear``, ``clu_cq_clear_beam``
     - in
     - 1, ``BEAM_W``
     - time has gone back on this beam: clear its two rate windows and its
       finish time ``Fb``

A beam clear is applied after the records presented in the same cycle, so you
can raise it together with the last record of the flush. It travels down the
trigger path behind those records and reaches admission in order.

Rate limiter
^^^^^^^^^^^^

The window state of every beam (open bit, start ``Rs`` and count) is held in
flops. The limiter has three stages. The first registers the record. The second
forms ``t - Rs`` for the stored start and ``t - t'`` for the record one stage
ahead. The third decides. When the record ahead was of the same beam and opened
a new window, the third stage uses ``t - t'``, because the stored start was
read before that record wrote it. Counts are read in the third stage and are
therefore always current. Both counts after the decision are formed ahead of the
window compare, which keeps the 48-bit compare off the count adder.

Trigger ahead of candidate
^^^^^^^^^^^^^^^^^^^^^^^^^^

The trigger path through admission is seven cycles longer than the candidate
path. To keep a trigger ahead of the candidate of its cluster, the head of the
candidate queue is shown to the output framing only while no trigger is in the
trigger limiter, in admission or in the trigger queue. A candidate that is
already shown stays valid until it is taken. The output framing then takes
triggers first.

Admission
^^^^^^^^^

Admission is a pipeline of six stages that takes one trigger a cycle. The first
five stages compute the pass ``p``, the sweep ``F(u)``, the span, the cost
``c`` as a shift of the length (the bytes of a period are a power of two in both
configurations) and the time limit ``first + HIST_DEPTH - CUT_LAG``. The last
stage reads ``Fb`` of the beam and decides. It computes ``Fb + c`` and both
compares against ``Fb`` and against ``E + 1`` in parallel and then selects, so
one 48-bit compare sits between the ``Fb`` flops and the decision. An admitted
``Fb`` is held in a pending register for one cycle before it is written to its
beam, so the slot rule drives a few flops rather than the enables of every
beam's ``Fb``. A trigger of the same beam one or two cycles behind takes the
value from the decision or from the pending register.

The last stage also marks the queue entry as stale when the trigger has
``old_epoch`` set or its epoch count differs from the count of its beam.
Admission keeps this count itself, adding one whenever the generation bit of
the beam's pass-0 ring changes, and clears it with ``ctrl_all_clear``, so it
follows the count that the scheduler gives every block. The count includes a
change in the same cycle, so it always agrees with the epoch that the stage
reads beside it. A restart in the decision cycle also marks the entry. A
trigger takes a fixed 9 cycles from the cluster port to the decision, and no
stage on that path can stall, while 64 restarts of a beam take at least 128
of its spectra, so the compare of the 6-bit counts is exact. A stale
trigger is admitted, refused and counted like any other. The scheduler, the
cluster unit and admission step their counters on the same clock edge, and the
checker ``mfrb_epoch_count_chk``, bound at the top level, asserts that they are
equal for every beam in every cycle.

The slot rule compares ``CUTOUT_FILL - CUTOUT_RELEASE`` (modulo 256) with
``CUTOUT_SLOTS``. Both counts are registered in the unit, so the rule uses the
values of the cycle before the decision and no port reaches the fill count,
the slot pointer or the trigger record in one cycle. The register file takes
a ``CUTOUT_RELEASE`` write in its access cycle, like every other register, and
passes the written count to the unit in that same cycle, so the copy in the
unit changes at the end of the access cycle. An admission in the access cycle
of a ``CUTOUT_RELEASE`` write therefore sees the count before the write, and
the next cycle sees the new count, as the interface specification requires.
This holds for a write whose setup cycle falls in hard reset as well, because
nothing is taken in the setup cycle. ``CUTOUT_SLOTS`` takes effect one cycle
later than the register, which no admission can tell apart while the rule
below on changing it is kept, because every slot is then free under both
counts.

The slot is taken from a ring pointer that counts admissions modulo
``CUTOUT_SLOTS`` and restarts at 0 when ``CUTOUT_SLOTS`` changes. It equals
``CUTOUT_FILL mod CUTOUT_SLOTS`` whenever ``CUTOUT_SLOTS`` divides 256, which
includes the reset value of 16. For other slot counts the two differ after
``CUTOUT_FILL`` wraps, and the pointer is the one that never hands out a slot
that software still holds. Change ``CUTOUT_SLOTS`` only when every slot has been
released.

Copy
^^^^

The copy engine reads whole samples in chunks that end on a 16-beat boundary of
the ring (one sample a chunk in the full configuration, up to 16 in the small
one). A chunk is requested once all its samples are below ``durable`` and the
copy buffer has room for it. The buffer holds 32 beats of 512 bits, and room is
reserved at the request and given back as beats leave, because read data has no
ready. Samples before the epoch are not read.

Each returned beat is compared with the ring's ``valid_from`` of the cycle in
which it returned. A beat below it, and every beat that returns after the epoch
of the beam has changed, is written as zeros and makes the cut-out incomplete.
Requests already issued when the epoch changes are completed, but their data is
replaced by zeros. No further chunk is requested after an epoch change. A stale
cut-out reads nothing, writes its whole slot as zeros and is incomplete.

The engine sees an epoch change by the generation bit of the beam's pass-0
ring, never by its epoch sample, because a restart can return to the same
sample. It counts the queue entries pushed and started, modulo 512, and keeps
for every beam the push count of its last restart with a flag. The flag stays
set until every entry pushed before that restart has started. An entry that
starts while the flag of its beam is set, or in the cycle of a restart of its
beam, was admitted in an earlier epoch and is copied as after an epoch change.
From its start the engine watches the generation of the beam being copied in
every cycle.

The wait for durable data is bounded by ``CUT_WAIT_CYCLES``, as *Back-end
rules*, section Copy and completion, gives. The engine counts a cycle as
waiting while the chunk it has prepared is not yet below ``durable``. After a
timeout it requests no further chunk, the reads already issued return their
data into the slot, and the rest of the slot is written as zeros.

The slot is written in aligned groups of 16 beats, and a group starts only when
all of its beats are at hand, so the memory manager forms full write bursts. The
last beat of the slot is marked. When its completion arrives, the completion
record is loaded into the output register, and the next cut-out starts. A
completion whose write response was not OKAY still reports status 0, because
the status describes the ring data only and the memory error is counted by
the memory manager.

Overtaking
^^^^^^^^^^

The read position is the oldest sample of the span, at or after the epoch, whose
data has not yet returned. While it is below ``valid_from`` of the beam, the
cut-out is marked incomplete within two cycles. An epoch change while samples
are still to be returned also marks it incomplete.

``dma_rw_oldest`` reports this read position for the beam being copied, and
``dma_rw_oldest_valid`` is low for every other beam. Cut-outs that wait in the
queue are not reported, because finding the oldest of them would need a search
of the queue. Their spans are protected by the time rule of admission, and a
copy that starts too late is marked incomplete.

Events and idle
^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Output
     - Strobe
   * - ``cq_ctrl_candidate``, ``cq_ctrl_trigger``
     - one cycle after the record is taken by the output framing
   * - ``cq_ctrl_cand_drop_rate``, ``cq_ctrl_trig_drop_rate``
     - with the rate decision
   * - ``cq_ctrl_cand_drop_full``, ``cq_ctrl_trig_drop_full``
     - one cycle after the record found its queue full
   * - ``dma_ctrl_cutout_refused``
     - one cycle after the admission decision
   * - ``dma_ctrl_cutout_done``, ``dma_ctrl_cutout_incomplete``,
       ``dma_ctrl_cutout_timeout``
     - one cycle after the completion record is taken by the output framing

``cq_ctrl_idle`` is high when no record is in a rate limiter or on its way into
a queue. ``dma_ctrl_idle`` is high when no trigger is in admission, no read
request or read beat is open, no write group is being sent and no write
completion is awaited. Records that wait in the queues, and a cut-out that
waits for durable data, do not count as busy, because the output framing does
not start records under ``ctrl_all_halt`` and the clear empties the queues.

Halt and clear
^^^^^^^^^^^^^^

Under ``ctrl_all_halt`` the DMA requests no new chunk, starts no new write group
and starts no new cut-out. Reads already requested return into the buffer, and a
write group that has started is completed. ``ctrl_all_clear`` empties all
queues and pipelines, drops the cut-out being copied without a completion
record and clears every rate window and finish time. ``CUTOUT_FILL`` and the
slot pointer keep their values.

Memory
^^^^^^

.. table:: SRAM of the two units

   ======================  ===============  ======
   Memory                  Words by bits    Bits
   ======================  ===============  ======
   candidate queue         256 by 256       65,536
   cut-out request queue   256 by 128       32,768
   copy buffer             32 by 512        16,384
   trigger queue (flops)   16 by 192        3,072
   ======================  ===============  ======

A request queue entry holds the beam, the first sample, the length, the pass,
the slot, the epoch at admission and the stale flag. The peak time of the
completion record is computed again from these.

Checkers
^^^^^^^^

``mfrb_cq_chk`` checks that every candidate and trigger is either queued or
dropped and counted, never both, that nothing is lost between the stages, and
that a trigger leaves before any candidate that reached the queue after it.
``mfrb_cutout_chk`` checks that every admission finds a released slot, that
every write lies in the slot of the cut-out being copied and that software has
released that slot, that every read lies in the beam's part of the history ring
and covers whole samples, that read data is requested only with room in the
buffer, and, as a concurrent assertion, that a read position below
``valid_from`` is followed by the incomplete flag. It also checks that every
completion has status 0, 1 or 2 and raises exactly the event of its status,
and that a stale cut-out reads nothing and never completes with status 0.

Known limits
^^^^^^^^^^^^

A beam whose input stops holds the DMA for up to ``CUT_WAIT_CYCLES`` for each
of its cut-outs, and the cut-outs queued behind them wait as long.

Output framing
--------------

The output framing (``mfrb_out``) sends the records of four sources on
``m_axis``, one 64-bit word a handshake, word 0 first. It holds one record in
a shift register and takes the next only at a record boundary, so records are
never interleaved and a record that has started always completes. The grant
follows the priority of *Interface specification*, section Output stream.

.. table:: Sources of the output framing

   ==========================  =====================  ======  =====
   Record                      Source                 Words   Rank
   ==========================  =====================  ======  =====
   trigger                     trigger queue          3       1
   cut-out completion          cut-out DMA            3       2
   resync                      ingest resync queue    2       3
   candidate                   candidate queue        4       4
   ==========================  =====================  ======  =====

A source is granted in the cycle after the last word of the previous record is
taken, or at once when the framing is idle, and its ready is high for that one
cycle. The framing writes the kind into word 0 and clears the reserved fields
and the unused flag and pass bits, whatever the source presents.
``m_axis_tlast`` is high on the last word. Under ``ctrl_all_halt`` no new
record is granted, so a search reset never starts a record that the clear
would cut. ``ctrl_all_clear`` leaves a record that is being sent alone.
``out_ctrl_idle`` is high when no record is being sent.

Back end at the top level
-------------------------

``mfrb_top`` connects the back-end units in the order of the search. The trial
unit takes the reported rows of ``mfrb_fdmt`` and is memory-manager client 3,
and the cut-out DMA is client 4. Every unit takes the broadcasts of
``mfrb_ctrl`` directly (``ctrl_all_halt``, ``ctrl_all_clear``,
``ctrl_all_commit``, ``ctrl_all_bank_info`` and ``ctrl_all_mem_cfg``). Only the
trial unit holds configuration banks. It resolves the bank of every sample when
a block opens and hands the settings on with each detection, so the cluster
unit, the candidate queue and the DMA need no bank of their own.

.. table:: Back-end signals toward control

   =================================  ==============================================
   Control input                      Source
   =================================  ==============================================
   ``be_ctrl_event.candidate``        ``cq_ctrl_candidate``
   ``be_ctrl_event.trigger``          ``cq_ctrl_trigger``
   ``be_ctrl_event`` drop bits        the four drop strobes of ``mfrb_cq``
   ``be_ctrl_event.cluster_evict``    ``clu_ctrl_evict``
   ``be_ctrl_event.late_drop``        ``clu_ctrl_late_drop``
   ``be_ctrl_event`` cut-out bits     ``dma_ctrl_cutout_*`` of ``mfrb_cutout``
   ``be_ctrl_event.block_done``       ``fdmt_ctrl_block_done``
   ``be_ctrl_oldest_*``               ``fdmt_ctrl_oldest_*``
   ``be_ctrl_idle``                   the idle outputs of ``mfrb_fdmt``, the trial
                                      and cluster units, the candidate queue and
                                      the DMA, all high
   ``dma_ctrl_fill``                  ``CUTOUT_FILL`` of the DMA
   =================================  ==============================================

The oldest sample of the back end is that of the FDMT subsystem. A block stays
in it until its last row has been taken, and the trial unit chooses the banks
of a block when its first row is taken, so a bank is never retired while a
block still has to read it.

The ring writer counts overruns against one oldest position per beam and pass.
For pass 0 the top level merges the position of the FDMT reader with that of
the cut-out DMA. The DMA position is compared with the reader position in one
cycle and selected in the next, when it is the older one, which keeps the
48-bit compare out of the path into the ring writer. A DMA position therefore
reaches the ring writer one cycle late, and the reader positions are passed on
unchanged.

The row-order checker of the FDMT subsystem (``mfrb_row_order_chk``) is bound
to ``mfrb_top`` on the nets of the trial unit's row input, so it checks the
block order that the back end relies on in every top-level test.

Trial unit
----------

The trial unit (``mfrb_trial``) turns the reported rows of each block into
detections and block-end markers, following *Back-end rules*, sections
Per-trial normalization, Boxcar bank and Peak finding. A row of 32 samples is
issued into the datapath at most every fourth cycle and passes through it as
four beats of 8 samples, so the unit processes 8 samples a cycle. Nothing inside
the datapath stalls. Every resource that a row needs is reserved before the row
is issued: the plane data of its row group, a place in the write FIFO for its
plane beat and a place in the record FIFO for its detection and marker.

Ports
^^^^^

==========================  =========  =================================================
Port                        Direction  Meaning
==========================  =========  =================================================
``fdmt_trl_valid``          in         row valid
``fdmt_trl_row``            in         ``fdmt_row_t``, rows of a block in increasing ``u``
``trl_fdmt_ready``          out        row taken, low in reset and while the unit flushes
``trl_mm_rd_*``             out, in    memory-manager client 3, plane reads
``trl_mm_wr_*``             out, in    memory-manager client 3, plane writes
``mm_trl_wr_done``          in         completion of a block's marked write beat
``mm_trl_wr_done_err``      in         not used, the memory manager counts write errors
``trl_clu_valid``           out        detection or block-end marker valid
``trl_clu_det``             out        ``det_t``
``clu_trl_ready``           in         record taken
``trl_ctrl_idle``           out        see Halt, clear and idle
``trl_ctrl_block_done``     out        one-cycle strobe when a block-end marker is taken
``ctrl_all_commit``         in         trial and trigger thresholds and ``blk_cfg_t`` per bank
``ctrl_all_bank_info``      in         bank choice for every sample of a new block
``ctrl_all_mem_cfg``        in         only ``plane_base`` is used
==========================  =========  =================================================

Submodules
^^^^^^^^^^

========================  =========================================================
Module                    Job
========================  =========================================================
``mfrb_trial_ctx``        block contexts, bank choice per sample, stored bank
                          fields, blocks since the epoch
``mfrb_trial_gap``        pending gaps of each beam, distance from a block end
                          back to the last missing sample
``mfrb_trial_fetch``      plane prefetch, read buffer, slot counts, write
                          completions
``mfrb_trial_stats``      row modes, seed, reciprocal, update
``mfrb_trial_stats_ram``  row statistics SRAM in four parts with registered
                          requests and read data
``mfrb_trial_snr``        ``Z``, companded code and decoded value ``v``
``mfrb_trial_wr``         plane beats and write FIFO
``mfrb_trial_box``        boxcar bank, the sum stage and the eight lanes
``mfrb_trial_box_sum``    prefix sums, boxcar sums and the row's ``BOX_SCALE``
                          constants
``mfrb_trial_box_lane``   product with ``BOX_SCALE``, rounding and clamp of one
                          lane (eight instances)
``mfrb_trial_peak``       thresholds and the best pair of each row block
``mfrb_trial_pkg``        types, constants, code and decode functions
========================  =========================================================

Block contexts
^^^^^^^^^^^^^^

The first row of a block takes one of four contexts when it is taken, and its
block fields are registered in that cycle. In the next cycle the context stores
the block fields, its age, ``blk_cfg_t`` of the block's bank and the trial and
trigger thresholds of all four banks, and 32 instances of ``mfrb_bank_sel``
choose the bank of each sample time ``(start + j) << p``. The banks and the gap
distance are stored one cycle later, and only then is the context handed to
the plane prefetcher.
Later steps read only the context, so a commit or a retirement after the first
row cannot change a result. ``trl_fdmt_ready`` is low while the next row
would open a block and no context is free. A context is freed when its
block-end marker enters the record FIFO.

The context also holds the age of its block, ``n - E`` in blocks, saturated at
``2^AGE_W - 1``, which is at least ``SEED_WAIT_MAX``. The epoch index ``E`` of
every beam and pass (43 bits) is kept in a small RAM (``mfrb_ram_1r1w``,
``NUM_BEAMS * 4`` words), read when the first row of a block is taken and
written with ``n`` one cycle later when the block has ``first = 1``. A flag
for each beam and pass, cleared by a reset or a clear, tells whether an index
was written, and a beam and pass without one reads as block 0. The next block
of a beam and pass arrives at least 64 rows later, so a read never meets a
write of its own address. Only the low ``AGE_W`` bits of ``n - E`` are
subtracted. The upper bits are compared for equality, or for a difference of
one when the low bits borrow, so no 43-bit carry chain is needed. The
prefetcher sees a context from the cycle after it is complete, and no row of
the block is issued earlier.

Rows wait in a row FIFO of 64 entries (``mfrb_fifo_ram``) with the tag of their
context. The FIFO lets the first row of the next block arrive, and its plane
reads start, while the rows of the current block are still being processed.

Gap tracking
^^^^^^^^^^^^

The ring writer reports every full-rate gap as it is accepted, with its beam,
its first missing sample and the sample after it (``rw_trl_gap_valid``,
``rw_trl_gap_beam``, ``rw_trl_gap_seq``, ``rw_trl_gap_next``). A missing sample
from a lag fill or an upstream flag reaches the ring writer as a gap as well.
``mfrb_trial_gap`` keeps the pending gaps of each beam in order, each as its
full 48-bit first missing sample and a 16-bit length, and records the full
last missing sample of the newest gap that a block has taken. A block takes
every pending gap of its beam that starts at or before its end ``E``. Its
distance is ``E`` minus the last missing sample of the newest gap taken, or
``E`` minus the recorded sample when it takes none. The distance is 0 when that
gap reaches past ``E`` and saturates at ``2^GAP_DIST_W - 1``, and it reads as
saturated before the first gap of the beam. The blocks of a beam arrive in key
order, so a gap taken is never needed again. At issue the distance is compared
with ``GAP_SPAN[g]``, the span ``(32 + Dg) << p`` of the row's group in
full-rate samples, and a smaller distance makes the row block gapped.
``GAP_SPAN`` is a table of ``mfrb_box_tab_pkg``. Every comparison uses the
full sample numbers, so it holds however long a beam goes without a block.

A new gap that starts less than ``GAP_SPAN_MIN`` samples after the end of the
newest pending gap of its beam extends that gap instead of taking an entry.
``GAP_SPAN_MIN`` is the smallest ``GAP_SPAN`` (63 in both configurations).
Every block end between the two gaps then lies less than ``GAP_SPAN_MIN``
samples after a missing sample, so its row blocks are gapped in every group
either way, and the join changes no result. A lag fill, one missing sample a
period, thus takes a single entry. The newest gap is not extended while a block
of its beam is being looked up, because the lookup may already have read it,
nor beyond the 65,535 samples that its length field holds.

The ring writer never waits for a reader (*Interface specification*, section
Concurrent requests), so nothing bounds the pending gaps except the lag of the
back end. Without an overrun, the pass-0 reader stays within ``HIST_DEPTH``
(16,384) samples of the ring writer, and at most one block of each pass lies
between the reader and the trial unit, so while a pass of the beam runs the
ring writer is less than 2^15 samples ahead of the last block that the trial
unit has looked up. Gaps kept apart start at least ``GAP_SPAN_MIN + 1`` (64)
samples apart, so up to 2^15 / 64 = 512 pending gaps a beam can still be
needed. Without the join, upstream flags on every other spectrum would leave
8,192 of them.

While every pass of a beam is off, gaps still arrive and no block takes them.
A gap that finds its beam's queue full (``GAP_DEPTH``, 512 entries) drops the
oldest entry. The entry after it starts at least 511 x 64 = 32,704 samples
before the new gap, about twice the lag that the back end can have while a
pass runs, so every later block of the beam ends after it and takes it, and
the dropped entry can no longer decide a distance. The rule needs no
knowledge of the pass enables. Dropping a beam's gaps while none of its passes
is enabled would need the bank of every block that a gap touches, because a
block that starts before a commit that turns its pass off still covers samples
after it, and a committed bank can turn a pass on again at a later sample.

A restart clears the gap tracking of its beam, because the missing samples of
the old run say nothing about the samples of the new one. The unit sees a
restart in two ways:

* A gap that starts before the end of the newest gap of its beam can only come
  from a new run at an earlier sample. Every pending entry is dropped, the
  recorded sample is forgotten and the new gap becomes the only entry. Blocks of
  the old epoch that are still in flight are then looked up without taking an
  entry or recording a sample, until the first block of the new run arrives,
  so the new run's gaps stay queued for it.
* A first block (``first = 1``) whose key is not above the key of the beam's
  previous lookup starts a run behind the old one, as in the cluster unit
  (*Back-end rules*, section Epochs and re-enabled passes). Unless a gap has
  already shown the restart, its lookup drops every pending entry and forgets
  the recorded sample and the newest gap end.

A restart at a later sample needs neither, because the old gaps then lie
before the new epoch, and only the row blocks that wait for their seed reach
back that far.

The queues sit in one RAM (``mfrb_ram_1r1w``) of ``GAP_DEPTH`` entries of 64
bits for every beam, 16,384 words in the full configuration and 2,048 in the
small one. A 64-bit entry fills a word of the 64-bit register-file macros. Each
beam keeps a head pointer, a count, the newest gap (its first sample and its
end), the recorded sample and the key of its previous lookup in flops, so a gap
is queued for the RAM in the cycle that it is decided, or rewrites the newest
entry when it extends it. A lookup reads its beam's fields through registered
one-hot copies of the beam number, one copy for each group of fields, so that
no single register drives the select of every field. Flops for all 512 entries of 32 beams would take a
million bits with a comparator on each. A bit map of missing samples over the
lag window would need a search back over up to ``GAP_SPAN_MAX`` samples for
every block. Back-pressure on the gap reports is not allowed, and stalling the
trial unit's own row input does not shorten the lag. The RAM keeps exactly the
state that the rule needs and is read only from the head onwards.

The gap unit registers the lookup request of the context unit and each gap
report (valid, beam, first missing sample and the sample after it) where they
enter, so both reach the lookup and the queues one cycle after the ports and
keep their order. A report is decided from its registers in the next cycle:
restart, extension or drop, the new count and head of its beam and the RAM
write. As the report is registered, the end and the first sample of its beam's
newest gap are copied beside it, and the end is taken from the report decided
in that cycle when that report is for the same beam. Whether that report took a
new entry, and so became the newest first sample, is only known at the end of
the cycle, so the choice between the two first samples is made in the deciding
cycle. Registered one-hot copies of the beam select its count, head and
newest-gap flag. Every rule of this section counts from the registered request
and report. The drop and restart flags for the checker (``ctx_chk_gap_drop``,
``ctx_chk_gap_restart``) leave from flops one cycle after the decision, and the
checker follows the ports through the same stages.

The RAM takes the pipelined wrapper, which registers each request beside every
group of eight macros and the read data beside each group before its select,
and returns a read 4 cycles after it is issued. One wrapper takes at most eight
groups, so the RAM is cut by its top address bits into parts of at most 8,192
words: two parts of 16 beams each in the full configuration, one part in the
small one. A write is registered once in the unit before it fans out to the
parts, so it reaches the macros one cycle later than a read issued in the same
cycle. No read returns a stale word because of this. A walk reads only entries
that were pushed at least two cycles before its first read, and the slot that a
drop overwrites holds an entry that the walk has already read.

A lookup runs one block at a time. The trial unit opens no new context while a
lookup runs, and a context is handed to the plane prefetcher only when its
lookup has ended.

==========  ======================================================================
Step        Action
==========  ======================================================================
select      the count, the newest end less one and the recorded sample of the
            beam are registered, together with whether the newest gap ends at
            or before ``E``, and the key is compared with the previous lookup
decide      a lookup that found a restart drops every pending entry. A lookup
            of an old-epoch block after a restart takes nothing. With no
            pending gap, the recorded sample is used. When the newest gap ends
            at or before ``E``, every pending gap is taken at once and the
            newest end becomes the recorded sample. Otherwise the oldest entry
            is read and the walk starts.
walk        the entries are read one a cycle from the oldest, up to the count
            registered in the select step. When an entry's data returns, its
            first sample is compared with ``E`` and the result is registered.
            One cycle later an entry that starts at or before ``E`` is taken.
            The first entry that starts after ``E``, or the last entry read,
            ends the walk, and the reads still in flight are ignored.
finish      the last missing sample of the newest gap taken is recorded. It is
            formed when the gap is found, as the newest end less one or, for
            an entry taken in the walk, as its first sample plus its length
            less one
done        the distance is formed and stored in the context
==========  ======================================================================

A lookup that reads no entry ends 5 cycles after the first row of its block is
taken. A walk adds 5 cycles for the first entry that it reads and one cycle for
each further entry, the entry that ends it included. The lookup holds back only
the first row of the next block, and the rows of its own block keep entering
the row FIFO while it runs. A block whose previous block of the beam ended at
most 128 samples earlier usually takes one entry or none, because gaps kept
apart start at least 64 samples apart. A block after a pass was off, or after a
restart of the beam, usually finds every pending gap before its end and takes
them all in the decide step. A gap pushed during a lookup starts after ``E``,
because the block's samples are durable, so it never ends a walk early. A gap
that restarts the beam being looked up ends that lookup's changes to the beam.
A drop from a full queue during a walk removes the head entry, which the walk
has always read by then. A taken entry is therefore popped only if it is still
at the head, and an entry that a drop has removed is taken without a second
pop.

The checker asserts that every later block of a beam, until a restart, ends at
or after the first sample of the entry that followed a dropped one
(``a_gap_drop_safe``).

Plane prefetch
^^^^^^^^^^^^^^

The prefetcher takes the contexts in order. For each block it decides from a
per-beam, per-pass count of blocks since the last ``first = 1`` block which of
the slots ``(n - 1) mod 4`` and ``(n - 2) mod 4`` are used. It then walks the
row groups of the pass. Each group takes one of four read-buffer entries and
issues a 16-beat read for every used slot, slot ``n - 1`` first. An entry is
reserved before its reads are issued, so read data always has room. The address
of the next read is registered when the entry is reserved or the previous read
is taken, so ``trl_mm_rd_req`` comes straight from a flop. Returning beats are
written into two buffer RAMs, one per slot, in request order. A group whose
slots are both unused takes an entry with no reads, which is ready at once.

A block that reads anything waits until no earlier block of its beam and pass
still owes its write completion. A per-beam, per-pass counter is raised when a
block starts and lowered when the completion of its marked beat returns.
Completions are matched to blocks through a four-entry FIFO in write order.

With four entries the prefetcher runs up to four row groups, or 512 cycles,
ahead of the datapath, which hides the read latency of 80 to 160 cycles within
a block. Across blocks of different beams or passes the row FIFO provides the
look-ahead. Two blocks of one beam and pass in a row cannot overlap, because the
second waits for the write completion of the first.

Datapath
^^^^^^^^

All cycle numbers count from the issue of a row.

=====  ==================================================================
Cycle  Step
=====  ==================================================================
0      statistics read registered, seed wait and gap tests, samples kept
       in a ring of four
1      statistics request, a read or a held write-back, registered
2      request registered for its part
1-3    sums of ``y`` and ``|y|`` for the seed, in pairs, quads and totals
3-6    pipelined wrapper, or a direct read and three delay registers
4      seed mean and scale
7      part picked, stored word or seed chosen, row mode and key
8      leading one and mantissa of ``S``
9-11   reciprocal, ``Rc * SNR_GAIN``
12-15  beats leave the statistics stage, one a cycle
13-19  ``16y - M``, the 41-bit product in two halves, the halves and the
       rounding bit added, shift and clamp, magnitude, code, decoded value
13-24  deviations, clipped sums and counts of each beat, then the update
       steps, the mean limit and the quantile product, the rounded scale
       step, new ``S``, clamp, and the word with the next group state
19     read-buffer read of the earlier 64 codes for the row
20-23  codes go to the plane writer, values to the boxcar bank
21-28  suffix sums of the earlier samples, prefix sums of the beat,
       boxcar sums, product with ``BOX_SCALE`` in two halves, ``T``
29-35  threshold test, reduction of the 96 pairs of each beat, best of
       the row block
36     detection into the record FIFO, the block-end marker one cycle
       later
=====  ==================================================================

The row mode is chosen in cycle 7 from the group state in the row's word, read
as ``EMPTY`` for a block with ``first = 1``, from the block age against
``SEED_WAIT`` of the group and from the gap test, both made at issue. It is one
of wait, seed, warm and valid, and it travels with the row together with the
count of warm blocks already done, the hold count and the gapped bit. An
``EMPTY`` group that waits or is gapped takes the wait mode. Seed rows take the
seed mean and scale. Wait rows take ``M = 0`` and the seed scale, and send zeros
in place of their samples, which gives ``Z = 0`` without a separate path through
the S/N steps. Every row but a valid one carries a quiet bit to peak finding.
The seed mean ``(16 * sum + 16) >>> 5`` is formed as ``(sum + 1) >>> 1`` on the
21-bit sum of the row words.

The statistics update runs beside the S/N steps. Each beat forms its deviations,
clips them, takes their magnitudes and marks the samples beyond one scale and
beyond the clip limit in the next cycle. It then sums ``Dc`` and ``|Dc|`` in two
steps, counts the marks and adds all four to the row totals. The lower clip
bound and the lower limits below are tested as a sum with the bound and its
sign, so no negation sits ahead of a comparator. After the fourth beat the
rounded mean step and the warm scale step are formed with a shift of 5 to 8 in
the warm blocks and 9 once valid, together with the factor ``2c - 27`` and the
test of the clipped sum against ``16 * S``. The next cycle clamps the mean step
of a valid row and multiplies ``S`` by the factor (16 by 8 bits). The one
after rounds the quantile step, chooses the scale step and the next hold count
and adds the mean step, the next adds the scale step, and the last clamps both
or, for a gapped row, puts back the stored ``M``, ``S`` and hold count. The
steps are 20 bits wide because a warm step can reach four scales.

Every row writes its word back, a wait row too, with the group state that
follows from its row mode as below. All rows of a group have the same mode, so
their words carry the same state.

============  ==========  ==========
State         Row mode    Next state
============  ==========  ==========
``EMPTY``     wait        ``EMPTY``
``EMPTY``     seed        ``WARM0``
``WARM0``     warm        ``WARM1``
``WARM1``     warm        ``WARM2``
``WARM2``     warm        ``WARM3``
``WARM3``     warm        ``VALID``
``VALID``     valid       ``VALID``
============  ==========  ==========

A gapped warm or valid row writes its group state back unchanged.

The words of a wait or seed row are written with ``M`` and ``S`` that no
later row reads, because the next block finds the group ``EMPTY`` or takes
the seed from its own samples.

A clear or a reset leaves the SRAM as it was. A flag for every beam and pass,
cleared by both, is set when the last row of a block of that beam and pass is
issued. Until then every row of the beam and pass reads as ``EMPTY``, as it
does for a block with ``first = 1``. This is equivalent to clearing every
group state, because each block writes every row of its pass before a later
block of the same beam and pass reads it.

The boxcar bank holds the prefix sums of the 96 samples as one array. Entries
for the earlier samples are negated suffix sums, formed in three stages while
the beat prefix sums are being formed, and entries for the current samples are
written beat by beat. Each of the 96 boxcar sums of a beat is one subtraction,
and every width reaches its lower prefix through a four-way multiplexer on the
beat index. All sums are 18 bits. The 12 constants of a row are read from
``BOX_SCALE`` for its scale group ``u / BOX_ROWS`` when its first beat reaches
the product stage.

The best pair is found by comparing keys of ``{qualifies, T, ~s, ~w}``, so the
largest key is the largest qualifying ``T`` with ties going to the smaller
``s`` and then the smaller ``w``. A quiet row reports no detection, whatever
its key. The detection carries ``trig_thresh`` of the bank of its own sample.

Memory and SRAM
^^^^^^^^^^^^^^^

.. table:: Memories of the trial unit, full configuration

   ==================  ===================  ====================  =========
   Memory              Primitive            Organization          Bits
   ==================  ===================  ====================  =========
   row statistics      ``mfrb_ram_sp``      4 x 32,768 x 39 bits  5,111,808
   epoch indices       ``mfrb_ram_1r1w``    128 x 43 bits         5,504
   row FIFO            ``mfrb_fifo_ram``    64 x 527 bits         33,728
   plane read buffer   ``mfrb_ram_1r1w``    2 x 64 x 512 bits     65,536
   pending gaps        ``mfrb_ram_1r1w``    2 x 8,192 x 64 bits   1,048,576
   ==================  ===================  ====================  =========

A row statistics word holds the group state (3 bits), the hold count (4 bits),
``M`` and ``S``, which fills the 39 bits of a ``fakeram7_2048x39`` word. The
array is cut into four parts by the top address bits, eight beams a part in
the full configuration, and each part tiles onto 16 macros, 64 in all. The
request, a read or a held write-back, is registered once in cycle 1 and copied
into a register of each part in cycle 2. A part of the full configuration
takes the pipelined wrapper, which registers the request again beside each
group of eight macros and their read data before its select, for a read
latency of 4. The parts of the small and full4 configurations are too small
for the pipelined wrapper and are read directly, with three registers on the
read data for the same latency. The part of the row is picked into a register
in cycle 6, so the word is ready in cycle 7. The request thus passes a
register tree of one request register, four part registers and two group
registers a part before it reaches the macros. No register drives more than
eight macros and no select is wider than eight ways. Inside the wrapper the
row select and its enable are copied for each 32-bit slice of the word.

The array is single-ported. A row reads its word in cycle 1 and hands its
write-back to the RAM in cycle 24, and rows are issued at least four cycles
apart, so at most one access of each kind falls in any cycle. The write-back
is registered and waits one cycle when a read falls in the same cycle. Reads
and writes keep their order through the part registers and the wrapper.

The flags of current words and of written epoch indices (one each for every
beam and pass), the gap queue pointers, newest gaps, recorded samples and
previous keys, the four contexts, the
sample ring of four rows, the record FIFO of 8 entries and the write FIFO of 4
beats are flops. The sample ring is read until cycle 15 and a slot is written
again no earlier than the end of cycle 16.

``BOX_SCALE``, ``SEED_WAIT`` and ``GAP_SPAN`` are constant tables in
``mfrb_box_tab_pkg``, written by ``rtl/gen/mfrb_box_gen.py``, which takes the
split ratios from the FDMT table generator::

    python3 rtl/gen/mfrb_box_gen.py --config full --out rtl/cfg/full/mfrb_box_tab_pkg.sv

Rate
^^^^

A row needs 4 cycles, so a pass-0 block of the full configuration takes 8,192
cycles and a 32-period frame of 32 beams about 360,000 cycles. Pipeline fill at
a block boundary and the wait for a write completion between two blocks of one
beam and pass add to that. In the small configuration, whose blocks have only 64
or 128 rows, a mixed stream of 50 blocks ran at 4.8 cycles a row.

Halt, clear and idle
^^^^^^^^^^^^^^^^^^^^

Under ``ctrl_all_halt`` the prefetcher starts no block, reserves no entry and
offers no new read. A read already offered stays until it is taken. A row that
starts a row group is not issued, but the rows of a group already started are,
so its write burst finishes. ``trl_ctrl_idle`` is then high as soon as no beat
is in the datapath or the write FIFO, no read is owed and no completion is
outstanding, even if rows wait in the row FIFO. A completion is outstanding
from the handover of a block's marked beat until it returns. A block whose
marked beat has not been sent owes none, because its remaining rows can wait
behind the halted FDMT engines. Outside a halt ``trl_ctrl_idle`` means that
nothing is held anywhere in the unit.

``ctrl_all_clear`` resets the contexts, pointers, counters, the flags of current
statistics words (so every group state reads as ``EMPTY``) and of written epoch
indices, the gap queues and slot counts, and empties the FIFO of blocks waiting
for their completion, which a halt can leave holding blocks that were never
finished. Because the row FIFO and the record FIFO have no clear input, the unit
then drops their contents, holding ``trl_fdmt_ready`` and ``trl_clu_valid`` low
until both are empty.

Assumptions and choices
^^^^^^^^^^^^^^^^^^^^^^^

The unit relies on the order that *Back-end rules* and the FDMT subsystem give.
Every block sends all rows of its pass, in increasing ``u``, and the blocks of
one beam and pass arrive in consecutive order unless a block has ``first = 1``.
The slot counts therefore count blocks and do not compare block numbers. Block
starts are multiples of 32, so the sample times of a record are formed by
shifts without an adder. The checker assumes the row order and the aligned
start.

``trl_ctrl_block_done`` is raised when the cluster unit takes the block-end
marker. A row's word, group state included, is written into its macro 26 to 28
cycles after the row is issued. The same row of the next block of the beam and
pass comes at least 64 rows, or 256 cycles, later, so it always reads the new
word. A read beat with an error is stored as it is, because the memory manager
reports the error.

Checker
^^^^^^^

``rtl/chk/mfrb_trial_chk.sv`` is bound to ``mfrb_trial``. It checks that:

* the record, read and write streams hold their payload until taken, and the
  outputs are quiet in reset,
* the records of each block follow the blocks in arrival order, with
  detections in increasing ``u`` (so at most one a row block) and exactly one
  block-end marker carrying the block key and ``first``,
* a block with ``first = 0`` comes after a ``first = 1`` block of its beam and
  pass since the last reset or clear and starts no earlier than that block, so
  the detection test below never takes a negative block difference for a
  large one,
* a detection of group ``g`` comes from a block at least ``SEED_WAIT[g] + 5``
  blocks after the last ``first = 1`` block of its beam and pass,
* every read is a 16-beat burst aligned on a row group, inside the plane, of a
  slot whose writes have completed since the last ``first = 1`` block of the
  beam and pass and that no later block has started to overwrite,
* every write beat lies inside the plane with all strobes set, and only the
  last beat of each block is marked,
* read beats owed never exceed the 128 beats of the read buffer, and read data
  arrives only when owed,
* an idle unit outside a halt offers nothing, and a halted unit reports idle
  only when it offers no write and owes no completion or read data,
* every gap report covers 1 to 65,535 samples, a queue restarts only for a gap
  before the newest gap of its beam, and after a full queue drops an entry
  every later block of the beam ends at or after the entry that followed it,
  until the beam restarts at an earlier sample.

Pulse injector
--------------

The pulse injector (``mfrb_inj``) sits between normalization and the
decimators and applies *Back-end rules*, section Pulse injector. It takes and
gives one beat of four channels a cycle, so it runs at the front-end rate.
The beat from the port goes into an entry register with a skid entry behind
it. From there a pipeline of eight stages works out the total ``t_c`` of
every channel and never stalls. Its output goes into one of two spectrum
buffers in ``mfrb_inj_zdm``, which removes the channel mean once the spectrum
is complete and then sends the spectrum on. The front end is held off only
while the injector's own output waits for the decimators, and for one cycle
after such a wait while the skid entry empties.

Ports
^^^^^

==========================  =========  =================================================
Port                        Direction  Meaning
==========================  =========  =================================================
``nrm_inj_valid``           in         beat valid
``nrm_inj_beat``            in         ``nrm_beat_t``, a descriptor and its data beats
``inj_nrm_ready``           out        beat taken, from a flop, low in reset and while
                                       the skid entry holds a beat
``inj_dec_valid``           out        beat valid
``inj_dec_beat``            out        ``nrm_beat_t``, the same framing as the input
``dec_inj_ready``           in         beat taken
``inj_ctrl_idle``           out        no beat in the entry register, the pipeline, the
                                       buffers, the item queue or the output FIFO
``ctrl_all_commit``         in         the four programs and the zero-DM enable of a
                                       committed set
``ctrl_all_bank_info``      in         bank choice for every spectrum, copied into a
                                       register before use
``ctrl_all_clear``          in         clears the entry and skid registers, the
                                       pipeline, the buffers, the item queue and the
                                       beat count
==========================  =========  =================================================

Banks and sweeps
^^^^^^^^^^^^^^^^

Each bank holds the four programs of its set in flops, together with the
zero-DM enable of the set (``SH_RFI_CLIP`` bit 18). A program is stored as
live only if it is enabled, its width is not 0 and its trial is below ``R``.
The full-rate sweep ``F(u)`` is formed once, when the set is committed, and
stored with the program. The beam is kept at its full five register bits, so a
program for a beam that the build does not have matches no spectrum.

The bank of a spectrum is chosen from the sequence number of its descriptor by
``mfrb_bank_sel``, so a commit lands at the sample boundary of its effective
sequence number. The programs and the zero-DM enable come from the same bank.
The chosen bank cannot be retired while the spectrum is in the injector,
because the spectrum is not yet durable in the pass-0 ring, and retirement
waits for the durable position of every live beam.

The selection takes most of a cycle for its 48-bit comparisons and the pick
among the banks, so both of its inputs come from flops. The descriptor comes
from the entry register, and the bank table from a copy of
``ctrl_all_bank_info`` that is one cycle behind. The copy changes in the same
cycle as the programs of a commit, so it never shows a bank as valid before
its programs are stored. A descriptor is therefore chosen against the table as
it stood in some cycle between the one in which the port took it and the one
in which it leaves the entry register. A commit in between cannot change the
choice, because its effective sample lies beyond every spectrum already in
the front end. A retirement in between can change it only for a sample older
than every remaining set, whose choice already depends on processing progress
(*Interface specification*, section Configuration sets).

Pipeline
^^^^^^^^

A descriptor computes the window of every program for its spectrum. The data
beats behind it compute the offsets of the channel edges and add the
amplitudes. A channel needs the offsets of both its edges, ``off(c)`` and
``off(c + 1)``. A beat of four channels has five edges, and the fifth is the
lower edge of the first channel of the next beat. The unit computes all five
in the same cycle instead of waiting for the next beat, so every program has
five products a beat. Above the top channel the fifth edge is the upper edge
of the band, and its fraction is ``2^20``.

The window registers of a stage are written only when a descriptor leaves the
stage before, so the data beats of a spectrum read the window of their own
descriptor even while the next descriptor follows close behind.

The table gives what the registers of each stage hold.

=====  ==================================================================
Stage  Contents
=====  ==================================================================
0      beat as taken from the port in the entry register, and a second
       beat in the skid entry while stage 1 cannot take the first
1      beat, chosen bank, number of the data beat in its spectrum
2      programs of the chosen bank
3      low 24 bits of ``s - T`` with the borrow, beam match
4      high 24 bits of ``s - T``, window bounds ``-(s - T)`` and
       ``Wi - (s - T)``
5      window, with a program dropped unless ``s - T`` lies in
       ``[-2^13, 2^13)`` (full configuration), and the fractions ``K`` of
       the five edges
6      ``F(u) * K`` of every edge as two products, one with the low 10 bits
       of ``K`` and one with the upper 11 bits
7      edge offsets ``off(c)``, the halves summed with the rounding half
8      sum ``t_c`` of the amplitudes of the programs that meet the channel,
       with ``-(s - T) <= off(c + 1)`` and ``off(c) < Wi - (s - T)``,
       added to the sample as a 12-bit value on the way into the spectrum
       buffer
=====  ==================================================================

The window test is the rule of *Back-end rules* rearranged, so it needs no
adder per channel. The bounds are exact whenever the program can touch the
spectrum, because ``off(c)`` never exceeds ``F(u)``. The multiplier inputs are
``F(u)`` (13 bits in the full configuration) and one part of ``K`` (10 or 11
bits), and every other step is an adder or a comparator of at most 15 bits,
apart from the 24-bit halves of the time difference.

Spectrum buffers and mean removal
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The share ``d_c`` of the first channel depends on the sum ``P`` of the whole
spectrum, so ``mfrb_inj_zdm`` holds one spectrum while the next one fills,
as the RFI unit does for its own zero-DM subtraction. Both buffers sit in one
``mfrb_ram_1r1w`` of ``2 * FE_BEATS`` words of four 12-bit values
``q + t_c`` (512 x 48 bits in the full configuration). The values lie between
-128 and 1,147, and ``q + t_c - d_c`` never leaves the 12-bit range. Spectra
take the buffers in turn.

While the beats of a spectrum are written, two adder levels and an
accumulator form ``P``, which is kept per buffer. The sum of the buffer is
complete two cycles after its last write, and the buffer is then held for
reading. A descriptor enters an item queue of 16 entries once its bank is
known, with its buffer and the zero-DM enable of the bank. Gap and resync
descriptors use the same queue, so every item leaves in arrival order.

The read side takes one item a cycle from the queue while the output FIFO
(4 entries) has room. A gap or resync descriptor leaves at once. A spectrum
waits until its buffer is held, then leaves as its descriptor and
``FE_BEATS`` buffer reads. With zero-DM disabled in the item's bank, ``P`` is
taken as 0. The shares need no product. With ``P = Q * C + r``, channel ``c``
gets ``Q`` plus one where ``r * (c + 1)`` reaches the next multiple of ``C``.
The unit keeps the phase ``(r * c) mod C`` of the first channel of each beat
and adds ``r``, ``2r``, ``3r`` and ``4r`` to it, each an adder of
``log2(C) + 3`` bits. The share is registered beside the read, subtracted from
the read value and clamped to -128 and 127 on the way into the output FIFO.

A beat is taken only where it will find room, so the pipeline never stops:

* a spectrum descriptor waits until the buffer it will fill is no longer
  being filled, and every descriptor waits for a place in the item queue,
* data beat ``k`` of a spectrum waits until the spectrum before it in the
  same buffer has read word ``k``, or has left.

A beat moves into stage 1 when it leaves the entry register, normally in the
cycle after the port took it. At the full rate the read side trails stage 1 by
one spectrum and 13 cycles, so neither rule holds a beat unless the decimators
hold the output. Every beat therefore leaves ``FE_BEATS + 14`` cycles after
the port took it (270 cycles in the full configuration), one of them in the
entry register. A run of gap descriptors longer than the free part of the
queue can still hold the front end for a few cycles, because those
descriptors wait behind the spectrum ahead of them.

Checker
^^^^^^^

``rtl/chk/mfrb_inj_chk.sv`` is bound to ``mfrb_inj``. It checks that:

* both streams hold their payload until taken, and the output is quiet in
  reset,
* ``inj_nrm_ready`` is low in reset, and low while a beat is offered only in
  the cycle after the entry register held its beat,
* the entry register holds its beat only while ``inj_dec_valid`` is high,
  the skid entry is full only while ``inj_nrm_ready`` is low, and a held beat
  stays unchanged,
* every beat leaves once and in order, with its descriptor, framing and
  descriptor samples unchanged,
* every data sample equals ``clamp(q + t_c - d_c, -128, 127)``, with
  ``t_c`` taken from stage 8 and ``d_c`` computed from ``P`` with the
  products of the rule,
* a spectrum leaves only after its sum is known, and every sample passes
  unchanged until a set with an enabled program has been committed,
* the edge offsets of a beat never fall and carry over to the next beat,
* the output FIFO always has room for the beat leaving the buffer, and the
  unit is idle when ``ctrl_all_clear`` is asserted.
