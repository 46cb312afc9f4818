FDMT engines
============

On-chip FDMT engine
-------------------

The on-chip engine (``mfrb_fdmt_on``) takes one block of one beam and pass from
the input block reader, forms iteration 0 and runs iterations 1 to
``ONCHIP_LAST`` of that pass with exact integer words. It then hands the rows of
its last iteration to the off-chip engine in table order. Blocks of any beam and
pass follow each other, and a block needs nothing from the previous one except
the history of its own beam and pass.

Ports
^^^^^

=========================  =========  =====================================================
Port                       Direction  Meaning
=========================  =========  =====================================================
``rd_on_valid``            in         input beat valid
``rd_on_beat``             in         ``fdmt_in_beat_t``, 64 channels of one sample
``on_rd_ready``            out        input beat taken, low in reset
``on_off_valid``           out        output row valid
``on_off_row``             out        ``fdmt_row_t``, one row of the last on-chip iteration
``off_on_ready``           in         output row taken
``ctrl_all_halt``          in         no effect, see below
``ctrl_all_clear``         in         empties the engine and invalidates all history
``on_ctrl_block_busy``     out        a block is in iteration 0 to ``ONCHIP_LAST``
``on_ctrl_iteration``      out        iteration of that block
``on_ctrl_idle``           out        no block held, nothing in flight
=========================  =========  =====================================================

A block is ``INPUT_OVERLAP + 32`` samples of ``SPEC_BEATS`` beats each, oldest
sample first, with ``last`` on the final beat. The engine counts beats itself
and closes the block on ``last``. The ``sample`` field and the block descriptor
of later beats are checked by the bound checker, not used. An output row
carries the block descriptor, the row index among the iteration's rows and
``last`` on the final row. Its samples are the exact sums, sign-extended from
the datapath width to 16 bits.

``ctrl_all_halt`` is not used. The engine starts no memory work, and a block
that it has taken must finish before the unit can report idle.

Datapath
^^^^^^^^

Input beats are written to a transpose buffer of two halves, one bank per
sample (35 banks of ``2 * SPEC_BEATS`` words of 512 bits). One read returns all
35 samples of 64 channels. While one half feeds the current block, the next
block fills the other half, so the reader is stalled only when two blocks are
waiting. Every bank sits on the pipelined RAM wrapper, which returns a read
``BUF_READ_LATENCY`` (4) cycles after it is issued. In the full configuration a
bank is one row of twelve ``fakeregfile_32x46`` macros (420 for the 35 banks),
with its read address and read data registered beside the row.

Only one bank takes a beat, so the buffer registers the write beat once per
group of five banks instead of once in every bank. Each bank keeps its own
write enable and address register, and its wrapper takes these registers as
its write input (``REGISTER_WRITE`` clear), so a write reaches the macros at
the same cycle as before. Five banks give seven equal groups of the 35, and a
data register then drives one macro pin in each of five banks, about as many
as a macro group register of the wrapper drives. You should place the five
banks of a group next to each other. The table counts the write flops of the
buffer in the full configuration with the ASAP7 macros, from its parameters.
Before the change every wrapper registered a whole padded macro row of 552
bits.

========================  ====================  ==================
Write flops               Register in the bank  Register per group
========================  ====================  ==================
data                      35 x 552 = 19,320     7 x 512 = 3,584
enable and address        35 x 7 = 245          35 x 6 = 210
========================  ====================  ==================

Iteration 0 takes one channel pair per cycle. It picks the two channels from
the read in the stage where the read returns, builds the running sums of each
channel as a chain, one add per stage, and writes up to two rows of each
channel per cycle. A pair whose channels have three or four rows takes two
cycles.

Iterations 1 and later run on 64 lanes. Lanes 0 to 31 form one output row and
lanes 32 to 63 the next row in table order, which may belong to the next
sub-band. The operands come from two row streams of the previous iteration.
The low stream holds the rows of the even sub-bands and the high stream those of
the odd sub-bands, both in table order. Every row of the previous iteration is
read exactly once, and each stream advances by zero, one or two rows per cycle.
The last row of each stream is kept in a register, so an output row whose
``d_lo`` or ``d_hi`` did not step reuses it.

The delay split is stepped per sub-band with the accumulator of the FDMT
formulation. Two accumulators hold ``A`` for the next two rows and both add
``2P`` per cycle, so ``d_lo = A >> 20`` needs no multiply. A step of ``d_lo``
advances the low stream, no step advances the high stream, and the first row of
a sub-band advances both.

The high operand at time ``t`` is the high row at ``t - d_lo``. The lane stage
shifts the high row up by ``d_lo`` and the history samples down by
``Lmax - d_lo``, takes the history sample for ``t < d_lo`` and the row sample
otherwise, and adds the low row. The two shifts are 32-sample barrel shifts
with their own pipeline stage. Words are kept at ``BUF_W`` bits, the widest
on-chip iteration (14 in both configurations), and the sums are exact.

The history needs more stages than the lanes to return its words, so it
passes every pair on to the lanes ``HIST_LEAD`` (6) cycles late. Stages 1 to 5
below belong to the sequencer, the history and the buffer read, and a lane
stage ``n`` of the table runs in history stage ``n + 6``. The lanes take the
stream positions of each pair from the sequencer as well, before the history
delays it, and issue the buffer reads from them. The reads therefore return in
lane stage 4, and the buffer latency adds no cycle to an iteration.

==========  ==================================================================
Stage       Work
==========  ==================================================================
issue       sub-band records, accumulators, stream selects, write positions,
            history entries of the next two high rows
1           pair registered, history table lookup
2           history word address
3           history column requests
5           buffer read addresses registered
lane 0      buffer read requests registered beside each macro row
lane 1      buffer macro read
lane 2      buffer read data registered beside each macro row
lane 3      buffer macro row selected
lane 4      buffer halves and banks put in order
lane 6      operand select, stream registers updated, new tails taken
lane 7      ``d_lo`` and history shifts, tails packed
lane 8      lane adds, tails shifted within eight words
lane 9      buffer writes, new words merged into history lines
==========  ==================================================================

Block buffers
^^^^^^^^^^^^^

The block buffer has two halves. One iteration reads one half and writes the
other. Each half has four RAMs, one per sub-band parity and row parity, so the
two streams each read two consecutive rows and the lanes write two rows in every
cycle without a conflict. A RAM has ``ONCHIP_BANK_WORDS`` words, enough for
the larger sub-band parity of the largest on-chip iteration. In the full
configuration that is 840 words of 448 bits, 3.01 Mbit for the eight RAMs.

Every RAM sits on the pipelined RAM wrapper and returns a read
``BUF_READ_LATENCY`` (4) cycles after it is issued. In the full configuration
a RAM is seven rows of seven ``fakeregfile_128x64`` macros (392 for the eight
RAMs). The wrapper registers the address, the enables and the write data
beside each macro row, registers the read data beside each row and selects
the row in a second register, with a copy of the select for every 32-bit
slice of the word. No register drives more than one row of seven macros, and
no select is wider than seven ways.

The buffer merges the writes of iteration 0 and of the lanes per port and
registers the merged write, with its half, before the wrapper, so the port
decode and the merge end in that register and not in the macro row registers.
A write therefore reaches its RAM one cycle later than a read presented in
the same cycle. A read returns the new word when it reaches the buffer at
least two cycles after the write. The output reader is the closest reader
and asks for a row two cycles after the lanes write it, and the bound checker
asserts that no read reaches a word written in the same or the previous cycle.
The register holds 460 bits a port in the full configuration (enable, half,
address and a 448-bit row), 1,840 flops for the four ports.

The buffer registers ``seq_buf_rd_half`` once per port before it chooses the
reader of each RAM, and delays that copy by the read latency to steer the
returning data to the reader that issued it. The half changes only between
two iterations, when nothing reads, and the bound checker asserts that no read
comes in the cycle after a change. The lanes and the output reader present
their reads from registers, so every read request reaches the RAM from a
register through one two-way select.

The output reader registers each read, keeps up to five reads in flight and
queues their rows in an 8-entry queue. It issues a read only while the queue
can take every row in flight, so it sends one row a cycle while the off-chip
engine is ready.

Iteration ``i`` of a block writes the half ``h0 ^ (i & 1)``, where ``h0`` is
the half that the previous block's last iteration did not write. The output
reader reads the last iteration's half while it is being written, and it reads
a row only after the lanes have written it. The next block's iteration 0
writes the other half, and its iteration 1 starts only after the output reader
has sent every row. The bound checker asserts that no iteration reads the half
it writes and that every read hits a row written since the half was last taken.

History
^^^^^^^

The history SRAM follows the layout of the FDMT formulation, section On-chip
history. Its words are grouped into lines of 16 (256 bits, one word of a
``fakeram7_256x256`` macro), and line ``L`` sits in column ``L mod 32`` at row
``L >> 5``. A column is a stack of ``HIST_COL_TILES`` macros of 256 lines (nine
in the full configuration). The fields of consecutive high rows are
consecutive in memory, and the at most two new high rows of a cycle take at
most 40 words, so a pair touches at most ``HIST_SPAN_LINES`` (4) lines.

A read follows these stages.

========  ==============================================================
Stage     Work
========  ==============================================================
3         column requests decoded from the pair's first line
4         address, enables and write data registered in each column
5         macro read
6         tile selected within each group of eight macros
7         group selected
8         lines selected within each octet of columns
9         octet selected, the pair's lines in order
10        rows cut out at a multiple of eight words
11        rows shifted by the rest
12        samples unpacked at the row width (lane stage 6)
========  ==============================================================

The macros have no write mask, so the history writes whole lines. The new
words of a pair are laid over the old contents of its first and last line,
which the pair read itself. The last line of a pair is usually shared with
the next pair, which read it before the new words were merged, so it is held
in a carry register, and the next pair takes the words before its own from
there. A line is written once it is complete. The carry is written when the
history pipeline is empty, which happens at the latest in the drain at the end
of every iteration, and the sequencer does not start the next iteration until
it has been written.

Every column has one port. A column never has a read and a write in the same
cycle, because a write trails its read by 13 stages, and the rows of 14 pairs
span at most 24 lines. Only complete lines are written while pairs are in
flight, and those lie below the first line of any later read. The checker
``mfrb_fdmt_on_hist_chk`` asserts that no column is read and written in one
cycle and that a carried line is always the next pair's first line.

A valid flag per beam and pass is set when a block of that beam and pass has
finished its last iteration. A block uses its history only when its flag is set
and its ``first`` bit is clear. Otherwise every history sample reads as zero,
and the block writes its tails as usual. ``rst_n`` and ``ctrl_all_clear`` clear
every flag, and RAM contents are never assumed. Iteration 0 does not use the
history, because the reader supplies the ``INPUT_OVERLAP`` older samples. A
block with ``first`` set therefore still sums the overlap samples it receives.

Cycle counts
^^^^^^^^^^^^

The counts below were measured in simulation with the output always ready,
before the history moved to macros. A block runs from the cycle it is taken to
the end of its last iteration. Each iteration costs about 13 cycles of
pipeline drain, and the six stages that the history now adds ahead of the
lanes make that 19 for iterations 1 and later. They add 24 cycles to a pass-0
block and 18 to a pass-1 or pass-2 block, which the table does not include.
The four-cycle read of the input buffer adds three cycles to iteration 0 of
every block, and the registered read of the block buffers delays the output
stream by four cycles, which the table does not include either. The rows of
the last iteration leave at one row per cycle, so the output stream ends about
``ROW_TOTAL / 2`` cycles after the block. A pass-1 or pass-2 block that follows
a pass-0 block waits for that output before its iteration 1, which is the
larger figure in the table.

======  =======  ===========  ============  ===========  ===========  ===========  ==============
Config  Pass     Iteration 0  Iteration 1   Iteration 2  Iteration 3  Iteration 4  Block
======  =======  ===========  ============  ===========  ===========  ===========  ==============
small   0        72           94            86           82           80           414
small   1 and 2  47           62 to 81      54           50                        213 to 232
full    0        1,011        1,294         1,166        1,102        1,070        5,643
full    1 and 2  630          782 to 1,208  654          590                       2,656 to 3,082
======  =======  ===========  ============  ===========  ===========  ===========  ==============

In 32 periods of the full configuration an instance has 32 pass-0, 16 pass-1
and 8 pass-2 blocks. They take at most 254,544 cycles by the table, or 256,136
with the added history stages and at most seven cycles a block for the buffer
reads, 21% of the 1,228,800 cycles of those periods.

Block scheduler and input reader
--------------------------------

The block scheduler (``mfrb_fdmt_sched``) decides which block of which beam and
pass runs next, and the input block reader (``mfrb_fdmt_reader``) fetches that
block from its input ring and streams it to the on-chip engine. Both sit in the
subsystem top ``mfrb_fdmt``, which you instantiate once per instance.

Scheduling
^^^^^^^^^^

The scheduler keeps, for every beam and pass, the start of the next block, a
``first`` flag, an in-flight flag, the generation it last saw in
``rw_all_ring_state`` and a two-bit count of restarts. When a beam starts, or
its generation changes, the next block is the one that holds the epoch sample
(``start = floor(epoch/32)*32``) and ``first`` is set. A block is ready when
the beam is started, no block of that beam and pass is in flight, and
``durable >= start + 32``.

The epoch itself is never compared. The ring tracker toggles ``generation``
at every start and resynchronization and changes ``epoch`` only then. It
clears all three fields at reset and at ``ctrl_all_clear``, in the same cycle
as the scheduler clears its own state. The scheduler samples the
ring state every cycle, so a changed generation marks exactly the cycles in
which a started ring shows a new epoch, including a resynchronization to the
same epoch sample or one across the sequence wrap. If you drive
``rw_all_ring_state`` from anything other than the ring writer, you must keep
this rule, which the bound checker asserts (``a_epoch_generation``).

The blocks of one beam are issued, or skipped, in increasing key order (*Back-end
rules*, section Block order into clustering). For every beam the scheduler
registers its head, the pass whose next block has the smallest key, with
enabled and disabled passes alike. Only the head of a beam can be picked, and
only once it is ready, so a beam waits for its head even when a later block of
another pass is already durable. The reader and both engines keep the order in
which blocks are issued, so the rows of one beam reach the trial unit in key
order. Ready heads are chosen round robin over all beams and passes, starting
after the last one chosen.

A few cases follow from the rule.

* A pass-1 block becomes durable at about the same time as the pass-0 block
  with the same end, and it goes right after that block.
* The pass-2 block with end ``E`` waits until it is durable itself, and every
  block with a larger key waits for it. The next such block (pass 0, end ``E +
  32``) needs 32 more periods of input, so the pass-2 lag costs nothing.
* A block of a disabled pass is skipped in its place in the key order, after
  the bank of its first full-rate sample has been looked up.
* A pass that is enabled again starts with ``first = 1`` at a key above the
  last block of the beam.

The next blocks of the passes of one beam always end within 128 full-rate
samples of each other, because every pass starts at the block that holds the
epoch sample and then follows the key order. Keys are therefore compared as
signed differences of the low 8 bits of ``(E + 1) / 32``, where ``E`` is the
last full-rate sample of the block.

A restart reaches the three passes of a beam one after the other, because each
ring tracker takes the resynchronization when its own writes have drained. The
scheduler picks nothing from a beam whose restart counts differ between passes,
and nothing in the cycle of a restart of the beam or the cycle after. A block
of the beam that is in the issue stages at that time is dropped. Blocks of the
old epoch that are already in flight finish ahead of the new epoch. The first
block of the new epoch has ``first = 1`` and may have a smaller key than the
last block of the old one. The counts wrap after four restarts, so the passes
of a beam must never be four restarts apart, and the bound checker asserts
that they stay less than two apart.

Every beam also has an epoch count, the number of restarts of its pass-0 ring
modulo ``2^EPOCH_COUNT_W``, and each block is issued with it in
``fdmt_blk_t.epoch_count``. A block leaves only while the restart counts of the
beam's passes agree, so the count names the epoch of the block in every pass.
The engines and the trial unit pass it on unchanged. The scheduler also
reports the beam of every issued block to the cluster unit on
``fdmt_clu_issue`` and ``fdmt_clu_issue_beam``, one cycle after the issue, and
the cluster unit places each block in its epoch by counting these reports
(*Back-end units*, section Clustering unit).

A chosen block goes through three register stages. The first reads the entry,
the second checks readiness again and looks up the configuration bank of the
full-rate sample ``start << pass``, and the third reads that bank's pass
enable and holds the start of the block after it, which the entry takes when
the block is issued or skipped. An enabled block is then handed to the reader. A disabled block is
skipped without being read and counts as done, and the next block of that pass
carries ``first = 1``. The scheduler handles one block at a time in these
stages and waits one more cycle after the third, so that the head and ready
flags of the beam see the new next block. It issues or skips at most one block
every five cycles, far more than the 56 blocks in 32 periods that a full
instance needs. Blocks of different beams and passes overlap in the reader and
the engines, and each beam and pass has at most one block in flight, from issue
until its completion comes back from the off-chip engine.

Block reports
^^^^^^^^^^^^^

``fdmt_ctrl_block_start`` is asserted for one cycle in the cycle after the
scheduler issues a block, and ``fdmt_ctrl_block_done`` in the cycle after the
off-chip engine reports it complete. Both share ``fdmt_ctrl_block``, which
holds the block of the strobe that is asserted. The two strobes are never
asserted together: a block that would be issued in the cycle of a completion
waits one cycle. A skipped block is not reported.

Oldest samples
^^^^^^^^^^^^^^

The scheduler publishes, for every beam and pass, the oldest sample that the
reader may still read. ``rd_rw_oldest_valid`` is high while the beam is
started.

==========================  ============================================
State of the beam and pass  ``rd_rw_oldest``
==========================  ============================================
no block being read         next block start minus ``INPUT_OVERLAP``
a block being read          that block's start minus ``INPUT_OVERLAP``
==========================  ============================================

A block counts as being read from its issue until its last beat has left the
reader. Inside an epoch the value never decreases. It follows a new epoch two
cycles after ``rw_all_ring_state`` shows it.

``fdmt_ctrl_oldest_seq`` is the smallest of ``start << pass`` over every
started beam and every pass, where ``start`` is the block in flight or, when
none is, the next block. Disabled passes are included, because their blocks
still read the configuration bank to decide the skip, so a bank must stay
valid until those blocks have passed it. The value is formed by a scan that
visits one beam and pass per cycle and publishes at the end of each sweep of
``NUM_BEAMS * NUM_PASSES`` cycles. The value can therefore be up to twice that
many cycles plus three behind the scheduler. ``fdmt_ctrl_oldest_valid`` is low
until a sweep has found a started beam.

Reading a block
^^^^^^^^^^^^^^^

For a block with start ``S`` the reader streams samples ``S - INPUT_OVERLAP``
to ``S + 31`` of the beam's ring of that pass, oldest first, ``SPEC_BEATS``
beats a sample. It takes the epoch of the beam and pass when it accepts the
block. Samples before the epoch are sent as zeros and are not read. The other
samples are read through memory-manager client 1 at the addresses of the
interface specification, section Input rings. A request covers whole samples
and ends at the ring wrap, at the end of the block or at 64 beats (4 samples
in the full configuration, the whole block in the small one).

Read data has no ready, so the reader reserves room in its own buffer before
it forms each request and gets the room back as beats leave. In the cycle
after a beat returns, the reader samples the ring's ``valid_from``, and it
writes zeros into the buffer for a sample below it. The output takes the leading zeros of a block first and then the buffer.
The reader accepts the next block as soon as the previous one has formed its
last request, so its requests run while the previous block still drains.

The request register loads in four slices, each on its own copy of the empty
flag, so the ring-state select that decides whether a request is formed
drives only the valid flag. The copies carry a keep attribute, because
synthesis would otherwise merge flops with equal inputs into one.

==================  =====  ===============================================
Parameter           Value  Meaning
==================  =====  ===============================================
``BUF_BEATS``       256    buffer beats, 16 KiB
``REQ_BEATS_MAX``   64     longest request in beats
``TRACK_DEPTH``     8      requests outstanding at the memory manager
``DESC_DEPTH``      4      blocks accepted and not yet fully streamed
==================  =====  ===============================================

With 256 beats in the buffer, about 1.6 beats a cycle can be in flight at the
largest read latency of 160 cycles, which covers a stream of one beat a cycle.

Resynchronization
^^^^^^^^^^^^^^^^^

A block that is in flight when its beam restarts is completed, and the first
block of the new epoch is issued only after it. Its contents are not defined.
If the reader has not yet formed all requests of such a block, it forms no
more, because its samples are no longer durable in the new epoch, and it sends
zeros for the samples it has not read. Samples already read are checked
against the new ``valid_from`` and may therefore also turn to zeros.

The reader sees a restart by the ``generation`` of the block's beam and pass.
From the cycle in which it takes the epoch, it compares the generation in
every cycle with its value in the cycle before and keeps a flag that is set at
the first change. A request is formed only while the flag is clear, the
generation has not changed in that cycle and the epoch still equals the one
taken. Because the generation changes at most once a cycle, any number of
restarts is seen, including two that bring back the epoch sample of the
block, which a compare with a copy taken at the epoch would miss.

Halt, clear and idle
^^^^^^^^^^^^^^^^^^^^

While ``ctrl_all_halt`` is high the scheduler issues and skips nothing, and
the reader forms no new request. Requests already taken by the memory manager
return and are streamed. A block that was issued but not fully requested stays
unfinished until the clear. ``fdmt_ctrl_idle`` is therefore asserted under halt
as soon as the reader has no read outstanding and the off-chip engine reports
idle. The on-chip engine is left out of the idle under halt, because it does no
memory work and may hold such an unfinished block. Outside a halt,
``fdmt_ctrl_idle`` means that no block is in flight anywhere in the subsystem.

``ctrl_all_clear`` returns the scheduler to its reset state. The reader then
empties its queues, which takes up to ``BUF_BEATS`` cycles, and accepts no
block until they are empty.

Order checks
^^^^^^^^^^^^

The checker ``mfrb_fdmt_sched_chk`` asserts that the blocks each beam issues or
skips rise in key, except the first block after a restart of the beam, and
that the restart counts of the passes of a beam stay less than two apart. It
also asserts that every issued block of a beam and pass starts at least 32
samples after the one before it in the same epoch. The checker sees a new
epoch when a ring starts or when its epoch or generation changes from one
cycle to the next, and it never compares the epoch samples of two blocks,
because a restart can return to the sample at which the last epoch with
blocks began. Any number of restarts between two blocks is seen in this way.

Every restart that these assertions allow for is taken from
``rw_all_ring_state`` as the checker sees it, and the restart counts are the
checker's own, modulo four. Nothing is taken from the scheduler's own restart
detection, so a restart that the scheduler makes up, or one that it misses,
is not excused. The checker still observes issues and skips in the third
issue stage, because a skipped block never reaches a port.

The checker ``mfrb_row_order_chk`` watches a stream of ``fdmt_row_t`` rows and
has plain ports, so that you can bind it at the FDMT output or at the input of
the trial unit.

=========  =========  ==========================================
Port       Direction  Meaning
=========  =========  ==========================================
``clk``    in         clock
``rst_n``  in         reset, active low
``valid``  in         row valid
``ready``  in         row taken
``row``    in         ``fdmt_row_t``, the row
=========  =========  ==========================================

For every beam it asserts that a block starts on the first unified row of its
pass, that the rows of the block follow one by one with ``last`` on the final
row of the pass, and that each block has a larger key than the block before
it unless its ``first`` bit is set. A search clear can cut the stream inside a
block, so a block with ``first`` set may also start while another block of the
beam is open.

Off-chip FDMT engine
--------------------

The off-chip engine (``mfrb_fdmt_off``) runs iterations ``ONCHIP_LAST + 1`` to
``L`` of a block. It takes the rows of the last on-chip iteration from the
on-chip engine, keeps the high halves of its iterations in the HBM rings of
the FDMT formulation, section HBM rings, and sends the rows of the last
iteration to the trial unit. Blocks of any beams and passes follow each other
without a gap. Its arithmetic is that of the FDMT formulation, section Word
formats and rounding, so a row depends only on the input rows and the ring
contents, never on timing.

Ports
^^^^^

==========================  =========  ==========================================================
Port                        Direction  Meaning
==========================  =========  ==========================================================
``on_off_valid``            in         input row valid
``on_off_row``              in         ``fdmt_row_t``, a row of the last on-chip iteration
``off_on_ready``            out        input row taken, low in reset
``off_mm_rd_*``             out, in    memory-manager client 2, read requests
``mm_off_rd_*``             in         read data of client 2
``off_mm_wr_*``             out, in    memory-manager client 2, write beats
``mm_off_wr_done``          in         completion of a marked write beat
``mm_off_wr_done_err``      in         not used, the memory manager counts write errors
``fdmt_trl_valid``          out        reported row valid
``fdmt_trl_row``            out        ``fdmt_row_t``, a row of the last iteration
``trl_fdmt_ready``          in         reported row taken
``off_sch_done_valid``      out        one-cycle strobe, the block is complete
``off_sch_done_blk``        out        the completed block
``ctrl_off_fdmt_base``      in         ``FDMT_BASE``, address bits 33:12, from ``ctrl_all_mem_cfg``
``ctrl_all_halt``           in         stop new memory work and new work in the engine
``ctrl_all_clear``          in         empty the engine and forget every ring
``off_ctrl_idle``           out        see Halt, clear and idle
==========================  =========  ==========================================================

The engine takes the FDMT base as its own input, so you connect
``ctrl_all_mem_cfg.fdmt_base`` to ``ctrl_off_fdmt_base`` in ``mfrb_fdmt``.

Input rows must arrive in table order with ``row`` equal to the index among
the iteration's rows, and ``last`` on the final row of the block. The engine
reads ``blk`` from the first row and ignores it on the others. Only one block
of a beam and pass may be in the engine at a time, from its first row to its
done strobe. The scheduler guarantees this, and the bound checker asserts it.

Reported rows leave one per beat, in increasing delay order. ``row`` is the
unified DM index (``d``, ``D/2 + d`` and ``D + d`` for passes 0, 1 and 2),
``blk`` is the block's descriptor, ``last`` marks the block's final row and
the samples are the 16-bit words of the last iteration.

``off_sch_done_valid`` is asserted once per block, in block order, after the
block's last reported row has been taken and after every one of its ring
writes has completed. The engine marks the last beat of every ring it writes,
so a block of pass 0 waits for ``L - ONCHIP_LAST[0]`` completions (6 in the
full configuration) and a block of pass 1 or 2 for one more. Completions
return in write order, and the oldest block owns the first ones.

Block flow
^^^^^^^^^^

A block passes through four steps, and different blocks can be in different
steps at the same time.

1. When a new block appears at the input, the engine allocates one of four
   block contexts. A serial unit reduces the block index ``start / 32``
   modulo every ring depth of the pass, one bit a cycle, and forms the slot
   offsets and the ring addresses. It takes ``SEQ_W - 2`` cycles, because the
   index carries one bit above the block number (*FDMT formulation*, section
   HBM rings).
2. The rows are loaded into the free half of the iteration buffer, one row a
   cycle. Rows of odd sub-bands are also encoded with the code scale of the
   first off-chip iteration and written to that iteration's ring.
3. The sequencer runs the iterations, two output rows a cycle. Rows of odd
   sub-bands are encoded for the next iteration and written to its ring.
   Rows of iteration ``L`` go to the output queue instead.
4. The block waits for its ring write completions and for its last row to
   leave, and then raises its done strobe.

The next block may load while the current one runs its last iteration,
because that iteration writes no buffer rows.

Sequencer and lanes
^^^^^^^^^^^^^^^^^^^

The sequencer (``mfrb_fdmt_off_iter``) walks the sub-bands of an iteration and
their rows in pairs. For each sub-band it looks up the constant tables and
starts two split accumulators, ``A`` and ``A + P``, which both step by ``2P``.
Each operation holds two rows ``d`` and ``d + 1`` of one sub-band, or one row at
the end of an odd sub-band. Every row has its low-row index, its high-row
index among the ring rows, its lag ``d_lo`` and its output index. A sub-band
costs three cycles of table lookups.

The iteration buffer (``mfrb_fdmt_off_buf``) has two halves of two banks. Row
``n`` of an iteration sits in bank ``n mod 2`` at word ``n / 2``, so the two low
rows of an operation, which are equal or consecutive, are read in one cycle,
and the two output rows are written in one cycle. In the full configuration a
bank is 1,056 words of 512 bits.

Every bank is split at its top power of two into a lower and an upper RAM, and
both use the pipelined form of the RAM wrapper, which returns a read four
cycles after it reaches the RAM. The buffer first registers each read request
per half and bank (eight read enables and four addresses), so the accept
decision of the lanes, which combines the room of the output queue and of the
write unit, ends there instead of in the wrapper's macro group registers (36
in the full configuration). A read therefore returns ``ITER_BUF_LATENCY`` (5)
cycles after the lanes issue it.
Elaboration stops if the buffer's request register and the wrapper's latency
do not add up to ``ITER_BUF_LATENCY``, and the lanes take their stage count
from the same constant. In the full configuration the lower RAM (1,024 words) is
eight rows of eight ``fakeregfile_128x64`` macros and the upper RAM (32 words)
one row of twelve ``fakeregfile_32x46`` macros, 76 macros a bank and 304 for
the buffer. Without the split the bank would take nine rows of 128-word
macros, more than the eight groups that the wrapper selects in one step, and
about 1,020 um2 more macro area by the macro sizes in the wrapper. The buffer
carries the half and the part of each read alongside it and selects the row
when the data returns, so the lanes see one RAM with a latency of five.

A read never overtakes a write to the same row. The lanes write a row of the
next iteration eight cycles after its operation is taken, and an operation of
the next iteration that reads it waits for a tile record that passes the
encoder, the write unit and the prefetch loader after that write. A new
block's rows are loaded into a half only when no operation that reads or
writes that half is in the lanes.

The lanes (``mfrb_fdmt_off_lanes``) first register each operation in one of
two hold places, so ``op_ready`` comes from a flop and the sequencer still
issues one operation a cycle. They keep a window of two tile records, which
cover four consecutive high rows. The operation at the head of the hold places
is taken when both its high rows are in the window. Because ``d_lo + d_hi = d``, the high row of two neighbor
rows differs by at most one, and the window moves on by at most one record per
operation. At the end of an iteration the records left in the window are
dropped.

=========  ===================================================================
Stage      Work
=========  ===================================================================
0          hold places, window check of the head operation
1          window select of the two tiles around each lag, low row request
           registered per half and bank
2          byte shift of the 64 codes by ``32 - (d_lo mod 32)``, low row
           request registered beside each macro group
3          macro read
4          buffer read data registered beside each group
5          buffer group selected
6          low row taken from its half, part and bank
7          decode of the high half and the 18-bit add
8          rounding shift when ``K = 1``
9 to 11    encoder, for rows of odd sub-bands
=========  ===================================================================

The codes are carried from stage 2 to stage 6 while the buffer read completes.
The lanes still take one operation a cycle, and the longer pipeline adds four
cycles to the time an operation spends in the lanes, not to the issue rate.
The output queue keeps room for every reported row in the lanes, at most nine
beyond a level of seven, which fills its 16 entries exactly. The write unit
keeps 16 beats of room for the rows in the lanes and the encoder.

The encoder (``mfrb_fdmt_off_code``) first registers its 64 words, because
the rows of the input stream reach it straight from the input port. The second
stage compares the magnitude with the seven level limits ``63 << (G + e - 2)``
at once and takes the first exponent that fits. The limits hold for the tie
rule too, because a magnitude of exactly 31.5 or 15.5 levels rounds to the
even level 32 or 16 either way. The third stage rounds the magnitude at that
exponent, adding one to the truncated level when the half bit is set and
either a lower bit or the level's own low bit is set, and forms the byte.

Ring writes
^^^^^^^^^^^

The write unit (``mfrb_fdmt_off_write``) pairs encoded tiles into beats in
table order of the ring rows, row ``2k`` in bytes 0 to 31 and row ``2k + 1`` in
bytes 32 to 63. A padding row is written as zero. Every beat goes both to the write queue and to the lag-0 queue,
which gives the next iteration its own block's tiles, so the high half always
passes through the code.

A block writes each ring as one run of consecutive beats, beat ``k`` of slot
``b mod RING_DEPTH`` at beat address
``FDMT_BASE * 64 + beam * RING_BEAM_BYTES / 64 + (RING_OFFSET(2k) + slot * RING_SLOT_BYTES) / 64``.
All strobes are set, and the last beat of the run is marked. The memory
manager combines the run into 16-beat bursts.

Ring reads and prefetch
^^^^^^^^^^^^^^^^^^^^^^^

The read sweep (``mfrb_fdmt_off_ring``) walks the same pairs of ring rows as
the lanes, iteration by iteration and block by block. For each pair it looks up
the first and last tile lag of both rows and clips the last lag to the number
of blocks written since the block with ``first`` set. A tile older than that
is never read and reads as zero. For every lag it keeps an open run. A run
closes when a pair no longer needs its lag, at the end of an iteration and at
every 64th pair, and each closed run becomes one read request of consecutive
beats in slot ``(b - lag) mod RING_DEPTH``. A beat is read once per block.

The prefetch buffer (``mfrb_fdmt_off_prefetch``) holds a window of 256 pairs.
Each pair has room for three ring tiles of each row, indexed by the lag minus
the row's first lag, so a beat lands in the tile of each row that needs it. The
sweep moves on to a pair only when it lies within 256 pairs of the loader, so
every request has its room reserved before it is made. The loader takes the
pairs in order. It waits until every tile that a pair needs has arrived, adds
the pair's lag-0 tiles from the lag-0 queue and hands the record to the lanes.

With runs closed every 64 pairs, the sweep stays at least 192 pairs ahead of
the pair it is still reading for. The lanes take at most one pair a cycle, so
that is at least 192 cycles of work, more than the 160-cycle read latency.
The next iteration's and the next block's runs are requested while the current
iteration runs.

Memories
^^^^^^^^

The sizes are those of the full configuration.

===================  ================================  ==========
Memory               Organization                      Bits
===================  ================================  ==========
iteration buffer     2 halves x 2 banks x 1,056 x 512  2,162,688
prefetch records     4 x 2,061, in flops               8,244
prefetch tiles       6 x 256 x 256                     393,216
prefetch pair table  2 x 256 x 25                      12,800
lag-0 queue          1,024 x 512                       524,288
write queue          64 x 541                          34,624
output queue         16 x 1,053                        16,848
===================  ================================  ==========

The lag-0 queue holds the tiles of one iteration, up to 525 beats, while the
next iteration's tiles come in, and the next block's first iteration while the
current block finishes, up to 929 beats in all. The other RAMs of the engine
are listed in *FDMT formulation*, section SRAM budget.

The engine's FIFOs (``mfrb_fdmt_off_fifo``) keep their entries in a RAM and
read them ahead into a flop stage of two entries more than the RAM's read
latency, so a FIFO pops once a cycle while its read decision uses registered
counts only. The lag-0 queue and the output queue read their RAM through the
pipelined wrapper (latency four, a stage of six entries). In the full
configuration the lag-0 queue is eight rows of eight ``fakeregfile_128x64``
macros, and its rows are selected among eight groups in the wrapper's second
read register. The output queue is one row of 23 ``fakeregfile_32x46``
macros, whose address and enables come from one register beside the row. The
prefetch record queue holds four records, fewer than a pipelined stage, so it
has no RAM and keeps its records in the stage. The other queues of the engine
read their RAM directly, with a stage of three entries.

Halt, clear and idle
^^^^^^^^^^^^^^^^^^^^

While ``ctrl_all_halt`` is high the engine requests no new read and offers no
new write beat. A request or beat already offered is held until it is taken.
It also allocates no context, takes no input row, starts no block, and its
lanes take no new operation. Read data already requested still arrives and is
stored in the prefetch buffer. ``off_ctrl_idle`` is asserted under halt once
no read is outstanding, every marked write has its completion and the lanes
and the encoder are empty. Nothing can enter the lanes or the encoder after
that, so the flag stays asserted until the clear. The control unit relies on
this, because it clears the search state three cycles after it first sees
every idle flag of the block asserted. A block may then be left unfinished. Outside a halt, ``off_ctrl_idle`` means that no block is in the
engine and nothing is in flight.

The on-chip engine runs on under halt, so the stop at the input is needed.
Without it, a high row loaded from the on-chip engine passes through the
encoder, and a block loaded in full starts its sequencer, after the flag has
been asserted.

``ctrl_all_clear`` and ``rst_n`` empty every queue and context and set the count
of blocks written to zero for every beam and pass, so the next block of every
ring reads zeros for its history, whatever its ``first`` bit.

Measured cycles
^^^^^^^^^^^^^^^

The figures below were measured in a simulation that drives blocks of four
beams of one pass in turn through the engine and ``mfrb_mm`` into the sparse
AXI4 memory model, with 80 to 160 cycles of read latency, no input gaps and the
output always ready. The block period is the mean time between two done
strobes over the second half of the run, and the latency is the mean time from
a block's first input row to its done strobe. Read and write beats are the
means on the client port per block once every ring slot has been written, and
they equal the figures of the FDMT formulation.

======  =====  ============  =======  ==========  ===========  ==========
Config  Pass   Block period  Latency  Read beats  Write beats  Mean read
                                                               burst
======  =====  ============  =======  ==========  ===========  ==========
small   0      230           362      77          56           10.0
small   1      194           263      65          46           8.8
full    0      7,530         9,582    4,938       2,887        10.4
======  =====  ============  =======  ==========  ===========  ==========

A full pass-0 block moves 7,825 beats in 7,530 cycles, about one beat a cycle.
The period is the input load of 2,111 rows at one row a cycle plus iterations
5 to 9 at two rows a cycle. Iteration 10 sends one row a cycle to the output
and overlaps the next block's load. A full pass-1 run reached a period of 4,829
cycles, but its rings were not yet full when it ended, so that figure is not
in the table.

The table was measured before the iteration buffer and the queues moved to the
pipelined RAM wrapper. Two tests were run before and after the move on the same
seed: ``fdmt_throughput`` in the small configuration and ``fdmt_full_rows`` in
the four-beam full-size configuration (``make test
TESTS=fdmt_throughput,fdmt_full_rows``).

=============  ======================================  ========  ========
Test           Figure                                  Before    After
=============  ======================================  ========  ========
throughput     busy cycles per block                   406       406
throughput     cycles between done strobes             403.5     403.5
throughput     cycles of a block in the engine         463.0     466.7
full rows      busy cycles per block                   8,915     8,915
full rows      cycles between done strobes             9,833.9   9,818.4
full rows      cycles of a pass-0 block in the engine  11,228.3  11,239.8
=============  ======================================  ========  ========

The busy cycles are the test's ``busy_per_block``. The time between done
strobes is the mean over the second half of the run, and the time in the
engine is the mean from a block's first input row to its done strobe, both
taken from the block and stage files that the test writes. A block stays a
few cycles longer in the engine, because of the added lane stages, and the
engine's rate is unchanged.

The request register of the iteration buffer adds one more lane stage. The
same two tests were run again on the same seeds, before that register and the
write registers of the on-chip buffers and after both, and the figures are
taken in the same way. The tree had changed since the table above, so its
figures differ a little from the new ones.

=============  ======================================  ========  ========
Test           Figure                                  Before    After
=============  ======================================  ========  ========
throughput     busy cycles per block                   409       409
throughput     cycles between done strobes             408.0     408.1
throughput     cycles of a block in the engine         465.5     467.8
full rows      busy cycles per block                   8,916     8,916
full rows      cycles between done strobes             9,820.9   9,820.7
full rows      cycles of a pass-0 block in the engine  11,238.7  11,222.8
=============  ======================================  ========  ========

Checks
^^^^^^

The checker ``mfrb_fdmt_off_chk`` is bound to ``mfrb_fdmt_off``. It asserts the
stream rules, that every write lands in slot ``b mod RING_DEPTH`` of its own
block and in no slot that a block in flight still reads, that no write lands on
a beat whose read data has not returned, that every read stays in one slot of a
ring and reads only a slot written since the block with ``first`` set, that a
block is done only after its own completions and its last row, that read data
lands only in reserved prefetch room, that the read sweep and the sequencer
each take a block context once between two allocations, and that one block of
a beam and pass is in flight. Some inputs of the checker are internal signals
of the engine, which you connect by hierarchical name in the bind.

The proof ``dv/formal/fdmt_ring`` takes the slot unit of the engine in the
small configuration with 3-bit block indices (eight blocks, the fewest that
wrap the deepest ring of 5 slots), for pass 0 and for pass 1, and
shows with ``abc pdr`` (an unbounded proof) that a block writes slot
``b mod RING_DEPTH``, that it never writes a slot that it or the block before
it reads, that every slot it reads still holds the tile of block ``b - lag``,
and that its count of valid lags equals the blocks written since the block
with ``first`` set.

Synthesis and placement
-----------------------

Neither engine is placed as one block. In the full configuration the history
holds 288 ``fakeram7_256x256`` macros and the rest of the on-chip engine about
800 register-file macros. The lanes of the off-chip engine synthesize to about
90,000 cells. You therefore synthesize, place and time both engines one
sub-module at a time with ``make synth UNIT=<sub-module>``, from the shared
configuration and SDC.

=============================================  =============  ==================================
Unit                                           Configuration  Reason
=============================================  =============  ==================================
``mfrb_fdmt_off_iter``, ``_code``, ``_lanes``  full
``mfrb_fdmt_off_ring``, ``_prefetch``          full
``mfrb_fdmt_off_write``, ``_slot``, ``_buf``   full
``mfrb_fdmt_on_iter``, ``_init``, ``_lanes``   full
``mfrb_fdmt_on_out``, ``_inbuf``, ``_buf``     full
``mfrb_fdmt_on_hist``                          full4          history macros
``mfrb_fdmt_reader``                           full4          55,890 cells at full size
``mfrb_fdmt_sched``                            full4          224,794 gates at full size
=============================================  =============  ==================================

Note that the history is placed at the four-beam size, where it has two
macros a column (64 in all). At the small size every column still takes one
macro, of which 17 lines are used.

The ports of a sub-module carry the port budget of the SDC, 30% of the period
on each side. A handshake that passes straight through a sub-module is
therefore timed tighter there than inside the engine. The lanes of the
off-chip engine register their operation for this reason.
