Ring protocol model
===================

The Murphi model ``dv/model/murphi/ring_protocol.m`` checks the rule that no
HBM ring write overtakes an entry that a reader still uses, and that a reader
uses only durable data, across the reordering of the memory manager and both
resets. It models one ring of one beam and pass at the smallest size at which
a write and a read of one entry collide: two slots and four positions a run,
so that position ``p + 2`` overwrites the slot of ``p``.

Agents
------

.. list-table::
   :header-rows: 1

   * - Agent
     - Behaviour in the model
   * - ring writer
     - raises ``valid_from`` to ``p + 1 - depth`` before it hands the burst of
       position ``p`` to the memory manager, and keeps at most one burst in
       flight a slot
   * - memory manager
     - sends the writer's bursts on write ID 0 and the reader's reads on read
       ID 1, may join a burst with the queued burst of the position before it,
       and completes the writer's bursts in write order, which moves
       ``durable``
   * - memory
     - performs a sent write, and returns a read, at any time before its
       response, so reads and writes of the two IDs reorder freely
   * - reader
     - has one read in flight, requests only positions at or above
       ``valid_from`` and below ``durable``, checks ``valid_from`` again when
       the data is back, and uses zero and counts an overrun when the position
       fell below it
   * - hard reset
     - drops every transaction in flight on both sides, keeps the memory
       contents and restarts the ring
   * - search reset
     - stops new bursts and reads, waits until nothing is outstanding, then
       restarts the ring

Every memory entry carries the run (a count of resets) and the position it
was written for, so data left from before a reset cannot pass as new data.

Checks
------

.. list-table::
   :header-rows: 1

   * - Check
     - Kind
   * - data that a reader uses is the entry written for that position in the
       current run
     - assertion
   * - at most one write is in flight for a slot, and it is for a position of
       that slot
     - invariant
   * - ``durable`` never passes a write in flight
     - invariant
   * - a reader never has a position at or above ``durable`` in flight
     - invariant
   * - ``valid_from`` stays at or below ``durable``
     - invariant
   * - some rule is always enabled
     - deadlock (``stuck``)

A rule that is enabled only once every position is written, complete and read
keeps the finished state from counting as a deadlock.

Running the model
-----------------

You run every model in ``dv/model/murphi`` with ``make model``. It installs
rumur where it is missing, generates the checker with deadlock detection set
to ``stuck``, compiles it with ``-O2 -mcx16`` and runs it with a limit of five
minutes. The model is not part of CI.

The model explores 5,953 states and finds no error in under a second. Two
altered copies show that it reaches the collision: when the reader does not
check ``valid_from`` again, or when the writer raises ``valid_from`` only at
the completion of the burst, the data assertion fails.

Limits
------

The model leaves out the beats of a burst, more than one beam and pass, gap
fill, the generation bit, epochs other than zero, and the reorder buffer,
because its reader has one read in flight.
