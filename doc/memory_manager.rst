Memory manager
==============

The memory manager (``mfrb_mm``) is the only AXI4 manager of the block. It takes
read requests and write beats from five clients, turns them into bursts of at
most 16 beats that never cross a 4 KiB boundary, and returns each client's read
data and write completions in that client's own order. The read and write
paths are independent. Each can issue one burst address and move one data beat
per cycle, and the reorder buffer hands out one read beat per cycle in total.

.. list-table:: Clients
   :header-rows: 1

   * - Index
     - Client
     - Arbitration
     - ``MM_WEIGHT`` field
   * - 0
     - ring writer
     - live writes served first, gap fill after the cut-out credit
     - none
   * - 1
     - input reader
     - weighted round robin
     - 3:0
   * - 2
     - off-chip FDMT
     - weighted round robin
     - 7:4
   * - 3
     - trial plane
     - weighted round robin
     - 11:8
   * - 4
     - cut-out DMA
     - weighted round robin and guaranteed rate
     - 15:12

Client port
-----------

Every client signal is a packed vector indexed by the client, so element ``c``
of ``cli_mm_rd_req``, ``mm_cli_rd_data`` or ``cli_mm_wr_beat`` and bit ``c`` of
each valid, ready and done belong to client ``c``. ``ctrl_mm_weight[k]`` is the
weight of client ``k + 1``. Addresses on the client port count 64-byte beats.

``ctrl_mm_weight`` and ``ctrl_all_halt`` are registered where they enter the
memory manager, so each acts one cycle after it changes. Reset loads the
reset value of ``MM_WEIGHT`` and a low halt.

The ring writer also drives ``rw_mm_wr_fill`` with each beat. It is high for a
beat of a gap fill (a zero sample written below the live spectra of its beam)
and low for a live sample. A burst never mixes the two kinds.

The read data register is shared, so every element of ``mm_cli_rd_data``
carries the same beat and ``mm_cli_rd_valid`` tells which client it belongs to.
The read and write readies are low in the first cycle after reset because the
request queues start with their inputs closed for that cycle. The AXI ready
outputs are high in that cycle.

Arbitration
-----------

Each path has its own arbiter, which grants one burst a cycle, in this order:

1. a live burst of the ring writer,
2. a burst of the cut-out DMA whose credit covers it (see below),
3. a gap-fill burst of the ring writer,
4. clients 1 to 4 by weighted round robin.

The ring writer makes no reads, so its place in the order matters on the write
path only. A gap fill of up to 1,024 samples per beam and pass can keep the
write path busy for several sample periods, so it yields to the cut-out credit.
A live sample can still wait in the ring writer's combiner behind gap-fill
bursts that arrived before it. Each of those bursts waits for at most 64 beats
of DMA credit, so the live sample is taken within a few hundred cycles.

Clients 1 to 4 share what is left by weighted round robin counted in beats. The
client whose turn it is keeps the turn while it has a burst waiting and has
issued fewer than ``16 * weight`` beats in this turn, where a weight of 0 counts
as 1. The last burst of a turn may overrun the quantum. When the turn ends, or
the client has nothing waiting, the turn passes to the next client in index
order that has a burst waiting, and its beat count starts again. A weight
takes effect in the cycle after it changes on ``ctrl_mm_weight``.

A read burst is granted only when a read ID is free and the read-address queue
has room. A write burst is granted only when the write-address queue has room
and at most 16 granted beats still wait for the write-data channel. That
limit keeps the grants close to the data channel, so the weights share the
data bandwidth and not only the address slots.

Cut-out guarantee
~~~~~~~~~~~~~~~~~

The cut-out DMA is guaranteed 2 GB/s on its reads and, separately, on its writes
while it has work waiting, whatever the weights and whether or not a gap fill
is running. Each arbiter keeps a credit in beats for the DMA. While the DMA has
a burst waiting, the credit grows by 7 beats every 128 waiting cycles, up to 64
beats. Each DMA burst granted, by the credit or by its round-robin turn, takes
its length from the credit, down to 0. When the credit covers the DMA's next
burst, the DMA goes ahead of the round robin and of a gap fill, but never ahead
of a live ring-writer burst.

7 beats of 64 bytes every 128 cycles at 600 MHz is 2.1 GB/s. The 5% above
2.0 GB/s covers the credit that a window loses at its ends, because a burst
waits until the credit covers all of its beats.

.. list-table:: Credit figures
   :header-rows: 1

   * - Figure
     - Value
   * - credit step
     - 7 beats
   * - credit period
     - 128 cycles in which the DMA has a burst waiting
   * - credit limit
     - 64 beats
   * - credit rate
     - 7/128 beat a cycle (2.1 GB/s)
   * - guaranteed rate
     - 1/19.2 beat a cycle (2.0 GB/s)

You can measure the guarantee over any window of ``W`` cycles in which the DMA
has a burst waiting in every cycle, the ring writer has no live burst, and the
path could issue a burst in every cycle (``arready`` or ``awready`` and
``wready`` high, and a read ID free). The DMA then issues at least
``7 * floor(W / 128) - 22`` beats on that path, which is above ``W / 19.2``
for every window of 11,008 cycles or more. Count write beats by ``awid`` 4. The
read ID does not name the client, so count the DMA's reads by their addresses
or by the beats returned on ``mm_cli_rd_valid[4]``.

Read path
---------

Burst splitting
~~~~~~~~~~~~~~~

A read request of up to 256 beats waits in a two-entry queue of its client and
is then cut into bursts. Each burst is as long as the shortest of 16 beats, the
rest of the 4 KiB page and the rest of the request. A request that starts in the
middle of a page therefore ends its first burst early only when the page ends
within 16 beats.

The splitter cuts one burst a cycle into two head registers in front of the
arbiter, whenever one of them is free at the start of the cycle. It loads the
next request in the cycle in which it cuts the last burst of the previous one
and cuts the first burst of that request in the next cycle. The cut never
depends on a grant in the same cycle, so a grant changes only the head pointer
and count, and one client can still be granted a burst in every cycle. A
request reaches the arbiter three cycles after it was accepted on the client
port.

ID allocation
~~~~~~~~~~~~~

Every read burst takes its own ID, which is also its ``arid``. After reset the
IDs are handed out in order 0 to 63 by a counter, and every ID that is given
back is queued in a 64-entry free list and handed out again from there. No
search of the 64 IDs takes place in any cycle. An ID is in use from the grant of
its burst until the last beat of the burst has left the reorder buffer, so at
most 64 reads are outstanding and an ``arid`` is never reused while its read is
open. ``reads_outstanding`` in the status counts the IDs in use.

Reorder buffer
~~~~~~~~~~~~~~

The reorder buffer holds 1,024 beats of 512 data bits and an error bit. Each ID
owns 16 beat slots (slot ``16 * ID + beat``), so the space of a burst is
reserved by its ID before its address is issued, and read data can never find
the buffer full. ``rready`` is therefore high whenever reset is released. Read
data may arrive in any order across IDs, interleaved beat by beat. Each beat is
registered, written to the slot after the beats of its ID that have already
arrived, and counted. ``rlast`` is not used, and a beat for an ID that is not in
use is dropped.

Each client has a queue of its bursts in grant order. A client is ready when the
next beat of its oldest burst is in the buffer, and this is decided one cycle
ahead from registered state. In every cycle, one ready client is chosen round
robin, and that beat is read out. The chosen slot is registered before it goes
to the RAM, the RAM returns the beat four cycles later, and the beat is
registered once more at the client port. The beat therefore reaches the client
port six cycles after it was chosen, with ``last`` set on the final beat of each
client request, and nine cycles after its read-data handshake at the earliest.
The read-out pipeline has no back-pressure, and a beat is chosen in every
cycle that a client is ready, whatever the RAM latency. A client is not chosen
in the cycle after the last beat of a burst, because the readiness of its next
burst is decided in that cycle. A client whose next beat has not arrived never
holds up another client. The buffer gives out one beat a cycle in total while
two clients or more are ready, which matches the read-data channel. A single client that streams full bursts gets
16 beats in 17 cycles.

A read response other than OKAY sets ``err`` on that beat, and the data is
passed on as it arrived. ``mm_ctrl_rd_err`` pulses once for every such beat.

Write path
----------

Write combining
~~~~~~~~~~~~~~~

Each client has a combiner with a two-entry input queue, a 64-beat data buffer
and an 8-entry queue of closed bursts. A beat accepted on the client port is
registered in the input queue and reaches the combining logic in the next
cycle, so the port handshake never drives the data buffer's RAM. The write
ready is the input queue's ready. A beat joins the open burst of its client
when its address is the next one after the last beat of that burst. The open
burst is closed by any of these:

- a beat at another address, which then starts a new burst,
- a ring-writer beat whose ``rw_mm_wr_fill`` differs from the open burst,
  which then starts a new burst,
- a marked beat, which is the last beat of its burst,
- its 16th beat,
- a beat in the last 64 bytes of a 4 KiB page,
- 8 cycles in which no beat arrives (the burst is queued in the next cycle),
- ``ctrl_all_halt``.

The idle count starts when the beat leaves the input queue. A lone beat is
therefore queued as a burst of its own 10 cycles after it was accepted on the
client port.

The two oldest closed bursts of a client wait in head registers in front of
the arbiter, and the rest of the queue is a six-entry FIFO behind them. A burst
moves into a head register whenever one is free at the start of the cycle, so
the move never depends on a grant in the same cycle, and a grant changes only
the head pointer and count. A closed burst reaches the arbiter two cycles
after it was queued, and one client can still be granted a burst in every
cycle.

Write issue
~~~~~~~~~~~

A granted burst goes to the write-address queue with ``awid`` equal to its
client index. Its data is sent only after its address has been accepted, so a
data beat is never earlier than the address of its burst. The data of the
bursts follows the order of their addresses, and bursts are not interleaved.
Back-to-back bursts are sent without a gap when their data is in the buffers.

The send logic pulls each beat from the combiner of the burst in progress.
The pull is a one-hot register, one bit per combiner. A combiner pops its data
buffer on the pull alone. A beat is taken in a cycle in which the pull and the
buffer's registered output valid are both high, and a pull that finds the
buffer's output stage empty is repeated in the next cycle. The write data of
the five combiners is selected by a second one-hot register that holds the
client of the burst in progress. No signal therefore leaves a combiner and
returns to it in the same cycle.

The selected beat is registered in a staging register, which loads on the
pull, and is pushed into the three-entry write-data queue in the next cycle.
A combiner's valid therefore reaches neither the push nor the wide enables of
that queue. The pull is decided one cycle ahead from the beats of the burst
still to send and the room in the write-data queue. The room counts the
queue's level in the next cycle, which includes the staged beat, and the beat
taken in the current cycle, so a staged beat always finds room. The three-entry output stage of each data
buffer acts as the skid stage, and the three entries of the write-data queue
cover the two cycles between a pull and its push, so the beats of a burst leave
back to back while ``wready`` is high.

Completion
~~~~~~~~~~

Each client has a queue of up to 32 bursts that wait for their write
responses. Responses of different IDs can return in any order, and the
responses of one ID return in order, so each response completes the oldest
burst of its client. When the burst that holds a marked beat completes,
``mm_cli_wr_done[c]`` pulses two cycles after the handshake of its response. Because a client's bursts are
issued in its write order, every earlier beat of the client has its response
by then, and the completions come in write order. ``mm_cli_wr_done_err[c]`` is
set with the pulse when any response since the previous completion of that
client, this one included, was not OKAY. ``mm_ctrl_wr_err`` pulses once for
every write response other than OKAY. A response with an ID of 5 or more is
ignored.

Status, halt and idle
---------------------

.. list-table:: ``mm_ctrl_status``
   :header-rows: 1

   * - Field
     - Meaning
   * - ``reads_outstanding``
     - read IDs in use, 0 to 64
   * - ``writes_outstanding``
     - write bursts granted and waiting for their response, 0 to 160
   * - ``idle``
     - 1 when no request is queued, no burst is open or outstanding and no
       data or completion is on its way to a client

While ``ctrl_all_halt`` is high, the memory manager keeps taking requests and
beats, because a client cannot withdraw a valid it has raised. The clients stop
by themselves: each finishes the work it has started and raises nothing new.
Open write bursts are closed in the cycle after ``ctrl_all_halt`` rises. Every
accepted request, beat and burst is completed, and every response is taken.
``idle`` is registered. It is 0 in the cycle after a request is accepted, and
it rises one cycle after the last data beat or completion pulse has been
delivered.

The halt is a level and has no acknowledge of its own. Control waits for
``idle``, which is 0 while a burst is open, so the registered halt cannot let a
search reset clear the search state ahead of a burst that the halt closes.
When the halt falls, the combiners see it for one more cycle, which can only
close a burst whose beats arrived under the halt.

Hard reset
----------

In reset every AXI valid, ``rready``, ``bready`` and every client valid and
done pulse are low. Reset empties the request queues, the combiners, the free
list, the reorder-buffer counters and all response queues, and no RAM content
is assumed afterwards, because a reorder slot is read only after its beat has
been written. The first read after reset takes ID 0. ``rready`` and ``bready``
are high from the first cycle after the synchronized release.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Wrapper
     - Words by bits
     - Count
   * - reorder buffer
     - ``mfrb_ram_1r1w``
     - 1,024 by 513
     - 1
   * - write data buffer
     - ``mfrb_fifo_ram``
     - 64 by 576
     - 5

The reorder buffer spans 72 register-file macros in the full configuration,
so it uses the pipelined form of the wrapper (``PIPELINED = 1``). Its read and
write controls are registered beside each group of macros and its read data is
registered beside each group before a second register selects the group. A
group is one row of nine macros, and the read-data enables and the group
select are copied once per 32-bit slice of the 576-bit row (18 copies each),
so no register drives the whole word. A read returns four cycles after its
request. A write reaches the macros one
cycle after the port and stays in order with the reads. A slot is read at the
earliest three cycles after its beat was written, and a freed ID can be
written again only after a new burst with that ID has been issued and
answered, so the latency needs no bypass. The write data buffers use the
direct form, because each spans only nine macros.

The ID free list (64 by 6), the per-client burst queues of the reorder buffer
(64 by 11 each), the per-client response queues (32 by 1 each), the input
queues of the combiners (2 by 606 each), the burst queues of the combiners (6
by 34 each, behind two head registers) and the write-data queue (3 by 577,
behind its staging register) are flop FIFOs.

Verification
------------

The checker ``mfrb_mm_chk`` is bound to ``mfrb_mm`` and checks the AXI4 manager
rules on every channel, the burst shape, the read ID use, ``wlast``, the order
of write data behind its address, the ``last`` flags of client read data, write
completions against the responses of every earlier beat and the meaning of
``idle``. It has no property for the halt intake rule, which the ``mm_halt``
test checks instead. There every read that a client raised must return and
every write group it started must complete within 30,000 cycles of the halt. The checker ``mfrb_mm_wr_chk`` is bound to
``mfrb_mm_wr`` and checks that a pull goes to one combiner at a time, only to
the client of the burst in progress, and that every staged beat finds room in
the write-data queue. ``mfrb_mm_chk`` also checks that the beats of a burst
leave back to back, with ``wvalid`` high in the cycle after every beat but the
last that was taken. The checker ``mfrb_mm_head_chk`` is bound to the head
registers of every combiner and read splitter and checks their count, that a
burst moves in only when a register is free and that a grant takes only a held
burst. Its bind lines sit in its own file, which ``rtl/chk.f`` lists, so the
top-level tests and ``make lint`` read it as well.

The read tracker is proved with SymbiYosys at 4 IDs by property-directed
reachability (``abc pdr``), which is a full proof at that size and takes a few
seconds. The same harness with 8 IDs (``-G NUM_IDS=8`` on ``read_slang``) also
passes, in about ten minutes. The harness
keeps its own set of IDs handed out, frees and answers only IDs in that set, and
proves that the tracker never hands out an ID in use, that its in-use set equals
the reference, that the outstanding count equals the number of IDs in use,
that every response finds its ID in use, and that an ID is free whenever fewer
than all IDs are in use.
