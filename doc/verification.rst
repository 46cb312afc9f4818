Verification
============

Top-level testbench
-------------------

The top-level testbench is a C++ Verilator harness around ``mfrb_top``. It is
built from the small configuration (``rtl/small.f``) together with the bound
checkers of ``rtl/chk.f``, with assertions on and every flop and memory
starting from a random value (``--x-initial unique`` and
``+verilator+rand+reset+2``). Every port of the block is driven by a model of
what sits outside it, and a transaction-level model of the block predicts
everything that can be seen at the ports, in the registers and in memory.

.. list-table::
   :header-rows: 1

   * - Part
     - Files
     - Job
   * - harness
     - ``dv/tb/tb_top.h``, ``dv/tb/tb_top.cpp``
     - clock, resets, APB driver, watchdog, end-of-test checks
   * - upstream beamformer
     - ``dv/tb/tb_beamformer.h``, ``dv/tb/tb_beamformer.cpp``
     - spectra with per-beam noise, RFI and saturation, header and length
       faults, and the ``s_axis`` driver with valid gaps
   * - record sink
     - ``dv/tb/tb_sink.h``, ``dv/tb/tb_sink.cpp``
     - ``m_axis`` with random back-pressure, record assembly, stability check
   * - memory
     - ``dv/tb/axi_mem.h``, ``dv/tb/axi_mem.cpp``
     - sparse AXI4 subordinate with protocol checks
   * - model
     - ``dv/model/``
     - registers, ingest, RFI and normalization, decimators, input rings and
       output records
   * - tests
     - ``dv/tests/top_main.cpp``, ``dv/tests/top_frontend.cpp``
     - one function a test, selected by name
   * - build
     - ``dv/tb/tb.mk``, ``dv/tests/run_top.sh``
     - Verilator build into ``build/top_verif`` and the test runner

Each clock cycle the harness lets every driver present its inputs, settles
the design with the clock low, samples the outputs, and then raises the clock.
The transfers of that edge are then accounted: a beat taken on ``s_axis`` goes
to the model at once, a word taken on ``m_axis`` goes to the record sink, and
the memory model answers the AXI4 requests it saw. The memory model returns
read data 80 to 160 cycles after the request, out of order across IDs, and
stalls 20% of write responses by up to 64 cycles.

The model is fed the very beats that the block accepted, in the same order,
and applies every register write that the block accepted. It has one class for
each unit (``IngestModel``, ``RfiModel``, ``DecimModel``, ``RingImage``,
``BankTable``) and keeps the expected output records in one queue for each
record kind. The back-end units and their record kinds are added in the same
way. A counter or a record kind that the model does not cover yet is printed
and not compared.

Two things depend on timing and are handled by the harness. A commit is
written only when the input stream has drained and the front end is idle, so
the newest ingested sample is known. Banks that the block has freed are taken
over by the model, after checking that no started beam still needs them.
Resync records may be dropped on a full queue, so the record check accepts a
gap in the expected sequence exactly when ``CNT_RESYNC_DROP`` counts it.

End-of-test checks
~~~~~~~~~~~~~~~~~~

Every test ends the same way. The harness drains the input stream, polls
``STATUS`` until bit 4 (front end idle) is set, lets queued records out with
``m_axis_tready`` held high, and then compares:

- every counter that the model covers, and ``CNT_IN_STALL`` against the number
  of cycles in which the harness saw ``s_axis_tvalid`` high and
  ``s_axis_tready`` low;
- ``EVENT``, ``IRQ_ENABLE``, ``irq``, ``STATUS``, ``LAG_LIMIT``, ``RFI_SEED``
  and ``COMMIT_STATUS``, and ``BANK_EFF`` of every valid bank;
- ``IN_FIFO_LEVEL`` (must be 0) and ``IN_FIFO_HWM`` (must not exceed
  ``IN_FIFO_DEPTH``);
- ``BEAM_EXP_LO`` and ``BEAM_EXP_HI`` of every beam, read 4 cycles after the
  ``BEAM_SEL`` write (``fe_beam_sel`` checks the read that follows the write
  at once);
- every output record of a covered kind, in order;
- every byte of the three input rings from each beam's epoch to its newest
  sample, within the ring depth;
- the protocol error count of the memory model, which must be 0.

While the test runs, the harness also checks that no output of the reset list
is high during a hard reset and the two synchronizer cycles after it, that
``pready`` is always 1, that a word on ``m_axis`` is held until it is taken,
and that ``s_axis_tready`` stays low while a search reset runs. A design
assertion or a watchdog expiry (4,000,000 cycles unless ``+cycles=`` says
otherwise) ends the test as a failure at once.

Running a test
~~~~~~~~~~~~~~

You run one test with its name and seed::

   dv/tests/run_top.sh fe_normal 1

The script builds the harness with ``make -f dv/tb/tb.mk top_verif`` when a
source has changed and then runs the binary. You can also call the binary
directly:

.. list-table::
   :header-rows: 1

   * - Argument
     - Meaning
   * - ``+test=NAME``
     - the test to run (an unknown name lists the tests)
   * - ``+seed=N``
     - seed of the beamformer, the sink, the stream gaps and the memory model
   * - ``+cycles=N``
     - watchdog limit in cycles
   * - ``+verilator+rand+reset+2``
     - random initial state, always given by the runner

A test prints its progress with the cycle number and ends with ``PASS name``
or ``FAIL name``. The exit status is 0 for a pass, 1 for a failure and 2 when
the harness does not build.

FDMT at the top level
~~~~~~~~~~~~~~~~~~~~~

The ``fdmt_top_*`` tests check the FDMT subsystem inside ``mfrb_top`` behind
the real front end. A probe (``tb_fdmt_probe``) is bound into every
``mfrb_fdmt`` by ``dv/tb/tb_fdmt_bind.sv`` and reports, through DPI-C calls,
every reported row with its block fields, row index and 32 samples, every
``fdmt_ctrl_block_start`` and ``fdmt_ctrl_block_done`` strobe, each change of
epoch in ``rw_all_ring_state``, and the reads that clients 1 and 2 have
outstanding. A second probe (``tb_axi_read_probe``) is bound into ``mfrb_top``
and counts the AXI4 read bursts that fall between ``FDMT_BASE`` and
``PLANE_BASE``. The trial unit is not built yet, so the top takes every row at
once.

While the test runs, the harness copies each new sample of the front-end
model's ring image into a store per beam, pass and epoch. These are the bytes
that the end-of-test ring check compares with memory. At the end of the test
it waits for the front end to go idle and for the FDMT to have no block in
flight for 4,000 cycles. The expected blocks of each beam and pass then follow
from the store and the committed pass enables:

- each epoch starts at the block that holds its first sample, with ``first``
  set;
- a block is due once all its 32 samples are written;
- a block whose bank (chosen by the full-rate sample ``start << pass``)
  disables its pass is skipped, and the next enabled block has ``first`` set;
- a block's bank must be the one that the commits give for that sample.

The blocks that the design reported must appear in this order with the same
``first`` flag. Blocks at the end of an epoch that a resync ended may be
missing, because the scheduler moves to the new epoch at once, and their count
is printed. Every due block of the last epoch must have run. A block that was
in flight when the ring writer moved to a new epoch has no defined contents,
so its rows are not compared.

For every other block, the FDMT model in ``dv/model/fdmt/`` runs on the
``INPUT_OVERLAP + 32`` samples of the block, with zeros before the epoch, and
its rows must equal the reported rows in count, order, row index, ``last``
flag and every sample. A hard reset starts a new set of epochs and a fresh
model. Blocks reported before the reset are compared, and a block left
unfinished by the reset is dropped.

Each test prints two figures: the mean AXI4 read burst in the FDMT region, and
the mean and largest number of cycles from a block's start strobe to its done
strobe.

Test plan
---------

All tests run on the small configuration with fixed seeds. The test names are
those of ``make test``. Every test also runs the end-of-test checks above, so
the rings, counters and records of each test are compared with the model.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
     - Section checked
   * - ``fe_normal``
     - register reset values, ``pslverr`` outside the map, a write to a
       read-only register, 600 periods in every beam with per-beam mean and
       sigma, flagged spectra, valid gaps and back-to-back packets
     - *Interface specification*: Registers, Packet format; *Front-end
       processing*: Channel statistics, Normalization, Decimation
   * - ``fe_beam_sel``
     - ``BEAM_EXP_LO`` read in the APB access right after the ``BEAM_SEL``
       write, with beams at different positions
     - *Interface specification*: Registers
   * - ``fe_gaps``
     - gaps of 1, 60, 1,024 and 1,025 samples in single beams with
       ``LAG_LIMIT`` at 1,024, and jumps of 1,024 and 1,025 samples, with
       periods paced at 300 cycles so that the input stays within the search
       rate
     - *Interface specification*: Sequence rules, Lag fill, Missing samples
   * - ``fe_duplicates``
     - duplicates and spectra 1 to 3,000 samples old, inside and outside the
       window
     - *Interface specification*: Sequence rules
   * - ``fe_bad_headers``
     - ``tlast`` on the header, bad magic, version, beam and channel count,
       early and missing ``tlast``, header faults with a wrong length
     - *Interface specification*: Header checks
   * - ``fe_rfi_storm``
     - narrowband, broadband and zero-DM storms in every beam at once
     - *Front-end processing*: Channel statistics, Zero-DM subtraction
   * - ``fe_saturation``
     - input at 0 and 255, highest gain with clipping off
     - *Front-end processing*: Channel statistics, Normalization
   * - ``fe_masked_beam``
     - every channel masked by the static mask, unmasking, and a flat beam
       masked automatically
     - *Front-end processing*: Channel statistics
   * - ``fe_reconfig``
     - masks, clip and gain committed for future samples, two commits in a
       row, refusals of all three reasons, banks chosen per sample
     - *Interface specification*: Configuration sets; *Front-end processing*:
       Bank selection
   * - ``fe_commit_race``
     - ``COMMIT`` written in the cycle that takes the header of the next
       sample of the newest beam, with that sample as the effective one, so
       the commit must be accepted
     - *Interface specification*: Concurrent requests, Configuration sets
   * - ``fe_seq_corrupt``
     - one sequence number far ahead costs one spectrum, no resync, other
       beams unaffected
     - *Interface specification*: Sequence rules
   * - ``fe_restart``
     - the beamformer restarts from sequence 0 and every beam resynchronizes
       on its second packet
     - *Interface specification*: Sequence rules, Output stream
   * - ``fe_common_gap``
     - a gap of 1,000 samples in every beam with paced input, no stall on a
       full FIFO, high-water mark below the depth
     - *Interface specification*: Flow control and the input FIFO;
       *Front-end processing*: Ring writing
   * - ``fe_lag_fill``
     - ``LAG_LIMIT`` clamping, a silent beam filled up to its cap and lost,
       then resynchronized
     - *Interface specification*: Lag fill, Registers
   * - ``fe_hard_reset``
     - hard reset with a write burst open and a packet under way, APB access
       during reset, an APB write in the first cycle after release
     - *Interface specification*: Hard reset, Concurrent requests
   * - ``fe_search_reset``
     - search reset with a packet under way and a gap fill running, bank 0
       reloaded from the shadow set
     - *Interface specification*: Search reset
   * - ``fe_random_long``
     - random mix of gaps, duplicates, faults, RFI, flags, lag limits, jumps
       and commits with varying back-pressure, run with two seeds
     - all of the above
   * - ``fdmt_top_normal``
     - 600 periods in every beam, with valid gaps and then back to back, run
       through the FDMT with every block and row compared with the model
     - *FDMT formulation*; *FDMT engines*: Scheduling, Block reports
   * - ``fdmt_top_gaps``
     - silent gaps of 1, 60 and 1,024 samples and jumps of 1, 60 and 1,024
       samples, filled with zeros in the rings and run through the FDMT
     - *Interface specification*: Missing samples; *FDMT formulation*
   * - ``fdmt_top_resync``
     - one beam jumps 5,000 samples and another restarts from sample 100, so
       both start a new epoch with ``first`` set
     - *FDMT engines*: Scheduling, Resynchronization
   * - ``fdmt_top_pass_enable``
     - three commits disable pass 1, then passes 0 and 2, then enable every
       pass again, and the skipped blocks, ``first`` flags and banks are
       checked
     - *FDMT engines*: Scheduling; *Interface specification*: Configuration
       sets
   * - ``fdmt_top_hard_reset``
     - hard reset while the FDMT reader and the off-chip engine both have reads
       outstanding, an APB write in the first cycle after release, and traffic
       restarting inside the first block over stale ring and FDMT memory
     - *Interface specification*: Hard reset; *FDMT formulation*

   * - ``fe_commit_live``
     - 480 commits while spectra stream back to back, at every cycle position
       from the header on, including around bank retirements, with each
       decision and reason predicted from the ports, and commits at
       which two or three refusal reasons apply, which must report the
       lowest-numbered reason
     - *Interface specification*: Configuration sets
   * - ``search_normal``
     - noise and a few dispersed pulses in every beam, every candidate,
       trigger and completion record, every cut-out byte and the back-end
       counters compared with the model under random back-pressure and memory
       latency
     - *Back-end rules*; *Interface specification*: Output stream
   * - ``search_fidelity``
     - Gaussian noise and dispersed boxcar pulses smeared within each channel,
       random DM, width and arrival, ideal S/N 12 to 200 from
       ``dv/ref/snr_ideal.py``, misses listed, passes when 95 % of the pulses
       reach 80 % of the ideal
     - *Back-end rules*; use case 2 of the requirements
   * - ``search_straddle``
     - a pulse on the pass-0/pass-1 boundary, reported once
     - *Back-end rules*: Clustering
   * - ``search_wide``
     - pulses of 80 to 200 samples, found by the widest boxcars and pass 2
     - *Back-end rules*: Boxcar bank
   * - ``search_gap_sweep``
     - gaps of 1, 30, 60 and 200 samples inside pulse sweeps
     - *Interface specification*: Missing samples
   * - ``search_masked_beam``
     - a beam masked automatically, no record from it and no hang
     - *Back-end rules*: Row statistics
   * - ``search_storm_flood``
     - an RFI storm and a candidate flood in every beam with the output held
       for 200 periods, a time-order checker per beam and every drop and
       eviction counter compared with the model
     - *Back-end rules*: Cluster closing and release, Candidate queue
   * - ``search_trigger_latency``
     - the periods from each pulse's tail at the bottom of the band to its
       trigger on ``m_axis``, failing above 512
     - *Back-end rules*: Latency

The search tests pace the input at 300 cycles a period, which the search keeps
up with in the small configuration. Tests that are planned but not written yet
follow.

.. list-table::
   :header-rows: 1

   * - Planned test
     - What it will cover
     - Section checked
   * - ``top_noise_widths``
     - noise only at the top level, false candidates counted per boxcar width
       and compared with the Gaussian expectation after the scaling constants
     - *Back-end rules*: Boxcar scaling
   * - ``top_periodic_rfi``
     - an interferer every 50 samples that links every detection, a real pulse
       at another DM, the window limit and the time-order checker
     - *Back-end rules*: Cluster closing and release
   * - ``top_slot_release``
     - more triggers than cut-out slots with software holding a slot,
       refusals flagged and counted, no slot overwritten
     - *Interface specification*: DM-time plane and cut-out slots

Memory manager testbench
------------------------

The memory manager has a testbench of its own. A thin top
(``dv/unit/mm/mfrb_mm_tb.sv``) wraps ``mfrb_mm`` of the small configuration
and binds ``mfrb_mm_chk`` to it, and the primitive checkers are bound to its
FIFOs and RAMs. Verilator builds
it with ``--assert`` and ``--x-initial unique``, and every run starts with
``+verilator+rand+reset+2``. A C++ harness (``dv/unit/mm/mm_tb.cpp``) plays
the five clients and serves the AXI4 port from the shared memory model. The
harness was written from the client port contract, the *Memory manager*
section of the unit boundaries and the *Interface specification* (Bus use,
Resets, Concurrent requests), without the RTL.

AXI4 memory model
~~~~~~~~~~~~~~~~~

``dv/tb/axi_mem.h`` and ``dv/tb/axi_mem.cpp`` hold the memory model that every
testbench uses. It is called once a clock with the manager outputs sampled
before the edge and returns the subordinate outputs for the next cycle.
Storage is a hash map of 4 KiB pages, so any address of the 34-bit space can
be used.

.. list-table::
   :header-rows: 1

   * - Behaviour
     - Value
   * - read latency
     - uniform from ``read_latency_min`` to ``read_latency_max`` cycles after
       the AR handshake (80 to 160 by default)
   * - read order
     - bursts of different IDs in any order when ``out_of_order`` is set,
       otherwise in AR order; bursts of one ID in order; the beats of one
       burst are sent together and in order, with an idle cycle between beats
       3% of the time
   * - write response
     - at least 2 cycles after the last W beat; ``write_stall_percent`` of the
       bursts wait another 1 to ``max_write_stall`` cycles; responses of one
       ID in order, of different IDs in any order when ``out_of_order`` is set
   * - ready outputs
     - ``awready``, ``wready`` and ``arready`` are each low in 10% of the
       cycles, at random
   * - write data
     - stored when the B response is taken, so a read never sees a write
       before its response
   * - unwritten byte
     - the XOR of the five bytes of its address and ``0xA5``
   * - injected error
     - ``inject_read_error`` gives SLVERR on the next R beat that covers the
       address, ``inject_write_error`` on the next write burst that covers it;
       the data of a failed write burst is discarded
   * - reset
     - ``reset()`` drops every burst in flight and every pending response;
       memory contents and statistics stay

The model counts every violation of the rules below and keeps the first
message with its cycle:

- a valid dropped or its payload changed before the ready;
- a burst that is not INCR, not of size 6, longer than 16 beats, not aligned
  to a 64-byte beat, or crossing a 4 KiB boundary;
- ``wlast`` missing on the last beat or set on another;
- a W beat without an address accepted before it or at the same edge;
- a 65th outstanding read, or an ``arid`` reused while a read with that ID is
  outstanding.

Clients and checks
~~~~~~~~~~~~~~~~~~

Each client owns a region of 4,096 beats, and all clients also read a shared
region of 1,024 beats that nothing writes. Part of every region is loaded with
random data before the test. A client never reads a beat that has a write in
flight and never writes a beat that has a read or a write in flight, so every
expected value is known when the request is taken. Reads are 1 to 256 beats at
random addresses. Writes come in runs of consecutive beats with random data,
partial strobes on 20% of the beats and a mark at most run ends and at random
inside runs. A client takes read data at once, as the contract requires.

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - read data
     - every beat in request order, with the bytes of the memory image, ``last``
       on the final beat of the request and ``err`` exactly on an injected beat
   * - write completion
     - one ``mm_cli_wr_done`` for each marked beat, in order; when it comes,
       every byte of its group is already in memory;
       ``mm_cli_wr_done_err`` exactly on the group with an injected error
   * - bursts
     - a read burst stays inside one client region, a write burst uses the
       ``awid`` of the client that owns its region
   * - counts
     - AXI read beats equal requested beats, AXI write beats equal the beats
       taken from the clients, ``mm_ctrl_rd_err`` and ``mm_ctrl_wr_err``
       pulse once for each failed beat or burst
   * - status
     - ``idle`` is never high for 3 cycles in a row while a burst is open on
       the port, and it is high at the end of the test
   * - reset
     - while ``rst_n`` is low, every AXI valid and ready output and every
       client ready, read valid and completion is low
   * - watchdog
     - the test fails when a client waits for 20,000 cycles with no transfer
       on the client port
   * - assertions
     - a failed design assertion fails the test

Tests
~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - Traffic
     - Pass condition beyond the checks above
   * - ``random``
     - 60,000 cycles, every client reading and writing at a random rate,
       random weights
     - none
   * - ``outstanding``
     - single-beat reads from four clients for 20,000 cycles
     - 64 reads outstanding at some point
   * - ``bursts``
     - reads of 16 to 256 beats and back-to-back write runs of 16 to 128 beats
     - mean read burst of at least 8 beats, and no more read bursts than a
       split at 16-beat boundaries gives
   * - ``share``
     - reader, FDMT, trial and cut-out clients keep both channels full, the
       ring writer writes in 10% of the cycles, default weights
     - in each of 12 windows of 4,096 cycles, after 4,096 cycles of warm-up,
       the cut-out client gets at least one read beat and one write beat per
       19.2 cycles (2 GB/s at 600 MHz)
   * - ``halt``
     - four halts in random traffic; clients close their open group with a
       marked beat and start nothing new
     - ``idle`` within 64 cycles of the last response, counts zero, and no
       AXI request during 500 halted cycles
   * - ``error``
     - random traffic with a read and a write error armed every 1,500 cycles
     - every injected error reaches its client
   * - ``reset``
     - three hard resets, each with reads outstanding and a write burst half
       sent, then a read and a write from every client in the first cycle
       after the release
     - traffic after each reset passes every check

Live ring writes have strict priority, so in ``share`` the ring writer is
limited to a tenth of the port. Gap-fill writes rank below the cut-out DMA's
credit, and ``fill`` checks the DMA's share over a 2,048-sample fill with
every other client busy: it fails below 0.052 beats a cycle in either
direction or when a live beat waits more than 512 cycles.

Running a test
~~~~~~~~~~~~~~

You run one test with its name and seed::

   dv/unit/mm/run.sh random 1

The script builds into ``build/mm_verif`` when a source has changed and runs
the binary with ``+test=NAME``, ``+seed=N``, ``+verilator+seed+N`` and
``+verilator+rand+reset+2``. A test prints its progress and ends with a
``PASS mm_NAME`` or ``FAIL mm_NAME`` line that carries the measured figures.
The exit status is 0 for a pass, 1 for a failure and 2 when the testbench
does not build.

Results
~~~~~~~

Every test passed with seeds 1 and 2. The figures of seed 1 are below.

.. list-table::
   :header-rows: 1

   * - Test
     - Measured
     - Required
   * - ``outstanding``
     - 64 reads outstanding
     - 64
   * - ``bursts``
     - mean read burst 14.42 beats (2,880 bursts, 2,849 with the fewest
       possible splits)
     - at least 8
   * - ``random``
     - mean read burst 14.00 beats, mean write burst 2.75 beats
     - none
   * - ``share``
     - cut-out at least 0.0608 read and 0.0696 write beats a cycle in every
       window
     - 0.0521 (one beat per 19.2 cycles)
   * - ``halt``
     - ``idle`` 1 cycle after the last response
     - 64 cycles
   * - ``error``
     - 26 read and 39 write errors injected, each seen once by its client
     - all
   * - ``reset``
     - 3 resets with 15 to 25 reads outstanding and 1 to 13 beats of a
       write burst sent
     - traffic correct after each

FDMT testbench
--------------

The FDMT subsystem has a testbench of its own. A thin top
(``dv/unit/fdmt/mfrb_fdmt_tb.sv``) connects ``mfrb_fdmt`` of the small
configuration to clients 1 and 2 of ``mfrb_mm``, ties off the other clients and
splits the row and block records into plain ports. The checkers of the memory
manager, the FDMT units and the primitives are bound as in ``rtl/chk/``.
Verilator builds it with ``--assert``, ``--x-initial unique`` and
``--x-assign unique``, and every run starts with ``+verilator+rand+reset+2``. A
C++ harness (``dv/unit/fdmt/fdmt_tb.cpp``) plays the ring writer and the
control unit, takes the reported rows and serves the AXI4 port from the shared
memory model with a read latency of 80 to 160 cycles and 20% of the write
responses stalled. The harness and the model were written from the *FDMT
formulation*, the *Interface specification* and the FDMT unit boundary, without
the RTL.

FDMT model
~~~~~~~~~~

The model in ``dv/model/fdmt/`` builds every table from the *FDMT formulation*
alone: split ratios, needed rows, term counts, lag windows, widths, shifts,
scales, code scales, bounds, the history layout and the ring geometry. It runs
one block at a time for each beam and pass. Iteration 0 uses the
``INPUT_OVERLAP`` spectra before the block, the on-chip iterations read the
exact tail of the previous block, and the off-chip iterations pass every high
half through the companded code and read older samples from ring slots that
the model writes exactly as the design must (slot ``b mod RING_DEPTH``, rows
paired into beats, an odd row count padded with zeros). History and ring slots
not written since the last block with ``first`` set read as zero.

``dv/model/fdmt/check_model.py`` cross-checks the model before any RTL is
involved. It compares all 61 constants of each generated table package with
the model's own tables, and it runs the model over streams of noise,
full-scale random input and bright stretches, and over full-configuration pass
0 with noise and with a long full-scale stretch. The rows must equal
the rounded recursion of the NumPy reference word for word and stay within the
rounding bound of the track sums.

Ring writer and control
~~~~~~~~~~~~~~~~~~~~~~~

The harness writes the input rings by backdoor, at the addresses of the
*Interface specification*, section Input rings, with the reset bases of the
memory registers. Each beam advances its full-rate position by 1 to 40 samples
at random moments (up to 128 in every cycle in ``throughput``). Pass 1 and
pass 2 advance with it (``floor(w / 2)`` and ``floor(w / 4)``), ``durable``
follows the write, and ``valid_from`` is ``max(epoch, w - depth)``. The writer
never runs more than 12 blocks (24 in ``throughput``) ahead of the oldest
unfinished block, and it never lets ``valid_from`` pass a sample that a pending
block still needs, except in the ``overrun`` test. Samples are noise at the
normalized level with stretches of full-scale random values and of saturated
input values of both signs, so that codes leave the linear range.

After reset the harness commits bank 0 with every pass enabled and effective
sample 0, as the control unit does. Further commits are made before any sample
at or above their effective sample is written, so the bank of every block is
known when the block becomes durable.

The harness schedules blocks as the unit boundary states. A block is due once
``durable`` covers its 32 samples. The first block of an epoch is the block
that contains the epoch, and it has ``first`` set. A block whose bank disables
its pass is skipped, and the next enabled block of that pass has ``first`` set.
Input samples before the epoch or below ``valid_from`` are zero, and the model
runs each due block at once.

Checks
~~~~~~

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - rows
     - every row, in order per beam and pass, with the block fields, the
       unified trial index, ``last`` on the final row and all 32 samples equal
       to the model
   * - row stream
     - a row is held while ``trl_fdmt_ready`` is low
   * - block strobes
     - one start and one done per enabled block, in order, one block at a time
       per beam and pass, done only after the block's last row has been taken
   * - ring contents
     - at each done, every byte of the slot that the block wrote, in the
       memory model, equals the model's slot
   * - ring addresses
     - every client-2 beat lies in a ring of the running block of its beam and
       pass, a write in slot ``b mod RING_DEPTH``, a read in a slot of a tile
       lag of one of the two rows of its beat, no beat read twice in a block
   * - ring beats
     - write beats per block equal the *FDMT formulation* figure; read beats
       equal it once every tile lag reaches back to the block with ``first``
       set, and do not exceed it before
   * - read bursts
     - the AXI4 read bursts of the FDMT region average at least 8 beats and
       carry exactly the beats that client 2 requested
   * - completions
     - one write completion for every marked beat, none with an error
   * - oldest samples
     - ``rd_rw_oldest``, when valid, is never newer than the next unstarted
       block's start minus ``INPUT_OVERLAP``, and ``fdmt_ctrl_oldest_seq`` is
       never newer than the first sample of any pending block or of the next
       enabled block in full-rate units (16 cycles after a beam starts)
   * - end of test
     - every due block finished, ``fdmt_ctrl_idle`` high, no AXI4 protocol error
   * - watchdog
     - the test fails after 200,000 cycles without a row or a block strobe
       while work is pending
   * - assertions
     - a failed design or checker assertion fails the test

Tests
~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``basic``
     - beam 0 from epoch 0, 48 pass-0 blocks, and a dump of its pass-0 input
       and rows for ``dv/unit/fdmt/check_track.py``
   * - ``stream``
     - four beams started at unaligned epochs near the wrap of the pass-0
       input ring, with sequence numbers above 2^42, 160 to 172 pass-0
       blocks each, so that every FDMT ring and every input ring wraps
   * - ``passes``
     - pass 1 disabled, then pass 0 disabled and pass 1 enabled again, then
       every pass enabled, by three commits, in four beams
   * - ``restart``
     - every beam restarted at new unaligned epochs 1,025 to 4,024 samples
       after its last sample, three times
   * - ``overrun``
     - after 24 blocks, two beams written more than one ring depth ahead in
       pass 1 and pass 2, so that their next blocks read samples below
       ``valid_from``
   * - ``throughput``
     - four beams written as fast as the blocks retire

``dv/unit/fdmt/check_track.py`` reads the dump of ``basic`` and compares every
pass-0 row with the NumPy reference: the rounded recursion word for word, and
the brute-force track sum of each row within its rounding bound, evaluated
from exact sums as the *FDMT formulation* describes.

Running a test
~~~~~~~~~~~~~~

You run one test with its name and seed::

   dv/unit/fdmt/run.sh stream 1

The script takes the FDMT, memory-manager and primitive files from
``rtl/small.f`` and the checkers from ``rtl/chk.f``, builds into
``build/fdmt_verif`` when needed and runs the binary with ``+test=NAME`` and
``+seed=N``. A further argument ``+cycles=N`` sets the cycle limit. A test
prints its progress and ends with a ``PASS fdmt_NAME`` or ``FAIL fdmt_NAME``
line with its figures: cycles, blocks, skipped blocks, rows, cycles with
``fdmt_ctrl_idle`` low, those cycles per block and the mean read burst. A
``cases`` line before it counts the first blocks (with input data before the
block, and with the epoch inside the block), the blocks with samples below
``valid_from``, the blocks across an input-ring wrap, the blocks with codes
beyond the linear range and the saturated codes. The
start and done cycle, the latency and the ring beats of every block are written
to ``build/fdmt_verif/NAME_SEED_blocks.txt``. You check the pass-0 dump with::

   python3 dv/unit/fdmt/check_track.py build/fdmt_verif/basic_1

The model check needs no RTL and takes about 15 seconds::

   python3 dv/model/fdmt/check_model.py --full-rows

Results
~~~~~~~

``check_model.py --full-rows`` found the 61 constants of both table packages
equal to the model's tables. The model's rows equalled the rounded NumPy
recursion word for word on all nine small-configuration streams and on two
streams of 66 blocks of full-configuration pass 0, one of noise and one at full
scale over half its length, which saturated 1,697,441 codes. Every checked
track sum was within its bound. With noise alone the largest error was 12
(pass 0) and 18 (pass 2) against linear bounds of 12 and 20, and 142 on the
sampled full-configuration rows against 376.

Every test was run with seeds 1 and 2. Every test except ``passes`` passed
with both. ``passes`` fails with both seeds on ``fdmt_ctrl_oldest_seq``, which
was 4,480 for 3 cycles, 17 cycles after four beams had started at epochs 4,096
to 4,696, while the block at 4,096 was still pending. Its rows, strobes and
ring beats all matched. ``mfrb_fdmt_off_chk`` did not elaborate with
``mfrb_fdmt_off`` and was left out of these runs. The figures of seed 1 are
below. Latency is the time from a block's start strobe to its done strobe, and
busy cycles per block are the cycles with ``fdmt_ctrl_idle`` low divided by
the blocks.

.. list-table::
   :header-rows: 1

   * - Test
     - Blocks (skipped)
     - Mean latency, pass 0/1/2
     - Busy cycles per block
     - Mean read burst
   * - ``basic``
     - 84
     - 1,109 / 1,207 / 1,465
     - 636
     - 9.49
   * - ``stream``
     - 1,152
     - 2,590 / 2,682 / 2,965
     - 385
     - 9.41
   * - ``passes``
     - 562 (160)
     - 2,595 / 2,941 / 2,887
     - 387
     - 9.44
   * - ``restart``
     - 544
     - 2,171 / 2,633 / 2,734
     - 404
     - 9.51
   * - ``overrun``
     - 1,190
     - 2,095 / 2,306 / 2,590
     - 397
     - 9.42
   * - ``throughput``
     - 896
     - 2,589 / 2,826 / 3,068
     - 381
     - 9.42

In every test, each block once past its deepest tile lag read exactly 77 ring
beats in pass 0 and 65 in passes 1 and 2, and every block wrote 56 and 46, as
the *FDMT formulation* gives. ``check_track.py`` found the 128 pass-0 rows of
``basic`` equal to the NumPy recursion over 1,536 samples, with a largest
track-sum error of 251 (seed 1) and 256 (seed 2), within the per-row bounds and
the full bound of 512.

Two cases cannot be reached in the small configuration. No ring row there
spans three tile slots (183 rows span one and 109 span two), and no code
saturates, because no high row of the small configuration can reach 2,016
code steps. Both cases are covered only by the model check of the full
configuration, which has 46 rows with three tile slots, and not by the RTL.

Back-end testbench
------------------

The back end has a testbench of its own. A thin top
(``dv/unit/be/mfrb_be_tb.sv``) connects ``mfrb_trial``, ``mfrb_cluster``,
``mfrb_cq``, ``mfrb_cutout`` and ``mfrb_out`` of the small configuration to
clients 3 and 4 of ``mfrb_mm`` and ties off the other clients and the resync
input. It builds the commit, bank table, memory registers and pass-0 ring state
from plain ports, and it brings the detection stream between the trial and
cluster units out for checking. Verilator builds it with ``--assert``,
``--x-initial unique`` and ``--x-assign unique``, and every run starts with
``+verilator+rand+reset+2``. A C++ harness (``dv/unit/be/be_tb.cpp``) plays
the FDMT subsystem, the ring writer and the control unit, takes ``m_axis`` with
back-pressure and serves the AXI4 port from the shared memory model. The
harness and the model were written from *Back-end rules*, *Interface
specification* and *FDMT formulation*, without the RTL.

Back-end model
~~~~~~~~~~~~~~

The model in ``dv/model/be/`` takes the reported rows of each block in the
order the blocks reach the back end. It keeps the row statistics with their
group valid bits, normalizes to S/N, compands into the four plane slots of each
beam and trial, runs the boxcar bank and picks one detection per row block. It
then runs the cluster table of the beam with the floor, eviction, watermark,
window limit, flush and release order, the two rate windows, the cut-out
admission with its finish time and slot count, and it forms every candidate,
trigger and cut-out record. It builds ``BOX_SCALE`` itself from the delay split
of *FDMT formulation*, with integer arithmetic for the rounding. Records that
the queues may drop when full are listed all the same, and the harness accounts
for them through the drop counters.

``dv/model/be/be_sky.cpp`` makes the stimulus. In filterbank mode a beam has
Gaussian spectra at the normalized level (sigma 3.75) with dispersed pulses
placed by the channel offsets of the pulse injector, pass 1 and pass 2 are
decimated as the front end does, and each reported row is the exact track sum
of its delay. In row mode the rows are independent Gaussian words with the
noise of a track sum, and a pulse is a boxcar in one row. A masked beam has
zero rows. The pass-0 spectra are also what the harness writes to the history
ring.

``dv/unit/be/run.sh model 1`` runs the self-checks of the model, which need no
RTL:

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - scaling table
     - width 0 is 32,768, and the figures of the table "Range of the scaling
       constants" are met in both configurations; every ``n_c`` of 1 gives
       ``1 / sqrt(W)``; ``V(1) = NUM_CHANNELS + d``; the deepest
       iteration-0 row is 3
   * - code
     - every code round-trips, levels from -2,200 to 2,200 are within half a
       step, and saturation is at 1,984
   * - reciprocal and gain
     - ``m * Rc`` within ``m / 2`` of 65,536, ``SNR_GAIN`` is 817
   * - spans
     - the longest span is 896 samples (small) and 8,576 (full), with their
       costs
   * - watermark
     - between ``E - 127`` and ``E + 1``
   * - noise
     - after 2,048 samples ``S`` is 0.76 to 0.84 sigma, the boxcar S/N has a
       noise sigma of 0.8 to 1.2 in every width, and no detection is raised
   * - masked beam
     - ``S = SCALE_FLOOR``, ``M = 0``, no detection
   * - pass boundary
     - a pulse at trial ``D - 1`` is one candidate with passes 0 and 1
   * - pulses
     - widths 1 to 64 and S/N 12 to 200 give a candidate at 0.6 to 1.2 of the
       target S/N

``dv/unit/be/run.sh tables 1`` compares ``BOX_SCALE`` of both configurations
with the model.

Harness
~~~~~~~

The harness feeds blocks as the FDMT scheduler does. Each beam starts at its
epoch with ``first`` set on the first block of every pass, the passes of a beam
go in key order, and the next beam is chosen at random. The model runs each
block when it is queued. Rows are offered with a gap in 10% of the cycles, and
``m_axis_tready`` is high in 70% of the cycles unless a test holds it low.
After reset the harness commits bank 0 with the test's settings, as the
control unit does.

The ring writer is played for the pass-0 ring. ``durable`` runs 256 samples
ahead of the newest block fed and covers every span still to be copied, the
harness writes the spectra below it into the memory model by backdoor, and
``valid_from`` is ``max(epoch, durable - HIST_DEPTH)``. ``durable`` never
passes a pending span's first sample plus ``HIST_DEPTH``, so a cut-out is
never overtaken. ``CUTOUT_RELEASE`` changes only while the back end is idle,
so the slot rule follows from the block order.

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - detection stream
     - every detection and block-end marker in order, with beam, pass, trial,
       width, time, S/N, ``trig_thresh``, block key, ``first`` and block
       settings equal to the model
   * - plane
     - at the done strobe of a block, the plane slot of the block before it;
       at the end, every slot that no later block overwrote; every byte equal
       to the model
   * - candidates and triggers
     - every field of every record equal to the next model record of its beam;
       a skipped model record counts as a queue-full drop
   * - cut-out completions
     - in admission order, every field equal to the model, status 0, and every
       slot byte equal to the ring (zero before the epoch)
   * - order
     - candidate peaks of a beam never decrease, and a trigger leaves before
       the candidate of its cluster
   * - event strobes
     - block done, evict, late drop, candidate, trigger, both rate drops,
       refused, done and incomplete equal to the model; both full drops equal
       to the records skipped; ``CUTOUT_FILL`` equal to the model
   * - watchdog
     - the test fails after 200,000 cycles without a row, a detection, an
       output word, an event or a memory transfer while work is pending
   * - assertions
     - a failed design assertion fails the test

Tests
~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Pass condition beyond the checks above
   * - ``noise``
     - four beams of filterbank noise from unaligned epochs, 4,608 samples
     - no more candidates from the epoch on than the Gaussian false-alarm
       expectation that the test prints, boxcar noise sigma 0.8 to 1.2 in
       every width
   * - ``pulses``
     - ten dispersed pulses, smeared across each channel, in beams 0 and 1,
       and ten single-row pulses in beams 2 and 3 in FDMT-correlated noise,
       widths 1 to 64, ideal S/N 12 to 200 computed from the stimulus
     - at least 95 % of the pulses reach 0.8 of their ideal S/N, none above
       1.25
   * - ``cutout_wait``
     - a span whose samples stop becoming durable, and a beam that restarts
       after admission
     - completion status 2 after ``CUT_WAIT_CYCLES`` without progress, with
       zeros after the last sample read, and status 1 with zeros after the
       restart
   * - ``straddle``
     - pulses at trials ``D - 1`` and ``D``
     - exactly one candidate spans trials ``D - 1`` and ``D``, with passes 0
       and 1
   * - ``wide``
     - a pulse of 200 samples at trial 60
     - the brightest candidate near the pulse has a peak width above 64
       samples and a pass-2 member
   * - ``masked``
     - beam 1 all zero, pulses in every beam
     - no detection in beam 1
   * - ``flood``
     - spikes of S/N 9 to 24 in every other trial of every beam, links of 0,
       no rate limit, 16 slots; the output is held while 200 sample periods
       of the flood are processed
     - the candidate queue overflows
   * - ``cutout``
     - bright pulses in beam 0 with 4 slots of 4 pages, released once the
       slots are full; a beam-1 pulse whose trigger is owed when the beam
       restarts 15,000 samples later; trigger limit 7
     - admissions, truncated spans, zeros before the epoch, slot refusals,
       time refusals and rate drops all occur

Running a test
~~~~~~~~~~~~~~

You run one test with its name and seed::

   dv/unit/be/run.sh noise 1

The script takes the back-end, output, memory-manager and primitive files from
``rtl/small.f`` with the boxcar table package, adds back-end files that the
list does not name yet, binds the checkers of ``rtl/chk.f``, builds into
``build/be_verif`` and runs the binary with ``+test=NAME`` and ``+seed=N``.
``+cycles=N`` sets the cycle limit and ``+trace`` prints every AXI4 burst and
block done strobe. A test prints its progress and ends with a ``PASS be_NAME``
or ``FAIL be_NAME`` line with its figures.

Results
~~~~~~~

Every test was run with seed 1. In every test the design equalled the model in
every detection, record, plane byte, slot byte and event count. One test fails
on its own pass condition.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Figures
   * - ``model``
     - pass
     - ``S`` at 0.78 sigma, boxcar noise sigma 1.05 (width 1) to 0.85
       (width 64)
   * - ``tables``
     - pass
     - ``BOX_SCALE`` of both configurations equals the model
   * - ``noise``
     - pass
     - 1,000 blocks, no detection, Gaussian expectation 2.3e-8 over 3.7e7
       boxcar values, boxcar noise sigma 0.97 to 1.00
   * - ``pulses``
     - fail
     - 15 of 20 pulses at 80 % of their ideal S/N, misses at 62 to 78 %, one
       single-row pulse at 1.26 of its ideal
   * - ``straddle``
     - pass
     - one candidate with passes 0 and 1 in each beam
   * - ``wide``
     - pass
     - peak width code 15 in pass 2, two candidates
   * - ``masked``
     - pass
     - no detection in beam 1
   * - ``flood``
     - pass
     - output held 80,546 cycles, 1,153 candidate and 1,060 trigger full
       drops, 1,485 evictions, 1,890 late drops, 1,319 slot refusals
   * - ``cutout``
     - pass
     - 6 admitted (1 truncated), 1 refused by the slot rule, 1 by the time
       rule, 3 rate drops
   * - ``cutout_wait``
     - pass
     - status 2 after the wait without progress and status 1 after a restart,
       slot bytes and the timeout event as the model gives

Note that a row group reports only after its longest track lies after the
epoch and one warm-up block has followed its seed, so noise alone raises no
detection. The misses of ``pulses`` are listed in the known issues. A
bright pulse also leaves candidates at distant trials, because its smeared
response there arrives after the time link of the main cluster has closed.

Corner-case testbenches
-----------------------

Four small test groups cover behaviour that the unit testbenches do not reach.
They are listed in ``dv/unit/mutkill/tests.list``, which ``make test`` reads
after ``dv/tests/tests.list``. The simulations are SystemVerilog testbenches
built with ``verilator --binary`` by ``dv/unit/mutkill/run.sh``, which you call
with a test name and a seed, like the other runners. The build goes to
``build/mutkill`` unless ``MUTKILL_VERIF_DIR`` names another folder.

.. list-table::
   :header-rows: 1

   * - Group
     - Unit
     - Pass condition
   * - ``mm_corner_arb_turn``
     - ``mfrb_mm_arb``
     - with clients 1 to 3 requesting in every cycle, each client's share of
       the granted beats equals its weight over the sum of the weights, within
       two turns of 64 beats, for equal weights and for weights 1:2:4, with
       1-beat and 16-beat bursts
   * - ``mm_corner_wr_done_reset``
     - ``mfrb_mm_wr_done``
     - a failed write reaches its client and ``wr_err``, and after a hard reset
       with a failed response still in the response register no completion,
       ``wr_err`` or ``busy`` appears for 32 cycles
   * - ``ctrl_corner_bank_retire``
     - ``mfrb_ctrl``
     - bank 0 stays valid while one live beam is still before the effective
       sequence number of the newer set, and is freed once every live beam has
       passed it, with the laggard as the first, a middle or the last beam
   * - ``formal_ring_overrun``
     - ``mfrb_ring_track``
     - proof below

Formal proofs
-------------

Each proof has a folder in ``dv/formal`` with its harness and ``.sby`` file,
and you run it with::

   bash dv/formal/run_sby.sh ring_overrun

The script writes to ``build/formal`` unless ``FORMAL_VERIF_DIR`` names another
folder, runs up to ``SBY_JOBS`` tasks at once (2 by default), prints every
task's result and its time, and ends with ``PASS name`` or ``FAIL name``. The
exit status is 1 when a property fails and 2 when the proof does not run.

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit
     - Engine
     - Properties
   * - ``mm_rd_tracker``
     - ``mfrb_mm_rd_tracker``
     - ``abc pdr``
     - read ID bookkeeping of the memory manager
   * - ``ring_ptr``
     - ``mfrb_ring_track``
     - ``abc bmc3``, 12 cycles
     - ``durable`` stays below every incomplete sample, ``durable`` and
       ``valid_from`` never pass the written position or move back within an
       epoch, and a slot being written holds a sample below ``valid_from``
   * - ``ring_overrun``
     - ``mfrb_ring_track``
     - ``abc pdr``, cover with ``smtbmc``
     - ``trk_overrun`` pulses exactly once for every raise of ``valid_from``
       that passes the oldest sample a reader still needs
   * - ``fdmt_ring``
     - ``mfrb_fdmt_off_slot``
     - ``abc pdr``, passes 0 and 1
     - see *FDMT engines*, section Checks

The ``ring_overrun`` harness drives every input of the tracker freely. It
assumes only that a resynchronization and an issued write never fall in one
cycle, which the packer guarantees by resynchronizing only when nothing is in
flight.

Mutants
-------

A mutant is a copy of the RTL with one line changed. The table
``dv/mutants/mutants.csv`` holds one row per mutant with its unit, its class
(control or data), the file and line, the fault operator, the old and the new
line, the test group that must fail on it, a status and, for a waived row, the
reason. You add rows with the draw command of ``dv/mutants/mfrb_mutants.py``,
which picks lines with ``shuf`` from a fixed random stream, half of them in
control logic::

   python3 dv/mutants/mfrb_mutants.py draw --unit trial --test be_straddle --count 4 --seed 1

Rows are only ever added. A row leaves the table only when its mutant does not
build or its line is gone. A line still counts as present when only its
spacing has changed.

Running the mutants
~~~~~~~~~~~~~~~~~~~

``make mutants`` first checks that every row still finds its line and its
test, and then runs the rows. ``MUTANT_UNITS`` (comma-separated) limits the
run to some units, ``MUTANT_JOBS`` sets how many run at once (2 by default)
and ``MUTANT_TIMEOUT`` is the limit in seconds for one row (1,200 by default).

Rows whose tests use the same script share one build. The script copies the
tree once for the group, places every mutant of the group behind a selector
(``if (mfrb_mutant == 7) <new> else <old>``, or the same choice as a
conditional expression) and declares the selector in each changed module,
where an initial block reads it from the file ``mfrb_mutant.sel`` in the
working folder. It then runs the group's first test once with no mutant
selected, with a limit of one hour because it includes the build. When that
run passes, every row runs in its own folder of links to the shared copy, with
its number in ``mfrb_mutant.sel``, so the testbench is built only once for the
group. When it fails, the group falls back to one copy and one build a row. Proof rows always get their own copy, because the proof
reads the RTL itself. Every build goes through ccache where it is installed,
and the copies share the cache of the unmutated build.

.. list-table::
   :header-rows: 1

   * - Verdict
     - Meaning
   * - killed
     - the test exited with a failure, including a cycle-watchdog failure
   * - survived
     - the test passed
   * - build error
     - the test exited with status 2, which is never a kill
   * - timeout
     - the row ran past ``MUTANT_TIMEOUT``, which is never a kill
   * - line gone
     - the row's line is no longer in its file
   * - equivalent
     - a waived row whose equivalence proof passed

``make mutants`` fails unless every row run is killed or is a waived row
proven equivalent. At most two rows may be waived. A waived row must carry its
reason in the table and an eqy script ``dv/mutants/equiv/<id>.eqy``, which the
run fills in with the paths of the tree and of a copy of the mutated file.

Results
~~~~~~~

The table holds 35 rows. M005 and M025 left it because they do not build, and
M021 because its line is gone. M031 to M038 are drawn for the trial,
clustering, candidate-queue and cut-out units and have not been run yet. The
five rows that the first run left alive are settled as follows.

.. list-table::
   :header-rows: 1

   * - Row
     - Change
     - Settled by
   * - M002
     - reset value of ``b_valid_q`` in ``mfrb_mm_wr_done`` set to 1
     - killed by ``mm_corner_wr_done_reset``
   * - M004
     - round-robin turn of ``mfrb_mm_arb`` held at 0
     - killed by ``mm_corner_arb_turn``
   * - M006
     - oldest position of the last beam in the sweep of ``mfrb_ctrl`` set to 0
     - killed by ``ctrl_corner_bank_retire``
   * - M013
     - ``overrun_q`` of ``mfrb_ring_track`` held at 0
     - killed by ``formal_ring_overrun``
   * - M022
     - reset value of ``s2_first_q`` in ``mfrb_fdmt_sched`` set to 1
     - waived as equivalent

Run with shared builds, every row of the memory manager (M001 to M004),
control (M006), the front end (M007 to M016) and the FDMT engines (M017 to
M020) was killed, and the eqy proof of M022 passed. M012 and M014 were killed
by the cycle watchdog.

M022 cannot be seen from outside. ``s2_first_q`` is read only into
``s3_first_q``, which loads it only when ``s2_valid_q`` is set, and
``s2_valid_q`` is set only in the cycle after ``s1_valid_q`` has loaded
``s2_first_q``. Its eqy script keeps these three flops inside one partition,
so that the sequential proof sees that rule.

Continuous integration
----------------------

CI runs ``bash .ci/run`` from the repository root. The script installs what is
missing (make, coreutils, g++, Python 3 with NumPy and pytest, util-linux and
ccache), requires Verilator, slang, Yosys and Verible on the machine, and then
runs the stages below. Every Verilator build of the run shares one ccache in
``build/ccache``.

.. list-table::
   :header-rows: 1

   * - Stage
     - Command
     - Runs
   * - lint
     - ``make -j 2 lint``
     - the five lint targets, two at a time
   * - elaboration
     - ``make -j 2 elab``
     - both builds side by side, in the background from the start, with its
       log in ``build/ci/elab.log``
   * - tests
     - ``make test``
     - every test group, half as many at once as the machine has cores, proofs
       first
   * - mutants
     - ``make mutants``
     - the rows of the memory manager, control, front-end and FDMT units, two
       at a time, after lint, elaboration and tests have passed

The script prints the time of every stage and the ccache hit count. Yosys
spends most of the elaboration in the ``check`` pass on the flattened design,
which is why elaboration runs beside the tests rather than before them.
