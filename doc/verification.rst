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
stalls 20% of write responses by up to 64 cycles. A test can instead draw
every write response latency from a range (``AxiMem::set_write_latency``) and
keep ``m_axi_bvalid`` low over windows of cycles counted from power-on
(``AxiMem::hold_write_responses``).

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
gap in the expected sequence exactly when ``CNT_RESYNC_DROP`` counts it. The
``RESYNC_DROP`` event is not predicted for the same reason, and a test that
drops resync records checks the bit and clears it. A read beat or write
response other than OKAY that the block takes at the memory port is counted by
the model in ``CNT_MEM_ERR`` and raises ``MEM_ERR``.

End-of-test checks
~~~~~~~~~~~~~~~~~~

Every test ends the same way. The harness drains the input stream, polls
``STATUS`` until bits 1, 4 and 5 (memory manager, front end and search idle)
have been set on every read for 64 cycles, lets queued records out with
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

The idle bits must hold for a while because bit 5 does not count a cut-out
that waits in the DMA's queue. Such a cut-out leaves the bit set for a few
cycles before its first read, and a single read in those cycles would let the
comparison start while the copy still runs.

At power-on the harness holds ``rst_n`` low through two clock edges with
assertions off before it looks at any output. Verilator applies an
asynchronous reset only on an edge of the reset net, and a synchronized reset
that starts low from the random initial state never falls, so its flops would
keep random values until the first clock edge.

While the test runs, the harness also checks that no output of the reset list
is high during a hard reset and the two synchronizer cycles after it, that
``pready`` is always 1, that a word on ``m_axis`` is held until it is taken,
and that ``s_axis_tready`` is low at a packet boundary in every cycle after
one in which ``CONTROL.SEARCH_RESET`` is 1. A probe (``tb_ctrl_probe``) bound
into ``mfrb_ctrl`` reports every change of that bit, so this check does not
depend on when the test reads ``CONTROL``. A design assertion, a watchdog
expiry (4,000,000 cycles unless ``+cycles=`` says otherwise), a wait of the
test that runs out, or 200,000 cycles without a transfer on any port (unless
``+stall_cycles=`` says otherwise) ends the test as a failure at once.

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

Runs on other seeds
~~~~~~~~~~~~~~~~~~~

The groups of ``make test`` run the top-level tests on seed 1, apart from
``fe_random_long_2``, ``fe_normal_seed_5``, ``fdmt_bresp_stall`` (seed 5) and
``fdmt_bresp_stall_random`` (seed 2). The seed sets the beamformer's
noise, the sink's back-pressure, the stream gaps and the memory model, so
another seed plays the same test against other data and other timing. You
give the seed as the second argument of the runner::

   dv/tests/run_top.sh search_normal 2

The table gives the ``search_*`` and ``uc_*`` tests on seeds 2 to 4. Seeds 2
and 3 ran on an earlier tree, two at a time on a shared machine, and a test
marked not run there had not been reached when that sweep was stopped for
lack of machine time. The ``uc_cutout_*``, ``uc_release_first_cycle``,
``uc_gap_passes_off``, ``uc_restart_backward`` and ``uc_interferer`` tests
were not part of that sweep. The ``uc_output_priority``, ``uc_mem_errors``,
``uc_reset_held_record``, ``uc_counters_live``, ``uc_mask_beam_commit`` and
``uc_restart_two_beams`` tests have run on seed 1 only, and no run of the
``uc_cutout_stale_flight`` groups on another seed is recorded. Seed 4 ran on a
later tree than seeds 2 and 3, one test at a time and shortest first, with
every other ``search_*`` and ``uc_*`` test reached.

.. list-table::
   :header-rows: 1

   * - Test
     - Seed 2
     - Seed 3
     - Seed 4
   * - ``search_normal``
     - pass
     - pass
     - pass
   * - ``search_fidelity``
     - pass
     - not run
     - pass
   * - ``search_straddle``
     - pass
     - pass
     - pass
   * - ``search_wide``
     - pass
     - pass
     - pass
   * - ``search_gap_sweep``
     - pass
     - pass
     - pass
   * - ``search_gap_one``
     - pass
     - pass
     - pass
   * - ``search_gap_all``
     - pass
     - not run
     - pass
   * - ``search_gap_queue``
     - fail
     - not run
     - pass
   * - ``search_masked_beam``
     - pass
     - pass
     - pass
   * - ``search_storm_flood``
     - pass
     - pass
     - pass
   * - ``search_trigger_latency``
     - pass
     - pass
     - pass
   * - ``search_bright``
     - pass
     - pass
     - pass
   * - ``uc_bad_input``
     - pass
     - pass
     - pass
   * - ``uc_reconfig``
     - pass
     - pass
     - pass
   * - ``uc_reconfig_no_zdm``
     - pass
     - pass
     - pass
   * - ``uc_cutouts``
     - pass
     - pass
     - pass
   * - ``uc_reset_traffic``
     - pass
     - pass
     - pass
   * - ``uc_interferer``
     - not run
     - not run
     - pass
   * - ``uc_release_first_cycle``
     - not run
     - not run
     - pass
   * - ``uc_cutout_slot_wrap``
     - not run
     - not run
     - pass
   * - ``uc_cutout_time_refused``
     - not run
     - not run
     - pass
   * - ``uc_gap_passes_off``
     - not run
     - not run
     - pass
   * - ``uc_restart_backward``
     - not run
     - not run
     - pass
   * - ``uc_cutout_old_epoch``
     - not run
     - not run
     - pass
   * - ``uc_cutout_restart_forward``
     - not run
     - not run
     - pass
   * - ``uc_cutout_stale_15``
     - not run
     - not run
     - pass
   * - ``uc_cutout_stale_16``
     - not run
     - not run
     - pass
   * - ``uc_cutout_stale_31``
     - not run
     - not run
     - pass
   * - ``uc_cutout_stale_32``
     - not run
     - not run
     - pass
   * - ``uc_cutout_stale_forward``
     - not run
     - not run
     - pass
   * - ``uc_cutout_stale_same_start``
     - not run
     - not run
     - pass
   * - ``uc_cutout_stale_own_start``
     - not run
     - not run
     - pass
   * - ``uc_cutout_stale_copy_restart``
     - not run
     - not run
     - pass
   * - ``uc_cutout_owed_no_restart``
     - not run
     - not run
     - pass
   * - ``uc_cutout_owed_after_restarts``
     - not run
     - not run
     - pass
   * - ``uc_cutout_stale_two_beams``
     - not run
     - not run
     - pass
   * - ``uc_cutout_restart_in_copy``
     - not run
     - not run
     - pass

Every run ended with a verdict. The failure of ``search_gap_queue`` on seed 2
had the symptom that seed 1 had at the time (the first candidate of beam 0
read S/N 10.52 where the model gave 10.19). On seed 2 ``search_fidelity`` had 23 of 24 pulses
(95.8 %) at 80 % of the ideal, and ``uc_reconfig_no_zdm`` 19 of 20, the same
pulses as the model alone. The worst trigger latency was 191 and 185 periods
in ``search_trigger_latency`` and 200 and 203 in ``uc_cutouts`` on seeds 2
and 3, and is 217 and 204 periods on seed 4. The pulses of ``search_gap_one``
and ``search_gap_all`` read 0.88 to 1.01 of their ideal on seeds 2 and 3, at
most 0.66 of their ceiling, with no noise candidate or detection after the
gap.

On seed 4 ``uc_reconfig`` has 20 of 20 injected pulses at 80 % of the ideal
and ``uc_reconfig_no_zdm`` 19 of 20, in each case the same pulses as the
model alone.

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
unfinished by the reset is dropped. A search reset keeps the model, and a
block that it leaves unfinished (issued but not fully requested, which
*FDMT engines*, section Halt, clear and idle, allows) is dropped as well.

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
       sigma, flagged spectra, valid gaps and back-to-back packets, and the
       front-end cycles per spectrum over the back-to-back periods
     - *Interface specification*: Registers, Packet format; *Front-end
       processing*: Channel statistics, RFI pipeline, Normalization,
       Decimation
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
   * - ``fe_gap_lag_all``
     - ``LAG_LIMIT`` 2, then every beam 1,000 samples ahead, beams in order,
       one packet every 30 cycles. The other three beams are lag-filled by
       998 samples and then bring a gap of one sample each. Live spectra
       never wait behind a fill, and the input is slower than the front end,
       so ``CNT_IN_STALL`` must stay 0 and ``IN_FIFO_HWM`` below half the
       depth. The longest wait of a spectrum from its last beat to its
       pass-0 ring write is printed.
     - *Front-end processing*: Ring writing; *Interface specification*:
       Flow control and the input FIFO
   * - ``fe_gap_wait_beams``
     - every beam at sample 50,000, after 4,000 cycles at 51,001, then one
       period every 300 cycles with samples 51,004 to 51,007 and 51,012 to
       51,015 missing in every beam, passes off. At this pace the live
       spectra take the same share of the write bandwidth as 32 beams at the
       real rate. The third gap of each beam and pass arrives while the fills
       of the first run. ``CNT_IN_STALL`` must stay 0 and ``IN_FIFO_HWM`` at
       or below half the depth, although no gap waits in this case. The FIFO level, the ring beats of missing
       samples by pass and beam in each period, and the longest wait of a
       spectrum for its pass-0 ring write are printed.
     - *Front-end processing*: Ring writing; *Interface specification*:
       Flow control and the input FIFO
   * - ``fe_gap_pending_order``
     - ``LAG_LIMIT`` 1,024, every pass off, write responses after 4 to 12
       cycles, one period every 300 cycles. Every beam loses 1,000 samples,
       sends one spectrum, and its next packet jumps 1 to 8 samples ahead, with
       the packets of each period in beam order, in reversed order and at
       random. The second gap closes two periods after the first, before the
       1,000 pass-0 beats of the first fill can have been issued, and the test
       checks this from the ring writes. Because live spectra never wait
       behind a fill, the front end empties the FIFO within each period
       (``NUM_BEAMS * NUM_CHANNELS / 4`` cycles, one more for each item and at
       most 64 for a held write response). ``IN_FIFO_HWM`` must therefore stay
       within one period of input, ``NUM_BEAMS * (1 + NUM_CHANNELS / 16 +
       NUM_BEAMS)`` entries (36), which counts a header, the data beats, a gap
       item and a lag-fill item for every other beam per packet, and
       ``CNT_IN_STALL`` must stay 0. The other ``fe_gap_pending`` groups use
       the same bounds.
     - *Front-end processing*: Ring writing; *Interface specification*:
       Missing samples, Flow control and the input FIFO
   * - ``fe_gap_pending_four``
     - as ``fe_gap_pending_order`` in random order, with four gaps a beam of
       1,000, 1, 1 and 1 samples, each closed by one spectrum, so that the
       fourth closes three periods after the first while every beam's first
       fill runs
     - *Front-end processing*: Ring writing; *Interface specification*:
       Flow control and the input FIFO
   * - ``fe_gap_pending_lengths``
     - ``LAG_LIMIT`` 1,024, every pass off, the memory model's random
       write-response stalls. Three gaps a beam, each after one spectrum:
       1,024, 840 and 1 samples in beam 0, 600, 1,024 and 200 in beam 1, and
       3, 1,021 and 600 in beam 2. Beam 3 loses 1,000 and 800 samples and then
       moves back 3,000 samples and resynchronizes while its fills run.
       Packets go out lowest sequence number first, so that no beam lags by
       more than ``LAG_LIMIT``. At least one beam must close its third gap
       with both earlier fills unfinished.
     - *Front-end processing*: Ring writing; *Interface specification*:
       Sequence rules, Flow control and the input FIFO
   * - ``fe_gap_pending_lag``
     - ``LAG_LIMIT`` 16, every pass off, the memory model's random
       write-response stalls. Beam 3 moves 700 samples ahead first in its
       period, so the other beams are lag-filled and then bring a gap of their
       own. One spectrum later beams 0 to 2 miss one to three samples and beam
       3 moves 1,024 ahead, so that beams 0 to 2 get a lag-fill item and a gap
       that directly follow each other and together pass ``GAP_MAX >> p`` in
       every pass ``p`` (1,025 to 1,027 samples). One spectrum later the beams
       lose 3, 20, 5 and 2 samples, the 20 partly by lag fill. At least one
       beam must close its second and its third stretch with a fill
       unfinished.
     - *Front-end processing*: Ring writing; *Interface specification*: Lag
       fill, Flow control and the input FIFO
   * - ``fe_gap_pending_memory``
     - as ``fe_gap_pending_order`` with every pass on, so that the reads of
       the search compete with the fills, and with the memory model's read
       latency of 80 to 160 cycles and random write-response stalls of up to
       64 cycles
     - *Front-end processing*: Ring writing; *Interface specification*:
       Flow control and the input FIFO
   * - ``fe_gap_pending_wrap``
     - as ``fe_gap_pending_order`` in random and reversed order from sequence
       2^48 - 620, so that the first gap of every beam crosses the 48-bit wrap
     - *Front-end processing*: Ring writing; *Interface specification*:
       Sequence rules
   * - ``fe_gap_queue_beam``
     - ``LAG_LIMIT`` 1,024, every pass off, write responses after 4 to 12
       cycles, one period every 300 cycles. Beam 0, then beam 1, then beam 3
       loses 600 samples and then 3, 4 and 7 further stretches of 4 to 7
       samples, up to four stretches in one period, while the other beams
       send every sample. Every stretch ends on a multiple of 4, so every
       pass has a gap. The last stretch must close while the beam's first
       fill is unfinished, as seen from the ring writes.
       ``CNT_IN_STALL`` must stay 0 and ``IN_FIFO_HWM`` within one period of
       input, counted as in ``fe_gap_pending_order`` for the most packets
       that one period sends (seven here, 63 entries).
     - *Front-end processing*: Ring writing; *Interface specification*:
       Missing samples, Flow control and the input FIFO
   * - ``fe_gap_queue_all``
     - as ``fe_gap_queue_beam`` with every beam losing 1,000 to 1,003
       samples and then 3, 4 and 7 further stretches, two a period, in beam
       order, reversed order and random order (eight packets a period, 72
       entries). Every beam's last stretch must close while its first fill
       is unfinished.
     - *Front-end processing*: Ring writing; *Interface specification*:
       Flow control and the input FIFO
   * - ``fe_gap_queue_resync``
     - as ``fe_gap_queue_all`` with the memory model's random write-response
       stalls. Every beam loses 900 to 903 samples and 3 stretches of 100 to
       103 samples, and beam 2 loses 4. With more than three fills of each
       unfinished, beam 2 moves 4,000 samples back and beam 1 moves 2,400
       samples ahead, and both resynchronize one packet later. Beam 2 then
       loses two stretches in its new epoch. Both moves leave the other beams
       more than ``LAG_LIMIT + GAP_MAX`` behind the newest beam, so no beam is
       lag-filled.
     - *Front-end processing*: Ring writing; *Interface specification*:
       Sequence rules, Flow control and the input FIFO
   * - ``fe_gap_queue_clear``
     - every beam loses 900 to 903 samples and 4 stretches of 100 to 103
       samples, two a period, and a search reset follows while more than three
       fills of every beam are unfinished. No pass-0 ring beat of a dropped
       fill may be issued after the reset. The restarted beams then lose an
       outage and 4 short stretches each under the bounds above.
     - *Interface specification*: Search reset, Flow control and the input
       FIFO; *Front-end processing*: Ring writing
   * - ``fe_gap_queue_wrap``
     - as ``fe_gap_queue_all`` with 5 stretches a beam, starting 1,036 samples
       below 2^48, so that the outage ends just below the wrap and the fifth
       stretch crosses it in every pass, then 5 more stretches a beam after the
       wrap
     - *Interface specification*: Sequence rules, Flow control and the input
       FIFO
   * - ``fe_gap_queue_full``
     - 5 stretches a beam under the bounds above, then 900 to 903 samples
       and ``GAP_QUEUE_DEPTH / NUM_BEAMS + 12`` stretches (20 in the small
       configuration) of 19 samples in every beam, two a period.
       Each pass then has more gaps beyond the active fill and two pending
       entries of every beam than its queue holds, and the test fails unless
       the pass-0 count of such gaps exceeds ``GAP_QUEUE_DEPTH`` and
       ``IN_FIFO_HWM`` exceeds one period of input. Here the input may
       stall, but every packet must be taken and the ring bytes and counters
       must equal the model. Then 5 stretches a beam again under the bounds
       above. A beam's stretches stay within one pass-1 ring depth.
     - *Front-end processing*: Ring writing; *Interface specification*:
       Flow control and the input FIFO
   * - ``fe_gap_queue_lag``
     - as ``fe_gap_queue_all`` with 5 stretches a beam, ``LAG_LIMIT`` 32 and
       beam 3 first in every period, so that its packet after the outage
       lag-fills the other beams by about 970 samples before their own gap
       of 32. A period moves ``N`` by at most 16 samples afterwards, so no
       later stretch is lag-filled. ``CNT_LAG_SAMPLES`` must not be 0.
     - *Interface specification*: Lag fill, Flow control and the input FIFO
   * - ``fe_gap_ring_lead``
     - ``LAG_LIMIT`` 1,024, every pass off, write responses after 4 to 12
       cycles, one period every 300 cycles. Every beam loses three stretches
       of 1,000 to 1,003 samples, each closed by one spectrum, in three
       periods back to back, then sends 40 more periods. The third stretch of
       every beam must close while its first fill is unfinished, and the
       stretches of every beam must span more than the pass-1 ring (2,048
       full-rate samples), so that the third spectrum of a beam in pass 1
       lies over 1,500 samples above the start of its first fill. The
       writer must hold that spectrum and the later fills of the beam until
       the fills of every pass have caught up. The input may stall, and
       ``CNT_RING_OVERRUN`` must stay 0, as the model predicts. Without the
       lead rule the group counts 80 overruns, and with a hold on each
       pass's own durable alone it counts 958, from pass-1 fills that run
       ahead of the pass-2 fills of their beam.
     - *Front-end processing*: Ring writing, Lead over the fills;
       *Interface specification*: Missing samples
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
   * - ``fe_bank_fallback``
     - ``LAG_LIMIT`` at 1,024 and three beams that commit a new gain and run
       until bank 0 is freed, a second commit, and then beam 3 starting 100
       samples before the older of the two valid banks, so that its first
       spectra take the valid bank with the smallest effective sequence number
     - *Interface specification*: Configuration sets; *Front-end processing*:
       Bank selection
   * - ``fe_search_reset_fill``
     - a gap of 1,000 samples in every beam, and ``SEARCH_RESET`` written
       while a write burst is open during the ring writer's fill
     - *Interface specification*: Search reset; *Front-end processing*: Ring
       writing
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
   * - ``fdmt_bresp_stall``
     - beams 0 and 1 (noise of mean 100 and sigma 8) from sample 9,000 for
       500 periods, as fast as taken but held while the search is more than
       two blocks behind ``CNT_BLOCKS``, write responses in 4 to 40 cycles and
       ``m_axi_bvalid`` low from cycle 15,500 to 17,000. Every row, ring tile,
       plane byte and record is compared with the model.
     - *Interface specification*: Concurrent requests; *FDMT formulation*
   * - ``fdmt_bresp_stall_random``
     - the same over 1,500 periods with five stalls of 600 to 3,000 cycles
       at random
     - *Interface specification*: Concurrent requests; *FDMT formulation*
   * - ``fdmt_top_wrap``
     - four beams of noise that start 700, 607, 438 and 45 samples below
       2^48 and run 700 periods past the wrap, every FDMT row of every pass
       compared with the model. In the last run 246 blocks, 24,768 rows and
       514,240 ring bytes equalled the model.
     - *Interface specification*: Sequence rules; *FDMT engines*: Block flow
   * - ``fdmt_top_gap_queue``
     - ``LAG_LIMIT`` 1,024, every pass on, packets back to back and the
       memory model's random read latency and write-response stalls. Every
       beam loses 1,000 samples, and in the next two periods beam 3 loses
       seven stretches of 4 to 8 samples and beam 0 four, each ending on a
       multiple of 4. Five gaps of beam 3 and two of beam 0 then wait in the
       overflow queue of every pass. The test checks from the ring writes
       that the last stretch of each beam closed while three earlier fills of
       the beam were unfinished. A block that started before a queued gap was
       filled would read the memory model's pattern of unwritten bytes, so every
       row, ring tile, plane byte and record is compared with the model.
     - *Front-end processing*: Ring writing; *Interface specification*:
       Concurrent requests
   * - ``fdmt_top_gap_queue_resync``
     - as ``fdmt_top_gap_queue`` with an outage of 600 samples in every beam
       and then four stretches of 50 in beam 0 and, a period later, in beam
       3, so that both have two gaps queued with those of beam 0 ahead. Beam 3
       is then held at ``HIST_DEPTH + 8`` samples before its outage and
       resynchronizes at its next packet before its outage fill has started,
       so its queued gaps become leftovers. It loses three stretches of 8
       samples at once in the new epoch, which queue behind them. The new
       epoch covers the slots of the old fills in all three rings within 880
       periods, so a dropped fill written late shows in the ring bytes. Rows
       and ring bytes are compared.
     - *Front-end processing*: Ring writing; *Interface specification*:
       Sequence rules
   * - ``fdmt_top_gap_queue_clear``
     - the stimulus of ``fdmt_top_gap_queue_resync`` with a move back of
       3,000 samples, and a search reset as soon as the first spectrum of the
       new epoch has been written, while the queue holds the gaps of beam 0
       and the leftovers of beam 3. In the first period after the reset every
       beam starts and loses 600 samples, and beams 0 and 3 four stretches of
       50 more, which must reach the emptied queue. Rows and ring bytes are
       compared.
     - *Interface specification*: Search reset; *Front-end processing*: Ring
       writing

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
       ``dv/ref/snr_ideal.py``, front end without clip or zero-DM and with
       channel statistics of weight 1/1024, misses listed, passes when 95 %
       of the pulses reach 80 % of the ideal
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
   * - ``search_gap_one``, ``search_gap_all``
     - a gap of 1,024 samples in beam 0 or in every beam, noise after it and a
       pulse just after it in each gapped beam, at the reset front-end
       setting. Noise candidates and noise detections after the gap must not
       exceed the Gaussian count, and every pulse must lie between 80 % of its
       ideal and its ceiling (section Gap tests below).
     - *Back-end rules*: Update on a row block; *Interface specification*:
       Missing samples
   * - ``search_gap_queue``
     - six missing spectra in beam 0, 96 samples apart, sent while memory
       reads are held, so that the trial unit meets more separate gaps at
       once than its queue of four holds. Pulses at sweeps of 16, 40 and 80
       samples follow in every beam, and every record is compared with the
       model, which leaves out of the statistics exactly the row blocks whose
       span holds a missing sample. The test fails and is listed among the
       known issues.
     - *Back-end rules*: Update on a row block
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
   * - ``search_bright``
     - pulses of width 1, 2 and 64 in every beam that drive each channel of
       their track to 255, in a sky of mean 64 and sigma 1 with the channel
       statistics held at a seed of mean 64.0 and scale 1.0 (both shifts 15,
       no clip, mask or zero-DM) and a gain of 1.0, so a channel spans about
       120 sigma. Every record is compared with the model, and every pulse
       must have a candidate between 64 samples before its first sample and
       96 after its tail whose S/N is 0xFFFF, the top of the boxcar S/N
     - *Back-end rules*: Normalization to S/N, Boxcar bank; *Front-end
       processing*: Normalization
   * - ``seq_wrap``
     - beam 0 alone at reset register values, 200 spectra of noise from
       sequence 2^48 - 100 through 99 as fast as ``s_axis`` takes them.
       ``CNT_BLOCKS`` must count the blocks after the wrap, ``STATUS`` must
       return to search idle, and every record and ring byte must equal the
       model. In the last run the search went idle 15,058 cycles after the
       first spectrum, with 11 blocks (3 of pass 0 and 1 of pass 1 past the
       wrap) and 22,400 ring bytes equal to the model.
     - *Interface specification*: Sequence rules; *Back-end rules*: Time,
       blocks and banks
   * - ``seq_wrap_search``
     - four beams that start 1,700, 1,431, 1,302 and 45 samples below 2^48,
       so that each meets the wrap at another point of its epoch, first
       blocks and row-statistics warm-up. Seven dispersed pulses in passes 0
       to 2, three of them with sweeps across the wrap and the others after
       it, and an injected pulse in beam 2 from a set committed with an
       effective sequence number of 100. The run goes on to about 1,400
       samples past the wrap, so that pass 2 reports blocks well after it. Every
       record, cut-out byte and back-end counter is compared with the model,
       and every pulse must have a candidate.
     - *Interface specification*: Sequence rules, Configuration sets;
       *Back-end rules*: Time, blocks and banks
   * - ``seq_wrap_inject``
     - four beams that start 1,517, 1,890, 2,341 and 2,063 samples below
       2^48, with one injector program each, loaded into bank 0 by a search
       reset. The programs of beams 0, 1 and 2 arrive 6, 9 and 17 samples
       below 2^48 at trials of passes 0, 1 and 2 (sweeps of 96, 224 and 448
       samples, widths 16, 24 and 40), so their lowest channels run on past
       the wrap. The program of beam 3 arrives at sequence 150 with a sweep of
       384 samples, so its upper channels start 234 samples before the wrap.
       While every beam is still before the wrap, a commit of the same
       programs effective at 2^48 - 600 must be accepted, because the set
       loaded by the reset has no effective sequence number of its own, and a
       commit effective at sequence 1 raises the amplitude of beam 3 from 6
       to 8. The model's
       injector is first checked against the rule of *Back-end rules*, Pulse
       injector, worked out in the test from the band edges, on both sides of
       the wrap. Every ring byte, record, cut-out byte and counter is then
       compared with the model, every pulse must have a candidate and a
       trigger, and at least one model cut-out must span the wrap. In the
       last run 8 candidates, 7 triggers, 7 completions (each spanning the
       wrap, 270,336 cut-out bytes) and 1,175,168 ring bytes equal the model.
     - *Back-end rules*: Pulse injector, Time, blocks and banks; *Interface
       specification*: Configuration sets
   * - ``bank_wrap_commit``
     - four beams from 2^48 - 3,000 with the set loaded by a search reset in
       bank 0. Each set masks another quarter of the band, so the history
       ring shows which set every sample took, and the set in force across
       sequence numbers 200 to 899 has a detection threshold of S/N 64. A
       commit behind the stream must be refused for reason 1, commits
       effective at 2^48 - 1,200 and at 200 must be accepted into banks 1
       and 2, and one at 2^48 - 1,300 must then be refused for reason 2. Bank
       0 must still be valid while every beam is short of 2^48 - 1,200 and
       must be freed once every beam is at 500, and a commit effective at 900
       must then take it, with ``BANK_EFF`` of bank 0 reading 900. Every
       record is compared with the model, every ring sample must show the
       quarter of the set that the rule gives it, and each of five pulses
       (one across the wrap) must have a candidate exactly when its set
       detects it. ``COMMIT_STATUS`` and ``BANK_EFF`` are checked after
       every step. In the last run 4 candidates, 4 triggers, 4 completions
       (52,032 cut-out bytes) and 1,727,488 ring bytes equal the model.
     - *Interface specification*: Configuration sets; *Back-end rules*:
       Time, blocks and banks
   * - ``bank_wrap_search_reset``
     - four beams from 2^47 + 10, where 0 is ahead of every sample, with a
       commit ahead of the stream that must be accepted and one below it that
       must be refused for reason 2. With the beams started and two sets
       valid, a search reset must bring ``COMMIT_STATUS`` back to 0x100 and
       ``BANK_EFF`` of bank 0 to 0. The beams then start again at
       2^48 - 2,600, and commits effective at 2^48 - 900 and at 300 must be
       accepted. Records, ring samples and pulses are checked as in
       ``bank_wrap_commit`` in both runs, with the back-end counters cleared
       between them.
     - *Interface specification*: Configuration sets, Search reset
   * - ``bank_small_seq``
     - four beams from sequence 1,000. A commit behind the stream must be
       refused for reason 1, one at 1,700 accepted, and commits at 1,600 and
       1,700 refused for reason 2, and every ring sample must show the set
       that the rule gives it. These numbers are far below 2^47, where the
       reset-loaded set and a set effective from 0 give the same outcome.
     - *Interface specification*: Configuration sets
   * - ``bank_wrap_no_free``
     - four beams from 2^48 - 1,400. Commits effective at 2^48 - 900,
       2^48 - 500 and 100 fill banks 1 to 3, and a commit at 500 must be
       refused for reason 3, one at 2^48 - 950 for reason 2 and one at
       2^48 - 1,200 for reason 1. Once every beam is at 2^48 - 600, bank 0
       must be freed and the commit at 500 must take it. Records, ring samples
       and a pulse across the wrap are checked as in ``bank_wrap_commit``.
     - *Interface specification*: Configuration sets
   * - ``uc_bad_input``
     - narrowband, broadband and zero-DM storms in every beam at once, missing,
       flagged, duplicated and saturated spectra, and a flood of 480 pulses in
       passes 0 and 1 while the output is held for 500 periods. Every record,
       the time order of each beam's candidates and every drop and eviction
       counter are compared with the model. Every spectrum sent must count
       once, as data, as flagged or as a duplicate, and gap samples fill the
       rest of each beam's sequence.
     - use case 3 of the requirements, *Back-end rules*: Cluster closing and
       release, Candidate queue and triggers
   * - ``uc_reconfig``
     - 20 injected pulses in five rounds of programs committed while spectra
       stream, changes that land inside a pulse (a static mask, both
       thresholds, a program's amplitude, pass 2 off and on again) and one
       refused commit. Ring bytes and records must equal the model, and 95 %
       of the pulses must reach 80 % of the ideal S/N. Misses are listed.
     - use case 4, *Back-end rules*: Pulse injector, *Interface
       specification*: Configuration sets
   * - ``uc_reconfig_no_zdm``
     - ``uc_reconfig`` with zero-DM subtraction off and clipping and the
       automatic mask on, the setting of ``search_fidelity``
     - use case 4, *Back-end rules*: Pulse injector
   * - ``uc_cutouts``
     - a pulse in each pass of every beam, then a pulse at the top trial in
       every beam at once, so that every beam asks for its longest span
       together. The latency from each pulse's tail to its trigger is printed
       and must not exceed 512 periods. Every completed cut-out is compared
       byte for byte with the model's pass-0 ring.
     - use case 5, *Back-end rules*: Cut-out DMA, Trigger latency
   * - ``uc_reset_traffic``
     - a hard reset with reads outstanding and a write burst open, then a
       search reset with reads and writes outstanding, each under full
       traffic. A register is written in the first cycle after the hard
       reset, and a waiting packet header must be taken in the first cycle
       that intake resumes after the search reset. Records are compared
       before each reset and in full after both.
     - *Interface specification*: Hard reset, Search reset
   * - ``uc_interferer``
     - a dispersed pulse at trial 40 every 40 samples for 1,600 samples in one
       beam, below the time link of 64, with ``SH_CLUS_WINDOW`` at 256, three
       pass-1 pulses inside its span in that beam and one pulse in each other
       beam. Every record is compared with the model. Every interferer
       cluster must span at most 415 samples (the window, plus 127 for the
       watermark behind the block end, plus one pass-0 block), at least two
       must close with the window flag, and every pulse must leave as a
       candidate within 768 periods of its tail (the window plus the trigger
       latency limit).
     - *Back-end rules*: Cluster closing and release
   * - ``uc_release_first_cycle``
     - ``CUTOUT_RELEASE`` written with its setup cycle in hard reset and its
       access cycle the first after the release, then with its access cycle
       still in reset, each read back and compared with the model, which
       takes a write only when its access cycle is out of reset. The count is
       then written back to ``CUTOUT_FILL`` and a pulse is searched and cut
       out, every record compared with the model.
     - *Interface specification*: Hard reset
   * - ``uc_cutout_slot_wrap``
     - 255 slots of one page, so that every cut-out is cut to 64 samples, DM,
       width and time links of 0 and no rate limit, and rounds of pass-0
       pulses in every beam until more than 256 cut-outs have been admitted,
       each round waiting for its copies and software releasing every slot
       at its completion. Completion ``k`` must use slot ``k mod 255`` across
       the wrap of ``CUTOUT_FILL``. A search reset follows, and the next
       completions must continue from the pointer. A second search reset
       with ``CUTOUT_SLOTS`` at 3 must start again at slot 0. Records are
       compared with the model in every segment.
     - *Interface specification*: DM-time plane and cut-out slots, Search
       reset
   * - ``uc_cutout_time_refused``
     - one bright pass-0 pulse in beams 0 and 1. Feeding stops at the end of
       the pass-0 block that holds each tail, before the trigger is owed, and
       both beams are resynchronized forward, so that the flush at the first
       block of the new epoch raises the trigger. From the model's cluster
       peak, the span and its cost, the new epoch of beam 0 puts ``finish -
       first`` just below ``HIST_DEPTH - CUT_LAG`` (admitted) and that of beam
       1 one block above it (refused with flag bit 1). Records and the
       refusal counter are compared with the model.
     - *Back-end rules*: Admission, Epochs and re-enabled passes
   * - ``uc_gap_passes_off``
     - every pass turned off by a commit and on again by a second commit
       33,792 samples later, more than 2^15 (``+off=N`` changes it), while
       every beam sends one sample in 64 from the first commit to four
       blocks past the second. Each beam then has 532 gaps since its last
       block, more than the 512 that the trial unit queues, and the first
       block of every re-enabled pass ends inside a gap. Full traffic with a
       pass-0 pulse in every beam follows, while passes 1 and 2 still warm
       up. Records and the DM-time plane (every slot the model has written,
       which shows the row statistics that normalized it) are compared with
       the model at the end of the gaps and at the end.
     - *Back-end rules*: Update on a row block, Epochs and re-enabled
       passes; *Interface specification*: Configuration sets
   * - ``uc_restart_backward``
     - 40 missing samples in beam 0, then a restart 1,400 samples back (a
       held packet and the one after it), with pulses in passes 0 and 1 of
       beam 0 between the new epoch and the old gap, one in pass 2 behind it
       and one in each other beam. The plane is compared with the model
       just ahead of the old gap and at the end, and every record at the end.
     - *Interface specification*: Sequence rules, Missing samples;
       *Back-end rules*: Update on a row block
   * - ``uc_cutout_old_epoch``
     - time link 600 and window 4,000 in bank 0, beam 0 alone from 20,000
       with a pulse of 14 counts at trial 20, width 4, arriving at 20,400.
       Feeding stops at 20,519 with the trigger owed, and the beam
       resynchronizes at 19,420 (a held packet at 19,419) for 1,250 periods.
       The completion must have status 1, count in ``CNT_CUTOUT_INCOMPLETE``,
       set ``CUTOUT_INCOMPLETE`` and leave the slot zero.
     - *Back-end rules*: Copy and completion; *Interface specification*:
       cut-out completion record
   * - ``uc_cutout_restart_forward``
     - the same link and window, four beams with constant, saturated,
       stepped and spiky channels for 1,200 periods from 0, then every beam
       restarts 5,000 samples ahead, so the flush raises the owed noise
       triggers. Every completion that the model marks incomplete is checked
       as above.
     - *Back-end rules*: Copy and completion, Admission
   * - ``uc_cutout_stale_15``
     - the pulse of ``uc_cutout_old_epoch``, then 15 restart pairs of beam 0
       (a held packet at 20,520 + 100,000 k and the one after it, for k = 1
       to 15, with the search idle after each pair) before the held packet
       at 19,420 and 1,250 periods from 19,421. The cluster is then 16
       restarts older than the beam's epoch at admission. The model must
       mark its only cut-out (peak 20,404) incomplete from sample 0, and the
       completion must have status 1, count in ``CNT_CUTOUT_INCOMPLETE``
       with ``CUTOUT_INCOMPLETE`` and none in ``CNT_CUTOUT_DONE``, and leave
       every sample of the slot zero. Every record is compared with the
       model.
     - *Back-end rules*: Copy and completion; *Interface specification*:
       cut-out completion record
   * - ``uc_cutout_stale_16``, ``uc_cutout_stale_31``,
       ``uc_cutout_stale_32``
     - the same with 16, 31 and 32 restart pairs, so that 17, 32 and 33
       restarts lie between the cluster and its admission
     - as above
   * - ``uc_cutout_stale_forward``
     - the same pulse, then 15 restart pairs held at 20,520 + k * 2^44
       (modulo 2^48) and a sixteenth restart at 21,000 (held at 20,999), each
       forward from the last. The sixteenth comes round the 48-bit range to
       just after the span (20,315 to 20,468), so the trigger stays inside
       the time rule and every sample of its span lies before the new epoch.
       400 periods follow. The checks of ``uc_cutout_stale_15`` apply.
     - as above
   * - ``uc_cutout_stale_same_start``
     - the same pulse, then restarts that alternate between 120,521 and
       19,421 (held packets at 120,520 and 19,420), the sixteenth at 19,421
       followed by 1,250 periods. The beam's epoch at admission then has the
       generation bit and the restart count modulo 16 of the cluster's
       epoch. The checks of ``uc_cutout_stale_15`` apply.
     - as above
   * - ``uc_cutout_stale_own_start``
     - the same with 20,000 in place of 19,421 (held packets at 19,999), so
       that the beam's epoch at admission also begins where the cluster's
       epoch began
     - as above
   * - ``uc_cutout_stale_copy_restart``
     - the stimulus of ``uc_cutout_stale_15`` stopped 500 periods after the
       resync, while the trigger is admitted and the span is not yet
       durable, then a seventeenth restart at 1,000,001 (held at 1,000,000)
       and 400 periods. Exactly one completion is allowed, with the checks
       of ``uc_cutout_stale_15``.
     - *Back-end rules*: Copy and completion
   * - ``uc_cutout_owed_no_restart``
     - the same link, window and pulse with no restart, 1,770 periods from
       20,000, so the trigger is raised once the time link of 600 has passed.
       The model and the block must complete the one cut-out with status 0
       (``CNT_CUTOUT_DONE`` 1, ``CNT_CUTOUT_INCOMPLETE`` 0), every byte of
       the slot must equal the model's ring, and every record is compared
       with the model.
     - *Back-end rules*: Copy and completion
   * - ``uc_cutout_owed_after_restarts``
     - beam 0 starts at 15,000, makes 15 restart pairs far ahead and a
       sixteenth restart at 20,000 (held at 19,999), and the pulse then
       arrives in that epoch with 1,770 periods in all. The checks of
       ``uc_cutout_owed_no_restart`` apply.
     - *Back-end rules*: Copy and completion
   * - ``uc_cutout_stale_two_beams``
     - the pulse of ``uc_cutout_old_epoch`` in beams 0 and 1. Beam 1 alone
       makes 15 restart pairs far ahead and a sixteenth restart at 20,300
       (held at 20,299), so that its new epoch runs over the span again,
       while beam 0 sends on for 700 periods. The flush of beam 1 raises a
       stale trigger, whose cut-out must have status 1 and a slot of zeros.
       About 600 periods later the time link raises the trigger of beam 0,
       which has made 16 restarts fewer than beam 1, and its cut-out must
       have status 0 with every byte equal to the model's ring.
     - *Back-end rules*: Copy and completion
   * - ``uc_cutout_restart_in_copy``
     - the pulse of ``uc_cutout_owed_no_restart``. Once the first sample of
       the span has come back from memory, beam 0 is held 100,000 samples
       ahead and resynchronizes at its next packet, under the memory model's
       random read latency. The completion must have status 1, and its slot
       must hold the ring up to some sample and zeros from there on. No
       sample whose read data reached the port after the first ring write of
       the new epoch may hold data. The model then takes that sample as the
       end of the copy, and the records and counters are compared with it.
       In the last run 21 of the 154 samples came back before the new epoch.
     - *Back-end rules*: Copy and completion
   * - ``uc_output_priority``
     - 20 pass-0 pulses (five a beam) with ``m_axis_tready`` held low from
       before the first trigger until the search has been idle for 40,000
       cycles, so that more triggers are raised than the trigger queue of 16
       holds. Then, with the output held again, every beam restarts five
       times (a held packet 5,000 samples ahead and the one after it, beams 0
       and 1 back to back), and 4 more pulses run in the new epochs. After
       each hold the records must leave by kind: every trigger before any
       resync or candidate, a completion ready at the release before them,
       and every resync before any candidate, apart from the record already
       shown. 3 or 4 of the 20 resync records must be dropped (the queue of
       16 and at most one record at the output), and ``RESYNC_DROP`` must be
       set. Every record, cut-out byte and drop counter is compared with the
       model.
     - *Interface specification*: Output stream; *Back-end rules*: Candidate
       queue and triggers
   * - ``uc_mem_errors``
     - 8 pass-0 pulses while SLVERR and DECERR answer, in three rounds, the
       next read beat and the next write burst in each region (the three
       input rings, the FDMT rings, the plane, and writes of the cut-out
       slots). The memory model keeps the data of a failed write and returns
       the stored data with a failed read, so every record, cut-out byte,
       plane byte and ring byte must equal the model. ``CNT_MEM_ERR``, read
       every period, must never fall or run ahead of the error responses
       taken, and must equal them at the end. ``irq`` must be high with
       ``MEM_ERR`` enabled and fall after the bit is cleared in a quiet
       stretch.
     - *Interface specification*: Bus use, Global registers
   * - ``uc_reset_held_record``
     - 12 pass-0 pulses behind a held output, then one word of a record let
       out and the output held again while ``SEARCH_RESET`` is written with
       12 cut-outs queued or being copied. ``SEARCH_RESET`` must read 1 for
       the 20,000 cycles of the hold. Once the output opens, the held record
       must complete and no other record may start. ``CUTOUT_FILL`` and the
       cut-out counters must keep their values, and the first cut-out of the
       new search must take the slot under the kept pointer.
     - *Interface specification*: Search reset, DM-time plane and cut-out
       slots
   * - ``uc_counters_live``
     - 12 pass-0 pulses with single missing, flagged and repeated spectra.
       Every period ``CNT_SPECTRA``, ``CNT_GAP_SAMPLES``, ``CNT_FLAGGED``,
       ``CNT_DUP``, ``CNT_CANDIDATES``, ``CNT_TRIGGERS`` and ``CNT_BLOCKS``
       are read. None may fall, the front-end counters may not run ahead of
       the model, and the record counters may not fall behind the records
       already taken. From a third of the run, the four front-end counters
       are cleared right after their read every third period, and the sum of
       the reads before each clear and the last value must lie between the
       model's count less one event for each clear (an event between a read
       and its clear) and the model's count.
     - *Interface specification*: Counters, Concurrent requests
   * - ``uc_mask_beam_commit``
     - Beam 1 has a noise sigma of 1.5 counts against 5 in the other beams.
       A commit under traffic raises the lowest scale to 2.5, which masks
       every channel of beam 1 through the automatic mask and no channel of
       the others, and a second commit 400 samples later sets it back. Each
       beam has a pulse before, inside and after the masked stretch. Every
       normalized spectrum of beam 1 inside the stretch must be zero and no
       other spectrum may be. The pulse of beam 1 inside the stretch must
       give no candidate and every other pulse must be found. Every record,
       counter and ring byte is compared with the model.
     - *Interface specification*: Configuration sets; *Front-end
       processing*: Channel statistics
   * - ``uc_restart_two_beams``
     - After a pulse in every beam, the input runs at full rate for 160
       periods so that the search falls behind it. Beam 0 then restarts
       3,000 samples ahead and beam 1 1,400 samples back, with the held
       packets and the resynchronizing packets of the two beams back to
       back. A pulse of beam 2 is still in the search at the restarts, and
       every beam has one more pulse after them. Every pulse must be found,
       and every record, counter and ring byte is compared with the model.
     - *Interface specification*: Sequence rules; *FDMT engines*:
       Scheduling, Resynchronization
   * - ``stress_memory_wrap``
     - four beams whose first samples lie 500 to 900 below 2^48, so that
       they start up to 400 periods apart and every pass of every beam
       crosses the wrap while the search runs. Every pass is on, reads
       return after 80 to 160 cycles and write responses stall at random,
       and ``m_axi_bvalid`` is also held low for 300 to 3,000 cycles at a
       time (one hold at a time, started in 4 % of the periods). Fault
       episodes of 16 periods in one beam at a time bring gaps of 1 to 12
       samples, a sample sent ahead of the one before it, flagged spectra
       and duplicates up to 200 samples old. An episode may instead silence
       its beam for 200 to 600 periods, so that the beam is lag-filled. A
       cut-out that waits for samples of a silent beam times out after a
       number of cycles that the model does not follow, so only a beam that
       owes no trigger or cut-out is silenced. Once in the run every beam loses 100 to 700 samples at the same
       sequence number. Pulses of passes 0 to 2 (S/N 20 to 45, widths 1 to
       32) follow each other in every beam. The input is held while the
       block is more than 10 blocks behind the model. Every record, cut-out
       byte, plane byte, ring byte and counter is compared with the model.
     - *Interface specification*: Sequence rules, Missing samples,
       Concurrent requests; *Back-end rules*
   * - ``stress_resync_commit``
     - the stimulus of ``stress_memory_wrap`` at 3 % holds, with three
       resyncs and five commits. A resync moves one beam 1,300 to 3,000
       samples back, or moves one beam 1,100 to 1,270 samples ahead with the
       others following, so that they are lag-filled and then bring a gap of
       about 256 samples, or moves every beam 1,500 to 6,000 samples ahead.
       Half of the resyncs are aimed up to 150 samples after a pulse's
       arrival, while its trigger can still be owed. Blocks in flight at a
       restart have no defined rows and a copy cut short by a new epoch
       stops where the DMA happens to be, so the test lets the block go idle
       before each resync and puts the resync off while a trigger or a
       cut-out is still owed. Each commit changes the detection threshold
       (S/N 7 to 10), the trigger threshold (S/N 10 to 16) and the pass
       enables, effective 10 to 300 samples past the newest sample, and is
       written 0 to 40 cycles after a header while the stream runs.
     - *Interface specification*: Sequence rules, Lag fill, Configuration
       sets; *Back-end rules*: Epochs and re-enabled passes, Copy and
       completion
   * - ``stress_search_reset``
     - the stimulus of ``stress_memory_wrap`` at 3 % holds with two commits
       in each half, the output stream held for 200 to 3,000 cycles in 1 %
       of the periods, and a search reset written halfway, once reads and
       write bursts are outstanding, at the start of a write-response hold
       of 400 to 2,500 cycles. A header waits on ``s_axis`` from the second
       cycle after the write. Every ``CONTROL`` read whose setup cycle lies
       before the first cycle after the clear must show ``SEARCH_RESET`` 1
       and every later one 0, and the header must be taken in the cycle
       after that first cycle. The beams then start again below the wrap.
       Records before the reset must equal the model as far as they go, and
       everything after it is compared in full.
     - *Interface specification*: Search reset, Configuration sets
   * - ``stress_mix``
     - everything above at once, with fault episodes every 25 to 80
       periods, holds of up to 5,000 cycles, and one resync and four commits
       in each half around the search reset. The loss of every beam is
       placed 10 to 60 periods ahead of the search reset, so that the reset
       meets the fills of every beam, and the beams start within 150
       periods of each other. ``+periods=N`` sets the length (1,400
       periods by default), so you can run it as a soak outside CI.
     - as above
   * - ``regs_map``
     - every register read after a hard reset that follows writes of other
       values, every read-write register written with all ones, all zeros,
       two patterns and one byte at a time, writes of all ones to every
       read-only, W1C and counter register, and reads and writes at 15
       addresses outside the map
     - *Interface specification*: Registers
   * - ``regs_counters``
     - every front-end counter driven by its own event and compared with the
       model, ``CNT_MEM_ERR`` by an injected read error, ``CNT_IN_STALL``
       counting every cycle of a full FIFO, every counter cleared by a write,
       ``CNT_HDR_ERR`` and ``HDR_ERR`` cleared one cycle before, in and one
       cycle after the cycle of their event, and 24 resyncs behind a held
       output for ``CNT_RESYNC_DROP``
     - *Interface specification*: Counters, Concurrent requests
   * - ``regs_irq``
     - each front-end event bit but ``RING_OVERRUN`` raised by its event with
       only its own enable set, with ``irq`` checked at every edge, and
       ``IRQ_ENABLE`` switched off and on while the bit is set
     - *Interface specification*: Global registers
   * - ``regs_hard_reset``
     - hard reset with a write burst open and reads outstanding, a packet
       waiting on ``s_axis`` and the ``CONTROL`` write in the first cycle
       after the synchronized release
     - *Interface specification*: Hard reset
   * - ``regs_search_reset``
     - search reset with a write burst open and reads outstanding while
       spectra keep arriving, ``CONTROL`` read back to back until done
     - *Interface specification*: Search reset
   * - ``regs_search_reset_fe``
     - the same search reset with the search idle and only the front end busy
     - *Interface specification*: Search reset
   * - ``regs_search_events``
     - two triggers at once for one cut-out slot, a release that frees it for
       a third trigger, whose copy is cut short by a resync of its beam, and a
       rate limit of zero, with every back-end event bit that these raise
       checked at ``irq``
     - *Interface specification*: DM-time plane and cut-out slots, Global
       registers; *Back-end rules*: Admission
   * - ``regs_cutout_bandwidth``
     - a gap of 1,024 samples in every beam while long cut-outs are queued,
       with the cut-out DMA's read and write beats counted over 11,008 cycles
       of the fill
     - *Memory manager*: Cut-out guarantee; *Back-end rules*: Admission
   * - ``regs_ring_overrun``
     - memory reads held from an idle search at sample 1,536 until the pass-1
       ring overwrites 12 samples a beam that its reader still needs, with
       the spectra around the hold flagged
     - *Front-end processing*: Ring writing
   * - ``regs_cluster_evict``
     - DM and width links of 0 with pass 0 only, and five bright pulses in
       one beam, so that more clusters open than the table holds
     - *Back-end rules*: Cluster table
   * - ``regs_late_drop``
     - the same pulses with every pass enabled, so that detections fall below
       the floor that an eviction has set
     - *Back-end rules*: Cluster closing and release
   * - ``regs_cutout_timeout``
     - input stopped while an admitted cut-out span still reaches past the
       last sample sent
     - *Back-end rules*: Cut-out DMA
   * - ``regs_commit_status_reset``
     - a commit accepted and one refused, a search reset, two commits
       accepted and another search reset, with ``COMMIT_STATUS`` compared with
       the model after each step and read as 0x100 after each reset,
       ``BANK_EFF`` of bank 0 reading 0 and the refusal kept in its event and
       counter
     - *Interface specification*: Search reset, Configuration sets
   * - ``regs_flagged_event``
     - ``IRQ_ENABLE`` bit 14 written and read back, three flagged spectra
       in beam 1 setting ``FLAGGED``, its clear by a write of one, and a
       fourth flagged spectrum raising ``irq`` with only ``FLAGGED`` enabled
     - *Interface specification*: Global registers, Sequence rules
   * - ``counter_saturation``
     - the saturating counter primitive at 32 and 10 bits, with random events
       and clears, a climb to the maximum held for 5,000 cycles, a clear in
       the cycle of an event and an asynchronous reset
     - *Interface specification*: Counters

Each of the four event tests checks that its counter equals the model's or the
specification's count, that the event bit sets, that ``irq`` rises when the
bit is enabled and falls one cycle after the write-one-to-clear, and that
every record still equals the model.

The use-case tests check the injector against the front-end model, which adds
the programs of each spectrum's own bank after normalization and smears each
pulse over every channel's share of the sweep. The ideal S/N of an injected
pulse comes from ``dv/tests/usecase_snr.py``, which works like the ideal of use
case 2. It takes the difference of the model's normalized spectra with and
without the pulse, shifts every channel back by the floating-point delay of
its centre at the pulse's true sweep, and applies a boxcar of the true width
near the arrival. The noise is the per-channel variance of the spectra without
the pulse. With zero-DM on, the noise of each spectrum sums to zero over the
channels, so a boxcar that takes ``k`` of ``C`` channels from a spectrum gets
the variance ``k - k^2 / C`` times the raw per-channel variance from it. The smear adds signal that a boxcar of the true width does not
collect, so a search that collects it can report more than the ideal.

The use-case tests gave these figures with seed 1.

.. list-table::
   :header-rows: 1

   * - Test
     - Figures
     - Result
   * - ``uc_bad_input``
     - 1,116 candidates, 27 triggers and 64 completions equal the model. 210
       candidates and 37 triggers were dropped on a full queue, 261 triggers
       by the rate limit, 994 clusters were evicted and 165 detections fell
       below the floor, each count equal to the model. Of 8,036 spectra sent,
       with 44 missing and 14 duplicated, every one was counted once.
     - pass
   * - ``uc_reconfig``
     - 9 commits were accepted and 1 refused. 24 candidates, 22 triggers, 22
       completions, 438,720 cut-out bytes and 1,462,784 ring bytes equal the
       model, with zero-DM subtraction on as after reset. 20 of 20 injected
       pulses reach 80 % of the ideal S/N, the same 20 in the model alone,
       with reported over ideal from 0.85 to 1.36.
     - pass
   * - ``uc_reconfig_no_zdm``
     - 19 of 20 injected pulses reach 80 % of the ideal S/N, as in the model
       alone, with every record and ring byte equal to the model. Seed 2
       also gives 19 of 20.
     - pass
   * - ``uc_cutouts``
     - The trigger latency is 141 periods on average and 201 at worst over 16
       pulses, with the input paced at 300 cycles a period. The four longest
       spans were admitted together, and 417,600 cut-out bytes equal the
       model's pass-0 ring.
     - pass
   * - ``uc_reset_traffic``
     - The hard reset met 6 reads and a write burst open, and the first
       header was taken one cycle after the ``ENABLE`` write, on the tree
       before ``s_axis_tready`` was registered. The search
       reset, written with 2 reads and 4 write bursts outstanding, finished
       190 cycles later, and the waiting header was taken at the edge of the
       last ``CONTROL`` read that still showed it busy, which the register
       timing allows. 4 candidates, 4 triggers and 4 completions equal the
       model after both resets, and all 4 pulses were found.
     - pass
   * - ``uc_interferer``
     - The interferer in beam 1 left 5 candidates. Four closed by the window
       limit with spans of 279 to 366 samples, and the last closed by the
       time link after the interferer stopped. The six pulses left 103 to 250
       periods after their tail. 11 candidates, 11 triggers, 11 completions,
       161,472 cut-out bytes and 1,299,200 ring bytes equal the model.
     - pass
   * - ``uc_release_first_cycle``
     - ``CUTOUT_RELEASE`` read 0x5A after the write with its setup cycle in
       reset and 0x00 after the write with its access cycle in reset, both
       equal to the model. The pulse left 1 candidate, 1 trigger, 1
       completion and 12,608 cut-out bytes equal to the model.
     - pass
   * - ``uc_cutout_slot_wrap``
     - 334 cut-outs were admitted and completed in three rounds, completion
       ``k`` in slot ``k mod 255`` across the wrap of ``CUTOUT_FILL``, and
       334 candidates, 334 triggers, 334 completions and their cut-out bytes
       equal the model. After a search reset the next 4 completions went on
       from slot 79, and after a second one with ``CUTOUT_SLOTS`` at 3 (the
       pointer then at 83) the 3 completions took slots 0, 1 and 2. The run
       takes about 1.05 million cycles.
     - pass
   * - ``uc_cutout_time_refused``
     - The new epoch of beam 0 put ``finish - first`` 10 periods below
       14,336, and its trigger was admitted (flags 0x01). That of beam 1 put
       it 3 periods above, and its trigger was refused by the time rule
       (flags 0x02). The admitted cut-out belongs to a cluster of the old
       epoch, so it completes with status 1. 2 candidates, 2 triggers, 1
       completion and the counters equal the model.
     - pass
   * - ``uc_gap_passes_off``
     - Every pass is off for 33,792 samples while each beam sends one sample
       in 64. After the passes return, the plane (131,072 bytes), 4
       candidates, 4 triggers, 4 completions and their 48,960 cut-out bytes
       equal the model, and 4 of 4 pulses are found. The input FIFO peaks at
       512 of 512 entries, because the test feeds faster than real time.
     - pass
   * - ``uc_restart_backward``
     - Beam 0 misses 40 samples and restarts 1,400 samples back. The plane
       just ahead of the old gap and at the end (131,072 bytes each), 6
       candidates, 6 triggers, 6 completions and 122,368 cut-out bytes equal
       the model, and 6 of 6 pulses are found, the three of beam 0 among
       them.
     - pass
   * - ``uc_output_priority``
     - After the first hold, 17 triggers left first (the first of them
       already shown), then 2 completions, the 20 candidates and the other
       18 completions. 3 triggers were dropped on the full queue and all 20
       completions came. After the second hold, a resync already shown, 4
       triggers, 2 completions, 16 resyncs, 4 candidates and 2 completions
       left in that order, and 3 resync records were dropped. 24 candidates,
       21 triggers, 24 completions, 334,464 cut-out bytes and 423,424 ring
       bytes equal the model. 185 CPU seconds on a loaded machine (958,044
       cycles).
     - pass
   * - ``uc_mem_errors``
     - 15 read beats and 18 write bursts were answered with SLVERR or
       DECERR, 3 reads and 3 writes in each region and 3 slot writes, and
       ``CNT_MEM_ERR`` read 33. 8 candidates, 8 triggers, 8 completions,
       97,792 cut-out bytes, 131,072 plane bytes and 751,104 ring bytes equal
       the model. 86 CPU seconds.
     - pass
   * - ``uc_reset_held_record``
     - The reset was written with 12 cut-outs owed and a trigger record held
       after its first word. ``SEARCH_RESET`` read 1 through the hold, the
       clear came 12 cycles after the output opened, and only the held record
       left. After the reset 4 candidates, 4 triggers and 4 completions equal
       the model, the first in the slot after the 12 taken. 144 CPU seconds
       on a loaded machine.
     - pass
   * - ``uc_counters_live``
     - Each front-end counter was cleared 326 times under traffic. The reads
       before the clears and the last values add up to the model's counts
       exactly (5,820 spectra, 20 gap samples, 16 flagged and 133
       duplicates), so no event fell between a read and its clear. 12
       candidates, 12 triggers and 12 completions equal the model. 90 CPU
       seconds on a loaded machine.
     - pass
   * - ``uc_mask_beam_commit``
     - Both commits were accepted. All 400 normalized spectra of beam 1 in
       the stretch were zero, and no other spectrum was. 11 of 12 pulses
       were found, the missing one being the pulse of beam 1 inside the
       stretch. 15 candidates, 11 triggers, 11 completions, 167,232 cut-out
       bytes and 862,720 ring bytes equal the model. 105 CPU seconds on a
       loaded machine (585,584 cycles).
     - pass
   * - ``uc_restart_two_beams``
     - At the restarts ``CNT_BLOCKS`` read 165 with 184 blocks due. 9 of 9
       pulses were found, and 10 candidates, 10 triggers, 10 completions,
       117,376 cut-out bytes and 771,072 ring bytes equal the model, but
       ``CNT_BLOCKS`` read 469 against 475 in the model (see *Known
       issues*). 110 CPU seconds on a loaded machine (622,930 cycles).
     - fail

The register and reset tests gave these figures with seed 1.

.. list-table::
   :header-rows: 1

   * - Test
     - Figures
     - Result
   * - ``regs_map``
     - 94 registers at their reset values, 45 read-write registers with
       their masks and byte strobes, ``pslverr`` at 15 addresses outside the
       map
     - pass
   * - ``regs_counters``
     - ``HDR_ERR`` and its counter are set 2 cycles after the header is
       taken, and both read 1 after a clear one cycle before or in the cycle
       of the event and 0 after a clear one cycle later; ``CNT_IN_STALL``
       grows by one a cycle under a full FIFO; 7 of 24 resync records dropped
       behind the queue of 16
     - pass
   * - ``regs_irq``
     - 13 event bits raised and cleared; ``irq`` low from the second edge
       after each clear or after ``IRQ_ENABLE`` drops the bit, and high from
       the second edge after ``IRQ_ENABLE`` adds a bit that is set
     - pass
   * - ``regs_hard_reset``
     - reset with a write burst open, 5 writes and 3 reads outstanding; the
       first beat taken two cycles after the ``ENABLE`` write
     - pass
   * - ``regs_search_reset``
     - reset written with a write burst open, 5 writes and 3 reads
       outstanding; 806 cycles later ``a_trl_hold`` and ``a_in_hold`` of the
       off-chip FDMT checker fire
     - fail
   * - ``regs_search_reset_fe``
     - clear 116 cycles after the write, first header taken in the cycle
       after the clear; 13 bursts issued between the write and the clear
     - pass
   * - ``regs_search_events``
     - two triggers for one slot flagged 0x01 (slot 0) and 0x04, the
       released slot taken by the third trigger, whose completion has status
       1 after the resync; 7 back-end event bits at ``irq``
     - pass
   * - ``regs_ring_overrun``
     - 48 overruns counted (12 a beam), the count that the ring rule gives
       with 3 samples of block overlap, unchanged after reads resume
     - pass
   * - ``regs_cluster_evict``
     - 169 evictions, the model's count, and 169 candidates with the
       evicted flag
     - pass
   * - ``regs_late_drop``
     - 121 late drops, the model's count
     - pass
   * - ``regs_cutout_timeout``
     - completion status 2 about 17,450 cycles after the trigger record (the
       wait limit is 16,384), 9,856 slot bytes equal to the stored history
       and zeros after the last sample sent
     - pass
   * - ``counter_saturation``
     - about 2.1 million cycles with no error
     - pass
   * - ``regs_commit_status_reset``
     - ``COMMIT_STATUS`` 0x313 after a refused commit and 0x100 after the
       search reset, 0x720 after two accepted commits and 0x100 after the
       second reset, 0x310 after the next commit, each equal to the model
     - pass
   * - ``regs_flagged_event``
     - ``IRQ_ENABLE`` bit 14 read back after a write of 1, ``EVENT`` read
       0x4000 after three flagged spectra (``CNT_FLAGGED`` 3, equal to the
       model), the bit cleared by a write of one, and a fourth flagged
       spectrum raised ``irq``
     - pass
   * - ``regs_cutout_bandwidth``
     - 1,010 beats read and 1,016 written by the DMA in 11,008 cycles of the
       fill (0.0918 and 0.0923 a cycle, about 1.8 times 2 GB/s) with cut-outs
       queued throughout, 5,450 beats written by the ring writer, no input
       stall and a FIFO high-water mark of 76 with a period every 1,600
       cycles
     - pass

The stress groups ran on seeds 1 to 6, one run at a time on the normal
harness. Each figure gives the range over the six seeds. The records are
those of the whole run, before and after the search reset.

.. list-table::
   :header-rows: 1

   * - Test
     - Figures
     - Result
   * - ``stress_memory_wrap``
     - 38 to 54 write-response holds and 11 to 14 fault episodes a run. 10
       to 14 candidates, 8 to 13 triggers and 8 to 13 completions, 434 to
       568 blocks and 885,632 to 1,092,608 ring bytes equal the model.
       ``IN_FIFO_HWM`` 311 to 420 of 512, 36 to 45 CPU seconds.
     - pass
   * - ``stress_resync_commit``
     - 3 resyncs, 5 commits (3 refused for reason 3 over the six seeds) and
       24 to 43 holds a run. 1 to 8 candidates, 1 to 7 triggers and 1 to 7
       completions, up to 3 of them incomplete after a resync with the
       trigger owed, 350 to 552 blocks and 402,368 to 918,336 ring bytes
       equal the model. ``IN_FIFO_HWM`` reaches 512 of 512 during the lag
       fills, 33 to 54 CPU seconds.
     - pass
   * - ``stress_search_reset``
     - 39 to 46 write-response holds, one of them across the search reset,
       13 to 19 output holds and 4 commits a run. On every seed the header was taken exactly one cycle
       after the first cycle in which ``SEARCH_RESET`` read 0. 6 to 12
       candidates, 5 to 10 triggers and 5 to 10 completions equal the
       model, 42 to 46 CPU seconds.
     - pass
   * - ``stress_mix``
     - 2 resyncs, 5 or 6 commits, 31 to 37 holds and 8 to 17 output holds a
       run. 1 to 7 candidates, triggers and completions equal the model,
       with ``IN_FIFO_HWM`` 502 to 512 of 512. 36 to 66 CPU seconds, 57 on
       seed 1, the seed of its group.
     - pass

The stress groups compare what the model predicts, so their stimulus keeps
away from the few outcomes that the specification leaves to timing. A resync
waits until the block is idle and no trigger or cut-out is owed. It then
waits ``4 * IN_FIFO_DEPTH + 1,088`` cycles, beyond the settling time after
which the block retires a bank, and the model takes over every bank that the
block has freed before a beam moves back. Without the wait, a beam that moves
before the oldest committed set makes the model count a bank as needed that
the block had already freed. When every beam moves ahead, the newest beam
moves first, so that no resync lag-fills a beam just before its own resync.
Whether the block runs the blocks that such a fill completes is left to
timing (*FDMT engines*, section Scheduling). A beam is
silenced only while it owes no cut-out, because a cut-out that waits for its
samples times out after ``CUT_WAIT_CYCLES`` of no progress. The header of the
search reset is shown only from the second cycle after the ``CONTROL`` write,
because a header in the cycle after the access cycle can still be taken by
the old search, as ``s_axis_tready`` is registered behind the bit.

The cut-out guarantee of *Memory manager* holds while the DMA has a burst
waiting, which cannot be seen at the ports. ``regs_cutout_bandwidth``
therefore fails only below the 0.0267 beat a cycle (65,536 bytes a sample
period) that the admission rule of *Back-end rules* counts on, and prints the
share against 2 GB/s. The memory model keeps the port below saturation, so the
DMA gets more than its guarantee there. The four counters that no other test
reaches are raised by ``regs_ring_overrun``, ``regs_cluster_evict``,
``regs_late_drop`` and ``regs_cutout_timeout``. Saturation is tested on the
counter primitive in ``counter_saturation``, because the specification gives
no way to preset a counter and the fastest counter needs 4.3 x 10^9 cycles to
saturate. A slot
release in the cycle of an admission is not tested either, because the
admission cycle cannot be placed from the ports.

The search tests pace the input at 300 cycles a period, which the search keeps
up with in the small configuration. With seed 1, ``search_fidelity`` finds 24
of 24 pulses at 80 % of the ideal S/N or above, reported over ideal from 0.81
to 1.57, and every record equals the model's. The ratios above 1 belong to
narrow pulses in pass 2. Their ideal uses a boxcar of the true width, although
the pulse is smeared within each channel, while pass 2 collects the smeared
pulse in one or two samples. Tests that are planned but not written yet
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

Full-size runs
--------------

The tests of the table below, in ``dv/tests/top_accept.cpp``, run the
top-level harness at full size. The ``full4`` build (``rtl/full4.f``) has
four beams with the full channel and delay counts, and the ``full`` build
(``rtl/full.f``) is the 32-beam instance. A simulated period of 32 beams
takes seconds, so these tests are not part of ``make test``. In every build
the harness reads the beam, channel and delay counts, ``IN_FIFO_DEPTH`` and
``GAP_QUEUE_DEPTH`` from the configuration package that it is built with.
``dv/tb/tb_public.vlt`` makes these constants visible to the C++ code.

Every test sends Gaussian noise (mean 64, sigma 5) into every beam from
sample 4,096 on and adds dispersed boxcar pulses where the run is long enough
for their rows to report. A pulse has no smearing within a channel, and its amplitude in each channel is its true S/N times sigma divided
by the square root of the channel count times its width. The harness serves
memory as in the small tests, with reads returned 80 to 160 cycles after the
request and 20 % of the write responses stalled by up to 64 cycles. At the end
every candidate, trigger and completion record of each beam and kind must
equal the search model chain's in order, and ``CNT_BLOCKS`` must equal the
model's block count. The end-of-test checks of the harness follow.
``accept_common_gap_realtime`` and ``accept_gap_wait_realtime`` differ: they
send the beamformer's own noise, turn every pass off through bank 0 and check
the front end only, so that they end once the ring writer has filled the
gaps. ``accept_gap_flap_realtime`` and ``accept_gap_flap_five_realtime`` do
the same by default, because with every pass on the search needs about 14
million cycles for the blocks of the outage before the end-of-test checks can
start. With ``+search=1`` they keep every pass on, as at reset, so that the
search's memory traffic meets the fills, wait for the front end alone before
the fill checks and then for the whole block to go idle (within 32 million
cycles).

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - What it runs
     - Pass rule
   * - ``full_search``
     - ``full4``
     - per beam two pass-0 pulses, one pass-1 and one pass-2 pulse, S/N 12
       to 100 and widths 1 to 64, each arriving once its row group reports,
       at 2,400 cycles a period with a lead limit of 256 periods
     - 95 % of the pulses reach 80 % of the ideal S/N, every trigger within
       512 periods of the tail
   * - ``accept_throughput``
     - ``full``
     - spectra offered as fast as the block takes them, after a warm-up of
       one sweep (8,192 periods), four windows of 1,024 periods
     - work per period at most 30,720 cycles in every window, traffic and
       bursts as below
   * - ``accept_realtime``
     - ``full``
     - a spectrum of every beam every 38,400 cycles for 4,096 periods after
       64 periods of warm-up
     - no input stall, input FIFO below its depth, traffic under 24 GB/s,
       mean read burst of 8 beats or more, every trigger within 512 periods
       of the tail
   * - ``accept_common_gap_realtime``
     - ``full``
     - every beam at sample 50,000, 4,000 cycles later at 51,001 (a gap of
       1,000 samples in every beam, ``LAG_LIMIT`` 256), then a spectrum of
       every beam every 38,400 cycles for 8 periods (``+periods=N``)
     - ``CNT_IN_STALL`` 0, ``IN_FIFO_LEVEL`` at most an eighth of the depth
       at the end of every period, ``CNT_GAP_SAMPLES`` plus
       ``CNT_LAG_SAMPLES`` equal to 32,000
   * - ``accept_gap_wait_realtime``
     - ``full``
     - the stimulus of ``accept_common_gap_realtime``, then samples 51,004 to
       51,007 and 51,012 to 51,015 missing in every beam while the fills run,
       28 periods in all (``+periods=N``), as in ``fe_gap_wait_beams``
     - ``CNT_IN_STALL`` 0, ``IN_FIFO_HWM`` at most 3,700 (one wait and one
       period of input back to back), ``CNT_GAP_SAMPLES`` plus
       ``CNT_LAG_SAMPLES`` equal to 32,256
   * - ``accept_gap_flap_realtime``
     - ``full``
     - ``LAG_LIMIT`` 256, every pass off (on with ``+search=1``). Every beam at sample 50,000, then
       at 51,001 at T0, 4,000 cycles later, then a spectrum of every beam at
       T0 + 38,400 k with samples 51,003, 51,005 and 51,007 for k = 1 to 3
       and 51,008 on from k = 4, up to k = 10
     - ``CNT_IN_STALL`` 0, ``IN_FIFO_LEVEL`` 0 at the end of every period
       from T0 on, ``IN_FIFO_HWM`` at most 2,144 (the 32 packets of one period with a gap
       and a lag-fill item for every beam) from T0 + 38,400 on, after the two
       opening bursts, ``CNT_GAP_SAMPLES`` plus ``CNT_LAG_SAMPLES`` equal to
       32,096
   * - ``accept_gap_flap_five_realtime``
     - ``full``
     - as ``accept_gap_flap_realtime`` with five single losses a beam
       (51,003 to 51,011 in steps of 2), up to k = 12
     - as ``accept_gap_flap_realtime``, with 32,160 missing samples

Work measures
~~~~~~~~~~~~~

The work per period of ``accept_throughput`` is the target figure. The input
stream has no valid gaps, so the block takes spectra as fast as its input FIFO
drains. A period is held back only while the model has run more than 512
periods of blocks (896 blocks at 32 beams) beyond ``CNT_BLOCKS``,
because the ring writer never waits for readers and would otherwise overrun
the pass-1 ring. The limit does not bind while the search keeps up with the
front end. ``CNT_BLOCKS`` is read every 256 cycles. Period ``n`` is complete
at the first read at which ``CNT_BLOCKS`` reaches the number of blocks, over
every beam and pass, that end at or before sample ``n``. The work per period
of a window is the cycles from the completion of period ``n`` to that of
period ``n + 1,024``, divided by 1,024. It is taken at every 128th period
from the end of the warm-up, and the side-by-side windows are also printed as
they complete. Because the block always has input waiting, a cycle
in which it idles adds to the figure.

``accept_realtime`` measures the load of each stage at the real rate.
``STATUS`` is read every 64 cycles, and a stage is busy in a sample when its
idle bit is 0: bit 4 for the front end, bit 5 for the search (FDMT, trial and
clustering) and bit 1 for the memory manager. The busy cycles a period are the
busy samples times 64, divided by the periods. The search idle bit stays 0
while a block whose samples are durable waits to start, so a stage cannot
lower its figure by waiting. The test also prints the largest backlog, the
blocks due minus ``CNT_BLOCKS`` at the start of a period.

Memory traffic is the beats taken on both data channels, times 64 bytes,
per period of 64 us, so it is the rate at the real input rate in either test.
In ``accept_throughput`` the beats are counted between the completions of the
first and the last measured period, because the input runs ahead of the work
there. The mean read burst is the read beats divided by the read bursts of the memory
model. The trigger latency of a pulse is the newest sample taken in when the
first trigger near the pulse leaves ``m_axis``, minus the pulse's last sample
at the bottom of the band. At a pace other than 38,400 cycles it is in periods
of that pace and is also printed in cycles.

Running the full-size tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~

You run one test with its build, name and seed, and any options::

   dv/tests/run_full_top.sh full accept_throughput 1 +warmup=64 +window=128

The script builds the harness into ``build/top_full4_t4`` or
``build/top_full_t4`` (``TOP_VERIF_DIR`` overrides it), runs the test with
random initial state and stops it after ``FULL_TIMEOUT`` seconds (a day by
default). The RTL is built with four Verilator threads, with the model still
in lock step on the main thread and the assertions on. ``TOP_VERIF_THREADS=N``
builds with N threads into ``build/top_full_tN`` (or ``build/top_full4_tN``),
and ``TOP_VERIF_THREADS=1`` without threads into ``build/top_full`` (or
``build/top_full4``). The evaluation code is compiled at ``-O2``
(``TOP_VERIF_FAST_OPT`` sets another level) and the constructors at ``-O1``.
``dv/tb/tb.mk`` keeps the build options in ``options.txt`` beside the binary
and rebuilds the harness, objects included, when they change. The full-size
harness is built with ``--savable`` so that it can write checkpoints (see
Checkpoints below), and ``TOP_VERIF_SAVABLE=0`` builds it without. The small harness of ``make test``
compiles its evaluation at ``-O2`` on one thread, with its constructors at ``-O0``, and
``run_top.sh`` builds it with ``--savable`` as well. ``make top-full4`` runs ``full_search`` and
``make accept`` runs the four ``accept_`` tests with their defaults.
``make top-full4`` and ``make fidelity-full`` build the ``full4`` harness under ``BUILD`` and honour ``TOP_VERIF_THREADS``, so both use one
build.

.. list-table::
   :header-rows: 1

   * - Option
     - Test
     - Meaning
   * - ``+warmup=N``
     - ``accept_throughput``, ``accept_realtime``
     - periods before the measurement
   * - ``+window=N``, ``+windows=N``
     - ``accept_throughput``
     - window length and count; a window other than 1,024 periods fails the
       test after its figures are printed
   * - ``+lead=N``
     - ``accept_throughput``, ``full_search``
     - periods of blocks that the input may run ahead (512 and 256)
   * - ``+pace=N``
     - ``accept_realtime``, ``full_search``
     - cycles a period (38,400 and 2,400)
   * - ``+periods=N``
     - ``accept_realtime``
     - periods measured
   * - ``+cycles=N``
     - all
     - watchdog limit in cycles
   * - ``+checkpoint=PATH``
     - ``accept_throughput``, ``accept_realtime``
     - write a checkpoint to ``PATH`` and ``PATH.rtl`` whenever the input
       reaches a boundary
   * - ``+checkpoint_every=N``
     - ``accept_throughput``, ``accept_realtime``
     - periods between boundaries, counted from the end of the warm-up
       (1,024)
   * - ``+stop_after=N``
     - ``accept_throughput``, ``accept_realtime``
     - stop after writing N checkpoints, print ``INCOMPLETE`` and exit with
       status 3
   * - ``+resume=PATH``
     - ``accept_throughput``, ``accept_realtime``
     - start from the checkpoint at ``PATH`` in place of reset
   * - ``+dump=PATH``
     - ``accept_throughput``, ``accept_realtime``
     - write every record taken and the memory image to ``PATH`` at the end,
       for a byte-wise comparison of two runs

Checkpoints
~~~~~~~~~~~

A long acceptance run can be stopped at a window boundary and resumed later
from a checkpoint. The RTL state goes to ``PATH.rtl``, written by Verilator's
save and restore, and the testbench state to ``PATH``. The testbench part
holds the AXI4 memory model with its pages, bursts in flight and random
state, the beamformer, the stream driver with its queued packets, the output
sink, the model chain in lock step (ingest, front end, rings, FDMT and back
end), the stimulus with its pulses and random state, the records taken, the
``CNT_BLOCKS`` samples and the counters of the harness. A checkpoint is
written when the input reaches the end of a window, every 1,024 periods
after the warm-up, before the periods of the next window are offered. Both
files are written under temporary names first and then moved into place, so
a run stopped while it writes keeps the previous checkpoint. The file names
the build, test and seed, and holds the test options, and a resume with
other ones fails.

You run the 4,096-period throughput acceptance in parts with
``make accept-part``. Each call resumes from ``build/accept/accept_throughput.ckpt``
when that file exists, offers one more window of 1,024 periods, writes the
checkpoint again and stops. The first call also runs the warm-up of 64
periods. The call that offers the last window settles the search, compares
every record with the model, runs the final checks and prints ``PASS`` or
``FAIL``. A call that stops at its checkpoint prints ``INCOMPLETE`` and exits
0. ``ACCEPT_PART_WINDOWS=N`` offers N windows a call,
``ACCEPT_TEST=accept_realtime`` splits the real-rate test the same way, and
``ACCEPT_CHECKPOINT`` names another file. Delete the checkpoint to start
again from reset.

.. code-block:: sh

   make accept-part        # warm-up and window 1, then stop
   make accept-part        # window 2, then stop
   make accept-part        # window 3, then stop
   make accept-part        # window 4 and the final checks

Verilator 5.052 writes save code for the queues, wide words and unpacked
structs of the checker scoreboards but has no operators for them, so a
``--savable`` build of this design does not compile by itself.
``dv/tb/tb_savable.h`` supplies them and is added to the generated
precompiled header with ``--compiler-include``. The testbench sources then
use that header too, so a savable build must take its ``-O`` levels from
the generated makefile (``TOP_VERIF_OPT`` empty), as ``run_full_top.sh``
does. ``--savable`` cannot be combined with ``--coverage``, so the coverage
builds of ``make test`` stay without it. The DPI probes keep no state for
the acceptance tests, and the checkpoint is taken between two edges, so no
DPI state needs saving.

A savable build evaluates exactly as a plain one. In the small configuration
every generated evaluation file (93 files) is byte-for-byte the same in both
builds, and only the constructor files and the headers gain the save and
restore functions. Those cost build time. The full savable build took 19
minutes under a load of 11 to 13, with one compile alone taking 8 minutes
and 1.2 GB, against 6 minutes for the plain build under a load near 6.

A resumed run gives the same records and memory bytes as an unbroken one.
Each comparison below ran the test once unbroken, then once stopped at a
checkpoint and once resumed from it, with ``+dump`` on both ends. The small
harness was built with ``TOP_VERIF_SAVABLE=1``, an empty ``TOP_VERIF_OPT``
and ``-O1`` through ``TOP_VERIF_MAKEFLAGS``. The group
``checkpoint_accept_throughput`` of ``make test`` (``dv/tests/run_checkpoint.sh``)
repeats the first comparison on every run, on the savable normal build of the
small harness in ``build/top_verif`` that the other top-level groups use, and
fails on any difference. It runs
without coverage, because Verilator cannot combine ``--savable`` with
``--coverage``. The savable ``full`` harness ran the 40 periods of
``accept_throughput +warmup=8 +window=16 +windows=2`` unbroken and printed
the same lines at the same cycles as the plain build, but no full-size run has
yet been stopped and resumed. The
records, the whole memory image (every page touched, with its written-byte
mask) and every line that the test prints after the resume point, apart
from the simulation rates, were equal.

.. list-table::
   :header-rows: 1

   * - Build and test
     - Options
     - Stopped at
     - Compared
   * - ``small``, ``accept_throughput``
     - ``+warmup=64 +window=1024 +windows=3``
     - sample 5,184 (1,088 of 3,136 periods), cycle 72,170
     - 38 records (14 candidates, 12 triggers, 12 completions), 684
       blocks and a memory image of 2,143,760 bytes, pass in both runs
   * - ``small``, ``accept_realtime``
     - ``+pace=500 +warmup=64 +periods=2048``
     - sample 5,184 (1,088 of 2,112 periods), cycle 544,140
     - 18 records (6 of each kind), 460 blocks, the ``STATUS`` samples and
       a memory image of 1,625,744 bytes, pass in both runs

Simulation speed
~~~~~~~~~~~~~~~~

Speed is measured on the ``full`` harness with ``accept_realtime +warmup=32
+periods=8`` (40 periods, 1,702,718 cycles, 32 blocks searched, every record
and block equal to the model), with no trace and the assertions on. You run the
binary of the build folder directly::

   build/top_full_t4/mfrb_top_test +test=accept_realtime +seed=1 \
     +verilator+rand+reset+2 +verilator+seed+1 +warmup=32 +periods=8

Every eighth period and at its end the test prints the simulated cycles a
second of wall-clock time and of CPU time, the latter summed over all threads.
The wall-clock figure follows the load of the machine. On a shared machine the
CPU-time figure of a build without threads is the steadier one, although it
also falls under load. The real-rate acceptance run is 4,160 periods (4,096
after a warm-up of 64), or 159.7 million cycles, so it needs 3.5 hours at
12,500 cycles a second. The last column gives the hours of that run at the
measured rates, wall-clock first.

.. list-table::
   :header-rows: 1

   * - Build of the ``full`` harness
     - Load average (8 cores)
     - Cycles a second
     - Cycles a CPU second
     - Acceptance run
   * - ``-O1``, no threads, earlier measurement
     - near 8
     - 2,831
     - not recorded
     - 15.7 h
   * - ``-O1``, four threads, earlier measurement
     - near 8
     - 5,010 (3.5 cores busy)
     - not recorded
     - 8.9 h
   * - ``-O1``, no threads
     - 17 to 20
     - 1,799
     - 4,333
     - 24.7 h, 10.2 h
   * - ``-O1``, no threads, beside the next row
     - 14 to 31
     - 1,145
     - 3,997
     - 38.8 h, 11.1 h
   * - ``-O2``, no threads, beside the row above
     - 14 to 31
     - 1,159
     - 4,037
     - 38.3 h, 11.0 h
   * - ``-O2``, no threads, beside the next row
     - 18 to 28
     - 1,047
     - 3,966
     - 42.4 h, 11.2 h
   * - ``-O1``, no threads, RAM checker with fixed arrays (its present form),
       beside the row above
     - 15 to 28
     - 1,085
     - 4,371
     - 40.9 h, 10.2 h
   * - ``-O1``, no threads, partly beside the next row
     - 9 to 14
     - 2,774
     - 4,387
     - 16.0 h, 10.1 h
   * - ``-O2``, four threads
     - 9 to 13
     - under 930, stopped after 5.5 minutes before cycle 307,268
     - 675 CPU seconds for those cycles
     - not projected
   * - ``-O2``, four threads
     - 21 to 27
     - under 550, stopped after 9 minutes before cycle 307,268
     - 276 CPU seconds for those cycles
     - not projected

None of these builds reaches 12,500 cycles a second, so the 3.5-hour target
is missed. In these runs the four-thread build was slower than one thread,
unlike the earlier measurement at a load near 8. Under a load of 9 to 13 it
kept two cores busy and still simulated fewer than 930 cycles a second, with
94,734 involuntary context switches in 5.5 minutes. Its threads meet at every
evaluation, and on a machine with more runnable jobs than cores a thread that
is descheduled holds up the others. Run side by side over the whole command,
the ``-O1`` and ``-O2`` builds simulated 3,997 and 4,037 cycles a CPU second,
so ``-O2`` gives no measurable gain here. Over the first 614,468 cycles side
by side, ``-Os`` simulated 4,087 and 4,264 cycles a CPU second against 4,497
and 4,667 at ``-O1``. The generated evaluation code is about 51 MB of C++,
far beyond the caches, which is the likely reason that the optimization level
matters so little. A ``-O2`` build takes 11 to 20 minutes with two or three
compile jobs on a loaded machine, against 2 to 8 minutes at ``-O1``.

The table below gives where the time goes, from ``perf record`` over 40 s of
the measurement command on the ``-O1`` build without threads, while the front
end ran and before the first FDMT block (cycles 0 to about 150,000). Each
generated function is charged to the part of the hierarchy whose signals it
mostly refers to. At ``-O2`` the compiler merges these functions into a few
large ones, so that build gives no split.

.. list-table::
   :header-rows: 1

   * - Part
     - Share of samples
   * - RAM checker (``mfrb_ram_chk``, one for every RAM wrapper)
     - 13.7 %
   * - other bound checkers and the harness probes
     - 11.1 %
   * - sampled values of the assertions
     - 8.3 %
   * - assertion enable tests
     - 2.4 %
   * - ring writer, mostly its 96 ring trackers
     - 13.9 %
   * - on-chip FDMT engine with its history and block RAMs
     - 11.2 %
   * - FDMT scheduler, input reader and off-chip engine
     - 8.2 %
   * - trial unit
     - 7.5 %
   * - memory manager
     - 4.5 %
   * - clustering
     - 3.4 %
   * - ctrl
     - 2.1 %
   * - other units
     - 6.9 %
   * - Verilator runtime (queues and commit queues)
     - 2.1 %
   * - memory allocation and copies (libc)
     - 4.2 %
   * - harness, model in lock step, AXI4 memory model and stimulus
     - 0.7 %

The harness, the model, the memory model and the stimulus take under 1 % of
the time, so none of them was changed. No unit spends its time in a loop over
a whole table. The design's share is spread over replicated logic, such as
the 96 ring trackers and the RAM banks of the on-chip engine, which the
synthesizer pays for too. The largest single item was the RAM checker, which
then kept an associative shadow and a queue of wide expected words for every
RAM wrapper and allocated memory on every edge. It now keeps a fixed shadow
array, one written bit a word and a shift register of ``READ_LATENCY``
expected words, which make the same checks (see Checker cost in simulation).
Built at ``-O1``, that form gave the same result on the measurement command
at 10 % more cycles a CPU second than the ``-O2`` build run beside it. In a four-thread
``-O2`` build under load, the four threads took 21, 20, 16 and 14 % of the
samples, the serial part of each evaluation 10 % and threads waiting for work
15 %.

A ``perf record`` of the two-thread ``-O2`` build over ``accept_throughput
+warmup=8 +window=16 +windows=2`` (40 periods, 767,930 cycles, 32 blocks
searched) gives the split below, at a load of 7 to 9. The testbench is again
under 1 %, so no part of it was changed for speed. On this run the plain
build simulated 4,296 cycles a second (2,316 a CPU second) at a load of 7 to
9, and the savable build 1,419 (1,209) at a load of 11 to 12. ``--savable``
leaves the evaluation code unchanged (see Checkpoints), so the difference is
the load of the machine.

.. list-table::
   :header-rows: 1

   * - Part
     - Share of samples
   * - generated evaluation code of both threads
     - 67.8 %
   * - worker thread waiting for work
     - 14.9 %
   * - sampled values of the assertions
     - 8.2 %
   * - Verilator queues of the checkers
     - 2.3 %
   * - memory allocation and copies (libc)
     - 2.3 %
   * - assertion enable tests
     - 1.9 %
   * - AXI4 memory model
     - 0.6 %
   * - harness, model chain and stimulus
     - 0.3 %
   * - kernel and other libraries
     - 1.8 %

The ``full4`` harness was timed earlier on the first 256 periods of
``fidelity_full`` (``+dense=1``) under a load of 14 to 31. Built with two
threads it simulated 280 to 1,320 cycles a second, falling as the load rose,
and built without threads 3,500 to 4,800. Every cycle waits for all threads,
so on a machine with more runnable jobs than cores you should build the
full-size harness with ``TOP_VERIF_THREADS=1``.

The full-size FDMT testbench (``FDMT_CONFIG=full dv/unit/fdmt/run.sh``) is
built at ``-O2`` with four threads (``FDMT_THREADS`` sets the count) into
``build/fdmt_verif/full_t4``. It built in 7.5 minutes under a load near 20
and ran ``load`` for 8 minutes before it was stopped, so no rate is given for
it. The ``full4`` harness was not rebuilt with the new options.

Results
~~~~~~~

The runs below used seed 1 on a shared machine, where the ``full4`` harness
simulated 2,600 to 7,600 cycles a second and the ``full`` harness 1,400 to
5,200. The runs of the table used the tree before the injector and the current
row-statistics rules, apart from the second ``full_search`` row and the
``fidelity_full`` row, which ran on the current tree. The full
acceptance run, a sweep of warm-up and 4,096 periods of 32 beams, has not been
run. At these speeds it needs an estimated 14 to 50 hours,
so the 32-beam runs were shortened as the table gives. In every run the
records and ``CNT_BLOCKS`` equalled the search model chain and the end-of-test
checks passed.

.. list-table::
   :header-rows: 1

   * - Test and build
     - Options
     - Result
     - Figures
   * - ``full_search``, ``full4``
     - defaults, 5,376 periods, 14.3 million cycles
     - fail (fidelity)
     - 20 candidates, 14 triggers and 14 completions; 7 of 16 pulses at 80 %
       of the ideal S/N (pass 0: 4 of 8, pass 1: 1 of 4, pass 2: 2 of 4),
       ratios 0.56 to 1.08; trigger latency mean 323.5 and worst 421 periods
       over 14 pulses
   * - ``full_search``, ``full4``, current rules
     - defaults, 14.3 million cycles
     - fail (fidelity)
     - 19 candidates, 16 triggers and 16 completions and 30,408,704 ring bytes
       equal the model; 1 of 16 pulses at 80 % of the ideal S/N, ratios 0.15
       to 0.85; trigger latency mean 323.3 and worst 421 periods over 15
       pulses
   * - ``fidelity_full``, ``full4``, current tree
     - ``+periods=3600 +dense=1``, 10.2 million cycles, no threads
     - fail (fidelity)
     - 22 candidates, 17 triggers, 17 completions, 784 blocks and 22,626,304
       ring bytes equal the model; 0 of the 6 pulses inside the window at
       80 % of the ideal S/N, ratios 0 to 0.76
   * - ``accept_throughput``, ``full4``
     - ``+warmup=128 +window=1024 +windows=1``
     - pass
     - 2,624 cycles a period over periods 128 to 1,152, 1.99 GB/s, mean read
       burst 12.08 beats, 7 candidates, 6 triggers, 6 completions
   * - ``accept_throughput``, ``full``
     - ``+warmup=64 +window=128 +windows=1``
     - fail (window of 128 periods)
     - 20,736 cycles a period over periods 64 to 192, 12.29 GB/s, mean read
       burst 13.03 beats, 320 blocks and no pulse
   * - ``accept_realtime``, ``full``
     - ``+warmup=8 +periods=72``
     - pass
     - busy cycles a period: front end 8,617, search 15,552, memory manager
       15,685; input FIFO high-water mark 1,500 of 4,096, no held cycle,
       largest backlog 64 blocks; 6.78 GB/s, mean read burst 14.96 beats;
       96 blocks and no pulse

The 32-beam figures come from the first 192 and 80 periods after the epoch.
Every beam starts at the same sample, so the blocks of all beams fall due in
the same period, and no pass-2 block is due before period 128. The traffic and
the stage loads of ``accept_realtime`` therefore cover a lumpy start and not
the steady state, and the work per period of the ``full`` build is measured
over 128 periods instead of 1,024.

The latencies of ``full_search`` are in periods of at least 2,400 cycles. The search
of four beams needs about 2,600 cycles a period, so the lead limit held the
input for about 590,000 cycles and the latencies include that backlog. They
are not the latencies at the real rate. The two pulses without a trigger
were reported at S/N 9.3 and 11.8, below the trigger threshold. The pulses
are not smeared within a channel here, so their ideal S/N equals the injected
S/N within 1 %, and the ratios measure the loss of the search alone. The
model and the RTL gave the same records, so the shortfall lies in the rules or
in the setting. The test runs the reset front-end setting (zero-DM on, channel
statistics of weight 1/64), whereas ``search_fidelity`` runs slow channel
statistics with zero-DM off.

Both ``full_search`` rows ran with the earlier reset channel mean weight of
1/64 and with pulses placed 4 blocks after the seed of their row group, so
the first pulses fell inside the row warm-up, and with 300 samples after the
last pulse, before pass-2 clusters closed. The test now waits 12 blocks after
the seed and runs 2,500 samples past the last pulse. A rerun on the current
tree had fed 5,568 of its 8,600 periods (15.1 million cycles) with every
record compared so far equal to the model, and it has given no figure yet
(see the known issues). With its own noise the model reaches 80 % of the
ideal on 10 of the 16 pulses of the test
(``bash dv/fidelity/run_fidelity.sh --config=full4 --plan=full_search``) and
on 14 of 16 with each channel cut into 16 sub-bands (``--subbands=16``).

Model-only fidelity runs
~~~~~~~~~~~~~~~~~~~~~~~~

The fidelity requirement at full size is measured on the C++ model, because
the ``full4`` harness simulates only one to three periods a second. The driver
``dv/fidelity/mfrb_fidelity.cpp`` feeds a survey sky into the model of the
block, runs the search model chain on the ring image as blocks complete and
scores the candidate records. You run it with
``bash dv/fidelity/run_fidelity.sh --config=full4 --pulses=2000``. The script
rebuilds the driver into ``FIDELITY_DIR`` (``build/fidelity`` by default) when
a model source is newer. The driver prints the front-end setting, its progress
every 4,096 samples, the misses, the score and the loss budget below, and
writes ``survey_full4_1_result.csv`` (one line a pulse, with the row scale and
mean at the pulse's own row), ``survey_full4_1_misses.csv`` (beam, pass, true
trial, width, ideal and reported S/N of every pulse below 80 % of the ideal)
and ``survey_full4_1_budget.csv``. It exits with 0
when 95 % of the pulses reach 80 % of the ideal S/N, 1 when they do not and 2
on a set-up error. ``make fidelity-full`` runs 2,000 pulses of the clear sky,
then of the dense sky, then the two full-size gap runs (section Gap tests),
and then the first 3,600 periods of the dense sky
through the ``full4`` RTL harness (test ``fidelity_full``, ``+dense=1``),
comparing every record with the model. Every step runs even if an earlier one
misses its target, and the target fails if any step failed.
``FIDELITY_STEPS`` selects steps (``clear``, ``dense``, ``gap``, ``rtl``), so
``make fidelity-full FIDELITY_STEPS=rtl`` runs the RTL step alone, and
``FIDELITY_TIMEOUT`` stops it (4 hours by default).

A survey can be split over several processes with ``--parts=N``. The script
then runs N copies of the driver side by side, each with ``--part=K/N``. Every
copy draws the same pulses, places every Nth round of one pulse a beam from
round K on, with its own noise, and writes its own files with
``_partKofN`` in the name. ``dv/fidelity/merge_survey.py STEM --parts=N`` then
scores the parts as one survey and writes the merged result and misses tables
under STEM. A single part can also be run alone, through
``run_fidelity.sh --part=K/N``, so that the parts can be queued on fewer cores
than N. ``--first=K`` scores parts 0 to K-1 only and then fails, because that
is a share of the survey, not the survey.

=========================================  ===============  ==============================================
Option                                     Default          Meaning
=========================================  ===============  ==============================================
``--config=small|full4``                   ``full4``        size (``full4``: four full-size beams)
``--plan=survey|full_search|gap``          ``survey``       survey sky, the ``full_search`` stimulus or the
                                                            gap test
``--sky=clear|dense``                      ``clear``        spacing of the survey pulses
``--seed=N``, ``--pulses=N``               1, 2,000         sky seed and survey pulse count
``--snr-low``, ``--snr-high``              12, 100          range of the drawn S/N
``--width-high=N``                         64               widest pulse in samples
``--subbands=N``                           16               sub-bands a channel is cut into (1 for
                                                            ``full_search``)
``--gain=X``                               1                pulse amplitude factor (0 gives the same
                                                            noise without pulses)
``--tail=N``                               2,500            samples run after the last pulse
``--shift=N``                              0                delay of the ``full_search`` arrivals
``--noise-from=N``                         4,096            first sample of the boxcar noise figures
``--gap-beams=one|all``                    ``one``          beams that lose 1,024 spectra in the gap test
``--gap-after=N``                          16,384           samples run after the gap
``--write=ADDR:VALUE``                     none             register write before the search reset,
                                                            repeatable
=========================================  ===============  ==============================================

The sky is Gaussian noise of mean 64 and sigma 5, quantized to 8 bits, in
every beam from sample 4,096. A pulse has a DM trial drawn uniformly from 32
to 4,064, so half of the pulses fall in pass 0 and a quarter in each of passes
1 and 2. Its width and S/N are drawn log-uniformly from 1 to 64 samples and
from 12 to 100. The pulses are dealt to the beams in turn, and each one
arrives once its row group reports. Each channel is cut into 16 sub-bands with
their own delays, so a pulse sweeps through a channel as on the sky. The
amplitude is set so that the ideal S/N equals the drawn S/N.

In the clear sky a pulse arrives no earlier than its own sweep plus 2,048
samples (the reset cluster window of ``SH_CLUS_WINDOW``) plus up to 200
random samples after the end of the previous pulse of its beam. Two pulses of
a beam therefore never meet in the DM-time plane within a cluster window,
which would leave the ideal S/N of either undefined. In the dense sky a pulse
waits only for its width plus 300 samples, 4 samples per unit of S/N and up to
200 random samples. It holds about ten times as many pulses in a run of the
same length, and its figure is given as a robustness figure.

The ideal comes from ``dv/fidelity/fidelity_ideal.py``. It dedisperses only
the change that the pulse made to the quantized spectra, at the true sweep
with the delay of each channel centre, takes the boxcar of the true width and
divides by the noise of pulse-free spectra. A pulse is found when the best
candidate of its beam from 32 samples before its arrival to its width plus 96
samples after it reaches 80 % of the ideal. The survey ideal does not take
zero-DM into account, as the ideal of ``uc_reconfig`` does.

Because a pulse is smeared within each channel, a boxcar of its true width is
not its matched filter, and narrow pass-2 pulses can read up to 1.57 of that
ideal. The script therefore also gives the best boxcar of any width, up to
four times the true width plus the smear of a channel and 64 samples, on the
same dedispersed series. ``mfrb_fidelity``, ``merge_survey.py`` and
``fidelity_full`` print the share of pulses at 80 % of this matched-filter
S/N beside the share at 80 % of the ideal, and the result table keeps both
ratios. The target is judged on the ideal alone. No survey of this document
ran with the second score, so its figures give only the first.

Survey results
~~~~~~~~~~~~~~

Every run below used seed 1, four beams at full size and the reset front-end
setting (``SH_RFI_CLIP`` ``0x00076A50``: clip at 5, ``A_M`` 10, ``A_S`` 6,
zero-DM on) unless the table says otherwise. The earlier row rule is that of
``S / 64`` rises and ``1/16`` falls. The current one is the quantile rule with
held disturbed blocks (*Back-end rules*, section Update on a row block). The
first surveys of the current rule were cut to 40 clear and 300 dense pulses,
so their figures carry a sampling error of several percent. Both skies then
ran at the 2,000 pulses that the requirement asks for. The clear sky ran in
12 parts, queued three at a time on a shared machine, each with
``bash dv/fidelity/run_fidelity.sh --config=full4 --pulses=2000 --part=K/12``
for K from 0 to 11, and was scored with
``python3 dv/fidelity/merge_survey.py STEM --parts=12``. The parts took 8 to
34 minutes each (107 to 449 periods a second, as the load of the machine
changed), 3.1 hours summed over the parts. The dense sky ran as one process
(``bash dv/fidelity/run_fidelity.sh --config=full4 --pulses=2000 --sky=dense``)
in 19 minutes, on the driver before the loss budget gained its zero-DM and
track stages, which leaves its records unchanged.

.. list-table::
   :header-rows: 1

   * - Sky and rule
     - Setting
     - Pulses
     - At 80 % of the ideal
     - At 70 %
     - By pass at 80 % (median reported over ideal)
   * - dense, earlier rule, ``A_M`` = 6
     - ``0x00076650``
     - 2,000
     - 744 (37.2 %)
     -
     -
   * - dense, earlier rule
     - reset
     - 400 (another draw)
     - 263 (65.8 %)
     - 384 (96.0 %)
     -
   * - dense, earlier rule
     - ``0x00036A50`` (zero-DM off)
     - 400 (another draw)
     - 276 (69.0 %)
     - 387 (96.8 %)
     -
   * - dense, earlier rule
     - reset
     - 2,000
     - 1,369 (68.5 %)
     - 1,779 (89.0 %)
     - 790 of 1,006 (0.872), 457 of 532 (0.855), 122 of 462 (0.729)
   * - clear, current rule
     - reset
     - 40
     - 38 (95.0 %)
     - 40 (100 %)
     - 22 of 24 (0.906), 10 of 10 (0.903), 6 of 6 (0.916)
   * - dense, current rule
     - reset
     - 300
     - 257 (85.7 %)
     - 294 (98.0 %)
     - 137 of 166 (0.903), 77 of 81 (0.901), 43 of 53 (0.884)
   * - clear, current rule
     - reset
     - 2,000 (12 parts)
     - 1,809 (90.5 %)
     - 1,956 (97.8 %)
     - 851 of 1,006 (0.904), 519 of 532 (0.922), 439 of 462 (0.921)
   * - dense, current rule
     - reset
     - 2,000
     - 1,705 (85.2 %)
     - 1,943 (97.2 %)
     - 855 of 1,006 (0.908), 513 of 532 (0.921), 337 of 462 (0.845)
   * - clear, current rule, parts 0 to 5 of the row above
     - reset
     - 1,008
     - 912 (90.5 %)
     - 986 (97.8 %)
     - 430 of 508 (0.908), 250 of 257 (0.926), 232 of 243 (0.920)
   * - clear, current rule, ring ties to even, parts 0 to 5
     - reset
     - 1,008
     - 956 (94.8 %)
     - 990 (98.2 %)
     - 462 of 508 (0.943), 255 of 257 (0.971), 239 of 243 (0.967)
   * - clear, current rule, ring ties to even
     - reset
     - 2,000 (12 parts)
     - 1,890 (94.5 %)
     - 1,969 (98.5 %)
     - 909 of 1,006 (0.941), 527 of 532 (0.965), 454 of 462 (0.970)

Every survey above ran with the plane code rounding ties up in magnitude, as
it did before it took the tie rule of the ring code. None has run since that
change, which moves the decoded value of 96 of the 180 tie words of a 16-bit
S/N, all above S/N 8, down by one step.

The surveys of 2,000 pulses above the last row ran with the earlier tie rule of the ring code,
which rounded a tie up in magnitude (*FDMT formulation*, section Companded
ring code). The clear sky of 2,000 pulses misses the target, at 90.5 %. The 95.0 % of
the 40-pulse run lay within its sampling error (about 4.6 %) of this figure. Pass 0 limits the score. Its pulses of one or
two samples reach 80 % of the ideal in 154 of 223 cases, and they lose most at the FDMT
tracks (budget below). Wide pulses at low DM lose most at zero-DM. Every run
writes its misses to ``STEM_misses.csv``, with the beam, pass, true trial,
width, ideal and reported S/N of each.

With ties rounded to even, parts 0 to 5 of the clear sky (1,008 pulses, run
with the same command and ``--part=K/12`` for K from 0 to 5, scored with
``python3 dv/fidelity/merge_survey.py STEM --parts=12 --first=6``) reach
94.8 %, against 90.5 % for the same pulses with the earlier tie rule. All
12 parts with ties to even (``python3 dv/fidelity/merge_survey.py STEM
--parts=12``) reach 94.5 % (1,890 of 2,000), 98.5 % at 70 %, still short of
the target. Pass 0 limits the score at 909 of 1,006. Of the 110 misses, 97
are pass-0 pulses, and 49 are one or two samples wide. After the change the
FDMT tracks are the largest loss (pass 0 median 0.926, 5th percentile
0.699), and zero-DM takes the pass-0 5th percentile from 0.849 to 0.763. The
dense sky has not been rerun with ties to even.

The dense sky of the current rule also stays below the target. Its pass-2
pulses fall furthest behind, because the survey places them last and back to
back, which raises their row scale (next section). With the earlier rule the
row scale at each pulse's row was 1.02 times its value without pulses in pass
0, 1.07 in pass 1 and 1.15 to 1.18 in pass 2 (600 pulses of the dense sky),
which the streaks of earlier pulses caused. A few pulses of the dense sky are
lost whole, because a brighter pulse that follows a few hundred samples later
in the same beam reaches back to the earlier one at trials below its own and
joins both into one cluster. The clear sky leaves no such pairs.

Loss budget
~~~~~~~~~~~

A survey run measures the S/N of every pulse after each stage of the search
and divides it by the ideal. Each stage is measured on the model's own data
for the same pulse. The noise is that of the same data over the 448 pass
samples that end 64 samples before the pulse, and the noise of a boxcar
includes the autocovariance of that stretch up to a lag of 8 samples, which
covers the running sums of the first FDMT iteration and the decimators.

.. list-table::
   :header-rows: 1

   * - Stage
     - Measured on
     - Loss it adds
   * - front end
     - pass-0 spectra as the front end would write them with zero-DM off,
       summed along the true sweep at each channel centre, boxcar of the true
       width
     - channel statistics, clipping and requantization to 8 bits
   * - zero-DM
     - pass-0 ring, the same sum and boxcar
     - zero-DM subtraction
   * - decimation
     - ring of the pulse's pass, the same sum, boxcars of ``floor(W / 2^p)``
       and one more sample
     - decimation and boxcar phase (passes 1 and 2)
   * - FDMT tracks
     - exact integer sums of the pulse's ring along the discretized tracks of
       the trial nearest the sweep and the two either side, the same boxcars
     - the FDMT tracks against the true sweep
   * - rounding
     - the same track sums with the rounding shift of every off-chip iteration
       that has one
     - intermediate rounding
   * - FDMT rows
     - reported rows of the same trials, the same boxcars
     - companded off-chip code
   * - width grid
     - the same rows, the 12 widths of the boxcar bank
     - width grid
   * - trial
     - best detection of the trial unit from 32 samples before the arrival to
       the width plus 96 after it, any trial
     - row mean and scale, normalization and the companded plane
   * - reported
     - best candidate in the same window, as the score counts it
     - peak and cluster choice

The spectra without zero-DM come from a tap of the RFI model that normalizes
each spectrum a second time without the subtraction. The channel statistics
are updated before zero-DM, so they are the same either way. The track sums
are recomputed from the ring by the recursion of *FDMT formulation* for each
kept row, node by node. Recomputed with the rounding shifts and the companded
code as well, they must equal the chain's reported rows, and the driver
prints the number of row samples where they do not
(``recomputed FDMT tracks differ from the chain's rows at N samples``).

The budget is meaningful on the clear sky only, because in the dense sky the
noise stretch can hold another pulse.

The clear-sky run of 2,000 pulses above gives the budget below
(``bash dv/fidelity/run_fidelity.sh --config=full4 --pulses=2000 --part=K/12``
for K from 0 to 11, then ``python3 dv/fidelity/merge_survey.py`` with
``--parts=12``), with the earlier tie rule of the ring code. Each figure is
the S/N after the stage over the ideal, as median and 5th percentile. In every
part the recomputed tracks equalled the chain's rows at every sample.

.. list-table::
   :header-rows: 1

   * - Stage
     - Pass 0 (1,006 pulses)
     - Pass 1 (532 pulses)
     - Pass 2 (462 pulses)
   * - front end
     - 0.994, 0.849
     - 0.996, 0.859
     - 0.989, 0.861
   * - zero-DM
     - 0.978, 0.763
     - 0.997, 0.856
     - 0.991, 0.860
   * - decimation
     - 0.978, 0.763
     - 0.979, 0.855
     - 0.984, 0.849
   * - FDMT tracks
     - 0.926, 0.699
     - 0.964, 0.829
     - 0.969, 0.825
   * - rounding
     - 0.926, 0.699
     - 0.964, 0.830
     - 0.968, 0.823
   * - FDMT rows
     - 0.890, 0.676
     - 0.918, 0.785
     - 0.924, 0.782
   * - width grid
     - 0.883, 0.670
     - 0.914, 0.783
     - 0.921, 0.781
   * - trial
     - 0.904, 0.715
     - 0.922, 0.825
     - 0.921, 0.801
   * - reported
     - 0.904, 0.715
     - 0.922, 0.825
     - 0.921, 0.801

The front end without zero-DM costs under 1 % at the median. Zero-DM costs
about 2 % at the median of pass 0 and takes its 5th percentile from 0.849 to
0.763, because it removes part of wide pulses at low DM (the ideal does not
take it into account). Decimation costs 1 to 2 % in passes 1 and 2. The FDMT
tracks are the largest step in pass 0 (5 % at the median, 11 % for pulses of
one or two samples) and cost about 1.5 % in passes 1 and 2. The intermediate
rounding costs nothing measurable. With the earlier tie rule the companded
off-chip code costs 4 to 5 % at the median of every pass (3 to 6 % by width),
so it is the largest loss that every pulse pays. The rounding of ties up in
magnitude causes most of it (second table below). The width grid costs under
1 %. The trial stage reads up to 2 % above the width grid. It takes the best detection over every trial
and width near the pulse and measures the noise by the row scale instead of
the noise stretch, and the run does not separate the two. Peak and cluster
choice cost nothing on the clear sky.

Of the 191 misses, 94 lose most at the FDMT tracks, 47 at zero-DM, 28 in the
front end before zero-DM, 15 at decimation, 6 at the trial stage and 1 at
the companded code. By width, 79 are one or two samples wide, 51 three to
eight and 61 wider. Pass-0 pulses of one or two samples reach 80 % in 154 of
223 cases, against 697 of 783 for the wider pass-0 pulses.

The table below compares the two tie rules on parts 0 to 5 of the clear sky
(1,008 pulses), run as above with ``--part=K/12`` for K from 0 to 5. The
stages before the code are the same in both runs, and in every part the
recomputed tracks equalled the chain's rows at every sample.

.. list-table::
   :header-rows: 1

   * - Stage and tie rule
     - Pass 0 (508 pulses)
     - Pass 1 (257 pulses)
     - Pass 2 (243 pulses)
   * - rounding, both rules
     - 0.926, 0.693
     - 0.964, 0.827
     - 0.966, 0.823
   * - FDMT rows, ties up
     - 0.890, 0.661
     - 0.918, 0.778
     - 0.922, 0.778
   * - FDMT rows, ties to even
     - 0.921, 0.690
     - 0.954, 0.821
     - 0.955, 0.815
   * - width grid, ties up
     - 0.883, 0.665
     - 0.915, 0.778
     - 0.919, 0.777
   * - width grid, ties to even
     - 0.915, 0.683
     - 0.953, 0.817
     - 0.955, 0.812
   * - trial, ties up
     - 0.908, 0.713
     - 0.926, 0.827
     - 0.920, 0.809
   * - trial, ties to even
     - 0.943, 0.742
     - 0.971, 0.859
     - 0.967, 0.841
   * - reported, ties up
     - 0.908, 0.713
     - 0.926, 0.827
     - 0.920, 0.809
   * - reported, ties to even
     - 0.943, 0.742
     - 0.971, 0.859
     - 0.967, 0.841

With ties rounded to even, the code costs 0.5 %, 1.0 % and 1.1 % at the
median of passes 0, 1 and 2, close to the 1.3 % that the code noise gives in
theory for pass 0 (*FDMT formulation*, section Companded ring code), against
3.6 %, 4.6 % and 4.4 % with ties rounded up. Pass-0 pulses of one or two
samples reach 80 % of the ideal in 97 of 120 cases, against 82 of 120 with
ties rounded up. They still lose most at the FDMT tracks.

Row scale with pulses
~~~~~~~~~~~~~~~~~~~~~

The row scale must not depend on the pulses of the survey. You compare the row
scale at each pulse's own row, as its first block uses it, with a run of the
same seed and ``--gain=0``::

   bash dv/fidelity/run_fidelity.sh --config=full4 --sky=dense --pulses=2000 --out=build/fid1
   bash dv/fidelity/run_fidelity.sh --config=full4 --sky=dense --pulses=2000 --gain=0 --out=build/fid0
   python3 dv/fidelity/compare_scale.py build/fid1/survey_full4_1_dense_result.csv \
     build/fid0/survey_full4_1_dense_result.csv

The script prints the ratio per pass and fails when any pulse's scale lies
more than 3 % from its value without pulses.

With the current rule, the dense sky gives the ratios below
(``python3 dv/fidelity/compare_scale.py``). The check fails on both runs.

====  ======  ======  ======  ======  =======  ===========  ============
Run   Pass    Pulses  Median  Lowest  Highest  Outside 3 %  Within 3 %
====  ======  ======  ======  ======  =======  ===========  ============
300   0       166     1.000   0.917   1.083    36           130
300   1       81      1.011   0.907   1.147    42           39
300   2       53      1.000   0.907   1.145    26           27
2000  0       1,006   1.000   0.913   1.119    243          763
2000  1       532     1.006   0.917   1.124    216          316
2000  2       462     1.072   0.935   1.393    366          96
====  ======  ======  ======  ======  =======  ===========  ============

In all, 1,175 of the 2,000 pulses keep their scale within 3 %. The medians of
passes 0 and 1 show that the streaks no longer bias the scale. The spread
comes from the quantile step itself. In a simulation of the rule over Gaussian
noise, ``S`` of one row wanders
with a standard deviation of about 3.3 % of its mean and a correlation time
of about 17 blocks, so two runs whose update decisions differ, here by the
disturbed blocks of the pulses, reach the same row with scales that differ
by about 4.6 % (one sigma). A step of ``S / 512`` a count cannot meet a 3 %
bound on every pulse.

Pass 2 of the 2,000-pulse run is biased, by 7 % at the median. The survey
places the pulses of a beam in order of the time at which their rows can
report, so the pass-2 pulses of the dense sky come last and back to back
(full-rate arrivals 224,479 to 296,591, about 600 samples apart against sweeps
of 4,096 to 8,188). Their rows then hold a streak in most blocks. A disturbed
block holds the scale for at most ``TRIAL_HOLD_MAX`` blocks in a row, so such
a row still steps its scale, which is the likely cause. It has not been traced
row by row. The 300-pulse run ended before that stretch. The pass-2 pulses whose scale is more than 5 %
high reach a median of 0.831 of the ideal, the others 0.865.

The step of the noise is checked on the back-end model alone, in ``be_model``
(``dv/unit/be/run.sh model 1``). Pass-0 rows of independent Gaussian words
settle for 400 blocks, and the noise then steps. The mean ``S`` of the rows
comes within 10 % of its settled value after 71 blocks for a step to twice
the sigma (bound 96), 32 blocks for a step to half (bound 48) and 124 blocks
from ``SCALE_FLOOR`` to a scale of 585 (bound 160). The same test checks that
gapped blocks leave ``M`` and ``S`` alone and hold a group in ``EMPTY`` and
``WARM``.

Gap tests
~~~~~~~~~

A gap of 1,024 samples, the longest that ingest fills, is left in beam 0 or in
every beam at sample 16,384 after the epoch, with noise before and after it.
One pulse of width 8 and S/N 20 arrives in every gapped beam just after the
gap, at sweeps of 6,000, 3,000, 2,000 and 1,500 samples in beams 0 to 3 (scaled
with the delay count in the small configuration). A sample within 80 samples
before a pulse's first sample or 160 samples after its tail belongs to the
pulse's window. From the gap start on, the gapped beams must stay within the
Gaussian count in three ways:

- candidates whose peak lies outside every pulse window;
- detections, counted as the members of every candidate whose peak, first
  sample or last sample lies outside every pulse window, so that a flood of
  detections that clusters into a few records, or into the pulse's own record,
  still counts;
- the model's detections outside every pulse window.

The Gaussian count takes each row and grid width, at every start a whole
boxcar apart (the samples of the pass divided by the width), as one
independent trial at the trial threshold of 8, and the allowed count is the
smallest that a Poisson draw of that mean exceeds with a probability of 0.1 %
or less. At these sizes the allowed count is 0.

Every pulse must reach 80 % of its ideal and must not exceed its ceiling,
``1.25 * B + A``. ``B`` is the best S/N of a boxcar of any width from 1 to
256 samples at the true sweep (``dv/ref/snr_ideal.py --widest 256``). It is
used in place of the ideal because smear within a channel can let a boxcar
wider than the pulse collect more than one of its true width. ``A`` is the
noise allowance, the S/N that noise alone exceeds with a probability of 0.1 %
in the window in which a record counts for the pulse (32 samples before its
arrival to 96 after its tail), with every row, sample and grid width of that
window taken as one trial as in the Gaussian count. The test prints ``A``,
``B``, the ceiling and the reported S/N of every pulse. For a pulse of width 8
in the small configuration ``A`` is 5.53, so a pulse of S/N 20 has its
ceiling near 1.5 times its ideal (30.66 against an ideal of 19.99 in
``search_gap_one``). The ceiling therefore catches a gap that
inflates the pulse by more than about half, as the trial unit in the table
below that took the gap into its statistics did in beams 1 to 3 of
``search_gap_all``, but not the inflation of 1.29 to 1.47 of the earlier row
rule. Only the record comparison with the model catches that.

The top-level tests in the small configuration are ``search_gap_one`` and
``search_gap_all``, which compare every record with the model. They feed
16 times the delay count after the gap (2,048 samples), four times the
longest pass-2 sweep. On a copy of the RTL in which no row block of the trial
statistics counts as gapped, both fail at that length on records and
counters that differ from the model, and ``search_gap_one`` also on 3 noise
candidates after the gap.
They hit as many coverage points (4,438 and 4,439) as they did with 4,096
samples after the gap.

At full size the same plan runs on the model alone, with four beams at the
full channel and delay counts (``full4``), as the ``gap`` step of
``make fidelity-full``::

   make fidelity-full FIDELITY_STEPS=gap

The step runs the fidelity driver with ``--plan=gap --gap-beams=one`` and then
with ``--gap-beams=all``, and fails if either run fails. A run feeds 33,792
periods: 16,384 of noise, the gap and 16,384 after it. Before it feeds, the
driver prints for the last row group of each pass the sample from which it
reports (*Back-end rules*, section Update on a row block) and the sample from
which its row blocks no longer span a gapped sample. It stops with a set-up
error unless every pass reports before the gap and 4,096 samples or more
follow the last gapped block. At full size pass 2 reports from 8,832 samples
after the epoch and its last group leaves the gap 8,192 samples after the gap
end, so 8,192 samples of settled rows remain.

The driver applies the three counts above to the model's records and
detections, but with a narrower pulse window, from 256 samples before the
pulse's arrival at the bottom of the band to 256 samples after its tail. At
full size the sweeps reach 6,000 samples, and a window that starts at the
pulse's first sample would cover the samples in which the rows of passes 0
and 1 recover from the gap. The pulse's own detections lie near its arrival,
because a row whose delay is 256 samples off the sweep spreads a pulse of
width 8 and S/N 20 to about 3.5. It prints the Gaussian count term by
term, as the one-sided tail beyond the threshold, the rows, samples and sum of
``1/width`` over the 12 widths of each pass, and the gapped beams, and checks
the product against the count that the top-level tests use. The pulse after
the gap must reach 80 % of its ideal from ``dv/fidelity/fidelity_ideal.py``.
The model run has no ceiling. The driver also prints the reported S/N over
the ideal of each pulse, the mean row scale of beam 0 at four points after
the gap, over its value before it, and the spread of the boxcar S/N of every
beam, row and width from the gap start on (the step passes ``--noise-from=16384``).

Both runs of the step passed on the current tree, at the reset front-end
setting, with seed 1. A run took about 5 minutes on a loaded machine.

.. list-table:: Full-size gap runs, ``make fidelity-full FIDELITY_STEPS=gap``
   :header-rows: 1

   * - Run
     - Noise candidates, detections in records and model detections from the
       gap start (Gaussian count)
     - Reported over ideal, beams 0 to 3
     - Mean row scale of beam 0 over its value before the gap, passes 0, 1
       and 2
     - Boxcar S/N sigma from the gap start, widths 1 and 64
   * - ``--gap-beams=one``
     - 0, 0 and 0 (8.0e-8, 0 allowed)
     - 0.90
     - 1.000, 1.000, 1.000 after 1,024 samples, 1.000, 0.992, 0.999 after
       8,192 and 1.005, 0.989, 1.003 after 16,384
     - 1.01 and 0.95
   * - ``--gap-beams=all``
     - 0, 0 and 0 (3.2e-7, 0 allowed)
     - 0.90, 0.97, 0.88, 0.90
     - as above
     - 0.99 and 0.95

The Gaussian count of a gapped beam is 1.289e8 trials (pass 0 2,048 rows,
pass 1 and pass 2 1,024 rows each, over 17,408, 8,704 and 4,352 samples, times
2.6302) at a tail of 6.221e-16 beyond 8 sigma. The model detects 30 times in
the run with one gapped beam and 373 times with four, and the pulses' own
clusters are the only candidates.

To see that the run catches a gap taken into the statistics, the driver was
built from a copy of the model in which no row block counts as gapped, and
run as the first run of the step (``--gap-beams=one --noise-from=16384``).
The mean row scale of beam 0 then falls to 0.591, 0.883 and 0.973 in passes
0, 1 and 2 1,024 samples after the gap end, and the run fails with 29 noise
candidates, 7,990 detections in records outside the pulse window and 7,990
model detections away from the pulse. With the window from the pulse's first
sample the same copy passed, because every one of these lay inside it.

The noise count still misses a moderate drop. If every row scale of a beam
fell to 0.75 of its value after the gap, noise would reach the threshold at
6 sigma and the expected count would be only 0.13, and the earlier rule
passed for that reason (table below). The row scale and the S/N spread are
printed without a bound of their own.

The model runs below used the reset front-end setting (``SH_RFI_CLIP``
``0x00076A50``, zero-DM on). The earlier row rule is that of ``S / 64`` rises
and ``1/16`` falls, the current one the quantile rule with gapped blocks kept
out of the update (*Back-end rules*, section Update on a row block). The runs
of the earlier rule placed the beam 2 pulse at a sweep of 600 samples.

.. list-table::
   :header-rows: 1

   * - Run
     - Rule
     - Result
     - Noise candidates (Gaussian count)
     - Reported over ideal
     - Mean row scale of beam 0 after the gap end, passes 0, 1 and 2
   * - model, ``full4``, ``--gap-beams=one``
     - earlier
     - pass
     - 0 (8.0e-8)
     - 0.98
     - 0.75, 0.87, 0.96 after 1,024 samples; 1.00, 0.95, 0.93 after 4,096
   * - model, ``full4``, ``--gap-beams=all``
     - earlier
     - pass
     - 0 (3.2e-7)
     - 0.98, 1.04, 1.47, 1.07
     - as above
   * - model, ``full4``, ``--gap-beams=one``
     - current
     - pass
     - 0 (8.0e-8)
     - 0.90
     - 1.00, 1.00, 1.00 after 1,024 samples; 1.00, 1.00, 1.00 after 4,096
   * - model, ``full4``, ``--gap-beams=all``
     - current
     - pass
     - 0 (3.2e-7)
     - 0.90, 0.97, 0.88, 0.90
     - as above
   * - ``search_gap_one``, earlier rule in model and RTL
     - earlier
     - pass
     - 0 (1.5e-9)
     - 1.29
     - not printed
   * - ``search_gap_one``, current model, trial unit of the quantile rule
       before it took the gaps from the ring writer
     - current
     - fail (records differ)
     - 1 from the RTL, 0 from the model (1.5e-9)
     - RTL 1.32, model 0.90
     - not printed
   * - ``search_gap_all``, the same
     - current
     - fail (records differ)
     - 0 from the model (5.9e-9), 31 RTL candidates that the model does
       not have
     - RTL 1.31, 2.16, 4.56, 4.43
     - not printed
   * - ``search_gap_one``, current model, trial unit with the gaps from the
       ring writer
     - current
     - pass, every record equal
     - 0 (1.5e-9)
     - 0.90
     - not printed
   * - ``search_gap_all``, the same
     - current
     - pass, every record equal
     - 0 (5.9e-9)
     - not printed
     - not printed
   * - ``search_gap_one`` with the detection counts and the ceiling, current
       tree
     - current
     - pass, every record equal, no detection outside the pulse window,
       ceiling 30.66
     - 0 (1.5e-9)
     - 0.90
     - not printed
   * - ``search_gap_all``, the same
     - current
     - pass, every record equal, no detection outside the pulse windows,
       ceilings 30.53 to 30.82
     - 0 (5.9e-9)
     - 0.90, 1.00, 0.91, 0.87
     - not printed

With the earlier rule the gap lowers the row scale by up to a quarter and the
pulse after it reads high (1.47 of its ideal at a sweep of 600 samples in the
model, 1.29 in ``search_gap_one``), but at these sizes the Gaussian count is
not exceeded, so the candidate count alone let the earlier rule pass. With the
current rule the model holds the scale within 1 % through the gap. A trial
unit that still takes the gap into its statistics fails the record
comparison, and the trial unit that keeps gapped blocks out matches the model
in both tests. ``search_gap_all`` with the
earlier rule stopped on the harness watchdog before the harness let a period
in which every beam is silent take no time, and it has not been run since on
the earlier rule.

Ingest FIFO testbench
---------------------

The input FIFO has a small testbench of its own
(``dv/unit/ingest/mfrb_ingest_fifo_tb.sv``), because its read-ahead stage
hides the RAM latency and the top-level tests rarely run it full or drain it
at full rate. Three FIFOs run side by side against a queue model: 16 x 128
read directly (the resync queue), and the pipelined input FIFO of the small
(512 x 130) and of the full configuration (4,096 x 130, in two parts). The
primitive checkers are bound to the RAMs, so every read is also compared with
a shadow of the RAM at the wrapper's latency. ``ingest_fifo_flop`` runs the
flop view and ``ingest_fifo_macro`` the ASAP7 macro models, 200,000 cycles
each.

The writer sends packets of 1 to 20 entries and commits each with its last
entry or in a later cycle, and in the random segments rolls back about one
packet in seven. Segments of random, streaming and burst traffic alternate,
with rare search clears in the random segments and one asynchronous reset
halfway. In a burst the writer fills the FIFO with at least 64 committed
entries (all 16 in the resync-queue size) while nothing is read, and the reader then
takes every entry. Every pop must return the model's oldest committed entry,
and the level must equal the entries written and not yet taken in every
cycle. Once a drain has started, a cycle without a pop while committed entries
remain is an error, which checks the throughput of one entry a cycle. The run
fails unless each FIFO has made at least 2,000 pops, four drains and 20
rollbacks and at least one search clear has fallen.

Memory manager testbench
------------------------

The memory manager has a testbench of its own. A thin top
(``dv/unit/mm/mfrb_mm_tb.sv``) wraps ``mfrb_mm`` of the small configuration
and binds ``mfrb_mm_chk`` to it, ``mfrb_mm_wr_chk`` to its write path and
``mfrb_mm_head_chk`` to the head registers of its burst queues, and the
primitive checkers are bound to its FIFOs and RAMs. Verilator builds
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
     - ``inject_read_error`` gives SLVERR, or the response it is given, on
       the next R beat that covers the address, and ``inject_write_error`` on
       the next write burst that covers it. ``inject_read_error_in`` and
       ``inject_write_error_in`` take the next beat or burst that overlaps an
       address range. The data of a failed write burst is discarded unless
       ``keep_failed_writes`` is set.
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

Every test passed with seeds 1 and 2. The figures of seed 1 are below. Those
of ``bursts`` and ``share`` are the latest, and the others come from an earlier
tree.

.. list-table::
   :header-rows: 1

   * - Test
     - Measured
     - Required
   * - ``outstanding``
     - 64 reads outstanding
     - 64
   * - ``bursts``
     - mean read burst 14.39 beats
     - at least 8
   * - ``random``
     - mean read burst 14.00 beats, mean write burst 2.75 beats
     - none
   * - ``share``
     - cut-out at least 0.0603 read and 0.0818 write beats a cycle in every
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
follows the write, and ``valid_from`` is ``max(epoch, w - depth)``. A start
or restart of a beam sets the epoch of all three passes at once and toggles
their ``generation``. The writer never runs more than 12 blocks (24 in ``throughput``) ahead of the oldest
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
       pass, a write in slot ``b mod RING_DEPTH`` (``b`` counted on past the
       sequence wrap), a read in a slot of a tile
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
   * - ``write_hold``
     - four beams written as fast as the blocks retire, with every write
       response held back for the last 2,500 cycles of every 9,000, so that
       all four block contexts of the off-chip engine stay in use while they
       wait for their completions. The test fails if fewer than three holds
       reach that state.
   * - ``wrap``
     - four beams started 1,280 to 1,391 full-rate samples below the 48-bit
       sequence wrap and run 1,536 to 1,920 samples past it, so that every
       pass crosses the wrap of its own positions with its rings in use and
       finishes its blocks beyond it

The harness keeps positions and block numbers without wrapping. It reduces a
pass-``p`` position modulo 2^(48-p) wherever it drives or compares one at the
design's ports, and it places a block in the FDMT rings by the block number
that *FDMT formulation*, section HBM rings, counts on past the wrap. The model
gets the unwrapped block numbers, so its history runs on across the wrap.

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

Full-size FDMT runs
~~~~~~~~~~~~~~~~~~~

``make fdmt-full`` runs two tests of this testbench at full size, outside CI.
``full_rows`` runs the ``full4`` build with ``+wrap=all``: beam 0 runs long
enough that every ring of every pass wraps, with a stretch of full-scale input
that saturates codes, and three short beams run beside it. ``load`` runs the
``full`` build, the 32-beam instance, and measures the busy cycles of each
FDMT stage and the memory beats per period once every ring has wrapped. You
run it alone with::

   FDMT_CONFIG=full dv/unit/fdmt/run.sh load 1

The ``full4`` and ``full`` builds are compiled at ``-O2`` with four Verilator
threads into ``build/fdmt_verif/full4_t4`` and ``build/fdmt_verif/full_t4``,
where the dumps of their tests go too. ``FDMT_THREADS=1`` builds without
threads into ``build/fdmt_verif/full4`` and ``build/fdmt_verif/full``. A
change of these options removes the old objects first. ``make test`` sets
``FDMT_THREADS=1`` unless you set it yourself, so ``fdmt_full_rows`` runs on
one thread beside the other groups.

The test first brings every ring to the state it has in continuous operation,
through the ports alone. It commits three banks: pass 2 alone from the epoch,
passes 1 and 2 from a later sample, and every pass from a later one still.
The samples are chosen so that each pass runs 43 blocks in every beam, two
more than the deepest ring (41 slots), and all three end together. Every beam
is written as fast as the engines take its blocks, and the model runs every
block, as in the other tests. The test then checks that every lane has run at
least 41 blocks after its block with ``first`` set, so every slot of every
ring has been written and overwritten, and every tile lag of the next block
reaches ring data.

The measured part paces the writer at one sample of every beam every 38,400
cycles for 128 periods. Beam ``b`` starts ``4 * b`` samples later than beam 0,
so that block ends spread over the periods. In 128 periods each beam finishes
four pass-0 blocks, two pass-1 blocks and one pass-2 block, which is the mix
of the compute budget. After the last period the test runs until every block
that fell due is done, so every block is counted in full. ``+periods=N``
changes the number of paced periods, and the mix is checked when ``N`` is a
multiple of 128. The test prints one table of the stages and one of the
passes.

.. list-table::
   :header-rows: 1

   * - Figure
     - How it is counted
   * - busy cycles of a stage
     - cycles in which at least one block is inside the stage, divided by the
       periods: the input reader from the scheduler's request to its last
       beat to the on-chip engine, the on-chip engine from its first input
       beat to its last row to the off-chip engine, the off-chip engine from
       its first row to its done strobe
   * - input read beats of a pass
     - AXI4 read beats that fall in the input ring of the pass
   * - ring beats of a pass
     - client-2 beats of the blocks of the pass, which must equal the AXI4
       beats of the FDMT region
   * - GB/s
     - beats per period times 64 bytes (``arsize`` and ``awsize`` of 6),
       divided by 64 us

The test fails when a block of the measured part reads other than the
*FDMT formulation* figure of ring beats, when the block count of a pass
differs from the mix, when a read falls outside the input rings and the FDMT
region, when the writer is held back because the engines fell behind, when
the busiest stage is above 30,720 cycles a period or when the FDMT traffic
alone reaches 24 GB/s. The ring writer, the trial plane and the cut-out DMA
are not in this testbench, so the traffic figure is the FDMT share of the
instance limit.

Seed 1 of ``load`` ran to its end on the tree before the off-chip iteration
buffer gained its request register and the on-chip buffers their write
registers. It took 2 hours 16 minutes on the shared machine for 33,544,147
cycles and 4,416 blocks, every one equal to the model, with no order fault.
Over its 128 paced periods it gave these figures.

.. list-table::
   :header-rows: 1

   * - Stage
     - Blocks (pass 0, 1, 2)
     - Busy cycles a period
     - Mean cycles a block (pass 0, 1, 2)
   * - input reader
     - 128, 64, 32
     - 7,551
     - 3,521, 3,731, 11,296
   * - on-chip engine
     - 128, 64, 32
     - 13,411
     - 17,987, 25,108, 24,496
   * - off-chip engine
     - 128, 64, 32
     - 13,455
     - 11,640, 8,656, 6,814

.. list-table::
   :header-rows: 1

   * - Pass
     - Input read beats a period
     - Ring read beats a period
     - Ring written beats a period
     - GB/s
   * - 0
     - 560.0
     - 4,938.0
     - 2,887.0
     - 8.38
   * - 1
     - 280.0
     - 1,521.0
     - 874.5
     - 2.68
   * - 2
     - 140.0
     - 760.5
     - 437.2
     - 1.34

The busiest stage is the off-chip engine at 13,455 cycles a period, 35.0 %
of the period and 44 % of the 30,720-cycle limit. FDMT traffic is 12.40 GB/s
(8.20 read, 4.20 written), against the instance limit of 24 GB/s, with a mean
read burst of 10.27 beats over 1,332,288 bursts of the FDMT region. Every
measured block read and wrote the ring beats of *FDMT formulation* (4,938 and
2,887 for pass 0, 3,042 and 1,749 for passes 1 and 2). 4,077 blocks held
codes beyond the linear range and none saturated.

``FDMT_VIEW=macro`` builds any configuration with ``MFRB_ASAP7_MACROS`` and
the macro models of ``rtl/macro`` into a folder of its own, so every RAM over
4,096 bits, the history among them, runs on the macro models::

   FDMT_VIEW=macro dv/unit/fdmt/run.sh basic 1

In the small configuration the history then sits on 32 ``fakeram7_256x256``
models, and the off-chip iteration buffer, lag-0 queue and output queue run on
the register-file models through the pipelined wrapper. ``basic`` with seed 1
passed on that view with every row and ring byte equal to the model, and with
the same 56,121 cycles and 663 busy cycles a block as the flop view of the
same tree. ``check_track.py`` passed on its dump (largest track-sum error
251). ``stream`` with seed 1, in which every ring wraps in four beams, also
passed on that view, with 1,152 blocks in the same 472,283 cycles as the flop
view. The full configuration has not been run on the macro view.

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
go in key order, and the next beam is chosen at random. Every block carries the
number of starts of its beam as its epoch count, and the low bit of that number
is the ring's generation bit. The model runs each block when it is queued. Rows are offered with a gap in 10% of the cycles, and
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

The ring writer's gap reports are played as well. A test plans the gaps of a
beam in order, and each is reported to the trial unit once the newest block fed
comes within 256 samples of its first sample, or at once where the test says
so. A block is queued only after every gap that starts inside it has been
reported. The harness flags the row groups of a block whose span meets a
reported gap for the model, and a restart of the beam forgets the gaps of the
old run.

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
   * - history reads
     - every burst of the history ring lies in the span of a cut-out still to
       complete, at or after its epoch, and reads no sample of it twice. A
       complete cut-out reads exactly the beats of its samples from the epoch
       on, a stale one none, and a timed-out one up to its last request. A
       copy cut short by a restart may still read up to 32 beats (the copy
       buffer) after the restart, and its count is not checked.
   * - order
     - candidate peaks of a beam never decrease within the epoch of their
       clusters, and a trigger leaves before the candidate of its cluster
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
   * - ``cutout_epoch``
     - time link 600; beam 0 owes the trigger of a pulse at 1,500 when it
       restarts at 400, and owes that of a pulse at 2,200 when it restarts at
       7,200
     - after each restart a cut-out at the owed pulse has status 1 and a slot
       of zeros
   * - ``cutout_restarts``
     - time link 600; beams 0, 1 and 2 owe the trigger of a pulse at 1,500
       and restart 16, 17 and 32 times with no block between, the last time
       back to 400; beam 3 restarts at its own start sample while the DMA
       waits inside the span of its pulse
     - beams 0 to 2 each leave a cut-out of the pulse with status 1 and a
       slot of zeros, and the copy of beam 3 ends with status 1
   * - ``cutout_upper``
     - time link 600; beam 0 from 2^47 + 4,127 and beam 1 from 8,175 samples
       before the 48-bit wrap, each with bright pulses in passes 0 and 2, and
       a 64-sample pulse in trial 31 of beam 0 that ends on the first sample
       that its row group reports; beam 2 owes the trigger of a pulse when it
       restarts 20 samples before it
     - at least four complete cut-outs, and a stale cut-out of beam 2 whose
       span starts before its epoch
   * - ``cutout``
     - bright pulses in beam 0 with 4 slots of 4 pages, released once the
       slots are full; a beam-1 pulse whose trigger is owed when the beam
       restarts 15,000 samples later; trigger limit 9
     - admissions, truncated spans, slot refusals, time refusals and rate
       drops all occur
   * - ``gap_stats``
     - four beams of noise with gaps of 1 to 1,024 samples, 100 to 700
       samples apart
     - some block's plane bytes differ in a second model run that ignores
       the gaps, so the plane check covers the gapped statistics
   * - ``gap_off``
     - beams 0 and 1 with gaps to sample 3,071, then about 500 gaps 64 to 90
       samples apart over 40,000 samples while beam 0 feeds no block, then
       every pass of beam 0 on again 1,500 samples before the newest gap,
       with 40 more gaps reported at once while its first block walks the
       full queue
     - a gapped block after the passes come back
   * - ``gap_restart``
     - beam 0 with gaps and a gap reported ahead of its last block, restarted
       at sample 1,000 while old blocks are queued and with gaps of the new
       run reported before its first block, the first of them while a block
       of the beam is being looked up, then at sample 2,000 after the old run
       has drained and with no early gap
     - the checks above
   * - ``wrap``
     - four beams with epochs 96 to 576 samples before 2^48 and one pulse
       each after the wrap, at trials ``D - 1``, ``D``, ``3D/2 + 20`` and
       ``2D - 1``, triggers off; the bench counts on past 2^48 and the design
       gets every position reduced to the range of its pass
     - every beam has a candidate near its pulse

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
     - ``S`` at 0.81 sigma, boxcar noise sigma 1.01 (width 1) to 0.84
       (width 64), the valid-block limits on ``S`` and ``M`` as specified
   * - ``tables``
     - pass
     - ``BOX_SCALE`` of both configurations equals the model
   * - ``noise``
     - pass
     - 1,000 blocks, no detection, Gaussian expectation 2.2e-8 over 3.5e7
       boxcar values, boxcar noise sigma 0.97 to 1.00
   * - ``pulses``
     - pass
     - 20 of 20 pulses at 80 % of their ideal S/N, dispersed pulses of passes 1
       and 2 at 0.84 to 0.97, lowest 0.84, highest 1.18 (a single-row pulse in
       the first valid blocks)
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
     - 6 admitted (2 truncated), 3 refused by the slot rule, 1 by the time
       rule, 3 rate drops
   * - ``cutout_wait``
     - pass
     - status 2 after the wait without progress and status 1 after a restart,
       slot bytes and the timeout event as the model gives
   * - ``cutout_upper``
     - pass
     - 10 cut-outs, 8 complete, the nearest span starting 2 samples after its
       epoch, a stale span of beam 2 from 85 samples before its epoch with no
       read, 2,959 history beats read, each the model's count
   * - ``gap_stats``
     - pass
     - 46 gaps, 805 of 1,340 blocks with a gapped row group, 1,244 blocks
       whose plane changes when the gaps are ignored
   * - ``gap_off``
     - pass
     - 519 gaps while the passes were off, into a queue of 512 entries, 571
       gaps in all, 550 of 672 blocks with a gapped row group; before the
       fix the checker reported the full queue and the plane bytes of the
       blocks after the passes came back differed from the model
   * - ``gap_restart``
     - pass
     - 23 gaps, 399 of 722 blocks with a gapped row group; before the fix
       the plane bytes of blocks of the new run differed from the model
   * - ``wrap``
     - pass
     - 860 blocks, 743 detections, one candidate near each pulse, with passes
       0 and 1 in beams 0 and 1, passes 1 and 2 in beam 2 and pass 2 in
       beam 3

Note that a row group reports only after its longest track lies after the epoch
and four warm blocks have followed its seed, so noise alone raises no
detection. The span of a cut-out that is not stale therefore starts at least 2
samples after its epoch in the small configuration (a 64-sample pulse in the
last trial of a pass-0 row group, with the epoch on the last sample of its
block), and only a stale cut-out can straddle its epoch. A bright pulse also
leaves candidates at distant trials, because its smeared response there arrives
after the time link of the main cluster has closed.

Cluster unit testbench
----------------------

The clustering unit has a testbench of its own (``dv/unit/cluster``), because
its forwarding between the compare, friend and decide stages is only reached
when detections of one beam arrive on consecutive cycles, which the trial unit
never produces. The SystemVerilog top drives ``mfrb_cluster`` of the small
configuration cycle by cycle with the checker bound, and it holds a reference
of the clustering rules written from *Back-end rules*, sections Clustering,
Block order into clustering and Cluster closing and release, without the RTL.
Every candidate, trigger and beam clear is compared in order with the
reference, field by field, and the eviction and late-drop strobes are counted.
The placement (``op_place``) is read by hierarchical name to check in which
cycle and entry a detection lands. Rate limits are set so high that the
reference needs none.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Pass condition beyond the record comparison
   * - ``cluster_back_to_back``
     - two detections of one beam, one a cycle, that join one cluster, then 12
       detections of three clusters interleaved one a cycle
     - the pair is placed in consecutive cycles in one entry, and every
       placement of the run follows the previous one in the next cycle
   * - ``cluster_freed_entry``
     - a detection that befriends two clusters is followed at once by a
       detection of a new cluster and one that joins it
     - the new cluster starts in the entry that the merge freed while the
       detection waited behind it, and the next detection joins it in the next
       cycle
   * - ``cluster_last_free``
     - 15 open clusters, then four detections one a cycle: one that takes the
       last free entry, one with two friends, one that needs an entry, and one
       that finds the table full
     - the first lands in entry 15, the second is decided in the next cycle
       against the full table and merges, the third starts in the entry that
       the merge frees and the fourth evicts
   * - ``cluster_random``
     - 400 blocks of up to 24 random detections in random beams and passes,
       with restarts that move time back, gaps in the input, merges,
       evictions, triggers, window closes and late drops
     - none beyond the comparison
   * - ``cluster_random_wrap``
     - the stimulus of ``cluster_random``, started at 2^48 - 4,096 instead
       of 2^21, so that every beam crosses the 48-bit wrap
     - none beyond the comparison
   * - ``cluster_epoch``
     - owed triggers of clusters whose beam restarts 16, 17, 32, 64, 65 and 1
       times with no block before the next flush, a block issued 63 restarts
       back, restarts between a block's detections and its end, and a pass
       enabled again with no restart
     - every trigger carries the beam's epoch count, and exactly the 9
       triggers of clusters from an earlier epoch have ``old_epoch`` set

In the decide cycle the checker also compares the registered friend set,
placement and time relations with a fresh search of the table
(``a_fresh_friend``, ``a_fresh_rel``), and the floor test with the floor that
it keeps from the released candidates (``a_fresh_late``), so a forwarding
fault fails at the cycle where it happens. You run one test with its name and
seed::

   dv/unit/cluster/run.sh random 1

The script builds into ``build/cluster_verif`` and runs the binary with
``+test=NAME``. ``+verbose`` prints every placement with its cycle and entry.
A test prints the number of records, evictions, late drops and back-to-back
placements and ends with a ``PASS cluster_NAME`` or ``FAIL cluster_NAME``
line.

The figures below come from ``make test TESTS=cluster_back_to_back,``
``cluster_freed_entry,cluster_last_free,cluster_random``, each test on seed 1,
and from ``dv/unit/cluster/run.sh random_wrap 1`` and ``dv/unit/cluster/run.sh
epoch 1``.

.. table:: Results of the cluster unit testbench

   ========================  =======  =========  ==========  =============
   Test                      Records  Evictions  Late drops  Back-to-back
   ========================  =======  =========  ==========  =============
   ``cluster_back_to_back``  5        0          0           12
   ``cluster_freed_entry``   4        0          0           5
   ``cluster_last_free``     19       1          0           15
   ``cluster_random``        4,452    1,879      822         1,525
   ``cluster_random_wrap``   4,452    1,879      822         1,525
   ``cluster_epoch``         34       0          0           0
   ========================  =======  =========  ==========  =============

The wrap run gives the same figures as ``cluster_random``, because the
clustering rules depend on times only through their differences.

Trial context testbench
-----------------------

The trial unit counts the blocks since the epoch of each beam and pass in
``mfrb_trial_ctx``, and that count decides the seed wait of every row group.
The testbench ``dv/unit/trial`` drives ``mfrb_trial_ctx`` of the small
configuration on its own, with its gap queue, and reads the age and the gap
distance of each context when it is handed to the plane fetch. The expected
age is the block count modulo 2^(43-p), saturated at 7, as *Back-end rules*,
section Row statistics, gives it.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Pass condition
   * - ``trial_ctx_wrap``
     - in each pass, epochs 1 to 8 blocks before the end of the block number
       range and 9 blocks after each, then a gap of full-rate samples 2^48 - 16
       to 2^48 - 1 before pass-0 block 0
     - every age equals the reference, and the gap distance of block 0 is 32
   * - ``trial_ctx_random``
     - 300 epochs in random passes and beams, half of them up to 14 blocks
       before the wrap, each followed by 1 to 14 blocks
     - every age equals the reference
   * - ``trial_ctx_walk``
     - 400 pass-0 blocks of beam 1 that skip 1 to 16 blocks ahead, with up
       to 12 gaps of 1 to 20 samples reported ahead of each block and up to
       3 more during its lookup. Then 600 gaps of one sample, 64 samples
       apart, in beam 2, so that the first 88 are dropped, and three blocks:
       one that ends 10 to 41 samples after gap 300 while 60 more gaps
       arrive at the full queue, one a cycle, one that ends as far after
       gap 301, the entry that stopped the first walk, and one after the
       last gap.
     - every gap distance equals a reference that takes every gap starting
       at or before the block end

You run one test with its name and seed::

   dv/unit/trial/run.sh wrap 1

The script builds into ``build/trial_verif`` unless ``TRIAL_VERIF_DIR`` names
another folder. Each test ends with a ``PASS trial_ctx_NAME`` or ``FAIL
trial_ctx_NAME`` line.

.. table:: Results of the trial context testbench, seed 1

   ====================  ======  ======
   Test                  Checks  Errors
   ====================  ======  ======
   ``trial_ctx_wrap``    241     0
   ``trial_ctx_random``  2,734   0
   ``trial_ctx_walk``    403     0
   ====================  ======  ======

Corner-case testbenches
-----------------------

Seven small test groups cover behaviour that the unit testbenches do not reach.
They are listed in ``dv/unit/mutkill/tests.list``, which the test runner reads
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
   * - ``ctrl_corner_reset_wrap``
     - ``mfrb_ctrl``, ``mfrb_bank_sel``
     - with every beam 1,000 samples below 2^48 after a hard reset, a commit at
       2^48 - 2,000 is refused for reason 1, a commit at 2^48 - 600 is
       accepted, a second one there is refused for reason 2 and one at 1 is
       accepted. ``COMMIT_STATUS`` reads 0x100 and ``BANK_EFF_LO[0]`` and
       ``BANK_EFF_HI[0]`` read 0 after the reset. The selector takes the reset
       set at 2^48 - 700 and at 2^47, and the committed sets from their own
       effective samples on across the wrap. Once every beam has passed 2^48 -
       600, bank 0 is freed, a commit at 100 takes it as an ordinary set, and
       samples 50 and 100 take banks 2 and 0. After a search reset the same
       holds for a commit at 2^48 - 400.
   * - ``cluster_corner_table_swap``
     - ``mfrb_cluster``
     - over 28 blocks of the four beams in a mixed order, a table swap is
       requested once at each change of beam, with a write-back of the old
       beam at each change after the first, and in no other cycle; every
       detection comes back once as a one-member candidate of its beam, in
       time order per beam
   * - ``reader_corner_restart_twice``
     - ``mfrb_fdmt_reader``
     - a block of beam 1 waits for room behind four blocks whose output is
       held, while its beam restarts away and back to the same epoch, three
       cycles apart. The block is streamed as zeros and its ring is never
       read. Then eight blocks of beam 3 pass 1 each see two such restarts,
       the first in the cycle in which the reader takes the epoch or up to 7
       cycles later. No request is formed in or after the cycle of a restart,
       a block without a request is streamed as zeros and a block with one
       carries the ring data.
   * - ``formal_ring_overrun``
     - ``mfrb_ring_track``
     - proof below, run by ``make formal``

The swap requests of ``mfrb_cluster`` (``ram_re``, ``ram_we`` and their beam
addresses) are internal, so ``cluster_corner_table_swap`` reads them by
hierarchical name. The rule it checks is the swap rule of *Back-end units*,
section Cluster table.

Full-size unit testbenches
--------------------------

Two paths of the design need full-size spectra or words: a ring write of more
than one beat, and the saturated and scale-0 codes of the ring encoder. The
small configuration never runs them, so each has a small SystemVerilog
testbench built with ``verilator --binary`` from the packages of the full
configuration. Both run in CI with coverage and count towards the files they
test.

Ring writer testbench
~~~~~~~~~~~~~~~~~~~~~

``dv/unit/ringwr/mfrb_ringwr_tb.sv`` runs ``mfrb_ring_writer`` and its
sub-modules with the ``full4`` configuration package, four beams of 1,024
channels, so every sample is written as 16 beats. The ring writer, packer and
tracker checkers and the primitive checkers are bound as in the top level. The
testbench plays the decimators on the three input streams and the memory
manager on the client write port.

Each pass gets its own stream. In the ``random`` case the four beams are
interleaved at random:

- spectra of 256 beats of four channels, with short idle gaps;
- gaps of 1, 2 or 1,024 samples or a random length, sometimes followed at
  once by a second gap or a resync of the same beam;
- resyncs that jump ahead by up to three ring depths.

Every beam starts a few samples before the end of its ring, at a random 40-bit
sequence number, so that slots wrap, and the three region bases are random
pages. The three random streams are not tied to one another in time, so the
floor of *Front-end processing*, section Lead over the fills, joins the passes
of a beam only where their positions happen to line up. The directed cases
below start pass ``p`` of every beam at the same random full-rate sample
shifted right by ``p``, 80 full-rate samples before the end of the pass-0
ring, as the decimators would deliver it. In the case ``wrap`` (group ``ringwr_seq_wrap``) every beam starts instead up
to 300 positions below the sequence wrap of its pass, 2^(48-p), so that
spectra, gaps and resyncs all cross it. The reference keeps positions without
wrapping and reduces them modulo 2^(48-p) wherever it compares them with the
design, and the run fails unless every ring has crossed the wrap. The memory side changes its behaviour in phases of 2,000 to 20,000
cycles: ready in every cycle, or in 90 %, 50 % or 15 % of the cycles, and
response stalls of 1,000 to 9,000 cycles that fill the writer's completion
queue. Completions come one a cycle in write order, at least two cycles after
their marked beat.

The reference follows *Interface specification*, section Input rings, and
*Front-end processing*, section Ring writing, and uses nothing of the design.
It checks:

- every beat address lies in a ring, at a beat of the slot of a sample of the
  current epoch, or of an earlier epoch while a resync is still on its way
  through the writer;
- a live beat carries its sample's bytes, channel ``c`` at byte ``c``, and a
  fill beat is zero with ``rw_mm_wr_fill`` set;
- no beat is written twice, and every beat has all its byte strobes;
- a fill beat never lands on a slot whose newer sample has been offered, and
  never writes a sample once a sample a ring depth or more later has been
  offered, and no fill sample is left unwritten because its slot was taken;
- ``durable`` never covers a sample before every beat of it has its
  completion or a sample a ring depth or more later has been offered;
- every pass-0 gap is reported to the trial unit once, in order;
- after the drain, the epoch, ``durable`` and ``valid_from`` of every ring,
  and the bytes of every slot whose newest sample is known.

The part of a fill that a resync cuts short is dropped, so the final
comparison leaves out the fill samples of an epoch that ended. A resync is
taken into the packer's input buffer and waits there for the old
epoch's writes, so those writes can follow its handshake. The reference keeps
the unwritten samples of earlier epochs and matches a beat against them first,
until the ring's ``generation`` has changed once for every resync offered. The count of
spectra taken during a fill and the write rate, two of the run figures, read the
trackers' fill flags by name. Nothing else is read from inside the design.

The random run fails unless it made multi-beat writes and fill writes, took
spectra during a fill, held beats under back-pressure and had 32 completions
or more outstanding. Every case fails when a fill sample is left unwritten
because a newer sample took its slot, which the lead rule rules out. With the bound checkers left out, four one-line faults applied
by hand on a copy of the RTL (beat index, completion before response, gap
end, pass-1 slot) were each caught by the reference. A fifth (fill data taken from the live data register) was
equivalent, because that register holds zeros for a fill beat.

.. list-table::
   :header-rows: 1

   * - Group
     - Seed
     - Cycles
     - Live and fill samples
     - Fill samples left unwritten
     - Bytes compared at the end
   * - ``ringwr_full``
     - 1
     - 1,672,246
     - 5,669 and 60,074
     - 0
     - 13,357,056
   * - ``ringwr_full_seed_2``
     - 2
     - 1,854,413
     - 5,708 and 65,591
     - 0
     - 19,778,560
   * - ``ringwr_seq_wrap``
     - 3
     - 1,510,750
     - 5,697 and 62,580
     - 0
     - 16,834,560
   * - ``ringwr_reader``
     - 1
     - 1,514,699
     - 5,676 and 60,355
     - 0
     - 18,352,128

In every case but ``reader`` no reader is reported, and the run fails when
``rw_ctrl_overrun`` is set at the end. The ``reader`` case (group
``ringwr_reader``) is a random run with a slow reader on every ring. Each
reader reports the ``valid_from`` that it last saw as the oldest sample it
needs, in 7 of 8 looks, and looks again after 100 to 3,000 cycles, so the
writer overruns it once the ring has wrapped. The run fails unless a write
overran a reader, and the run above counted 3,170 such writes. It is the only
unit run in which ``a_ring_slot`` can fail, because that assertion applies
only to the slot of a sample that a reader still needs.

The ``lag_gap`` case plays, in every pass at once, what ingest sends after an
outage of every beam. Beam 0 moves ahead, and beams 1 to 3 each get a lag fill
(745, 1,024 and 600 samples in pass 0, halved in each later pass) and then a
gap of their own (255, 300 and 1 samples) followed by a spectrum. Beam 1 ends
with one extended fill, and beam 2 with a fill and a pending gap because its
two gaps together exceed ``GAP_MAX >> p``. All four beams then send 24 rounds
of spectra while the fills are written, and beams 1 and 3 take short gaps that
become pending, one of them extended by a second gap. Beam 0 last takes a
fill, a spectrum and a second gap twice, once behind a 100-sample fill and once
with the write responses held until its spectra are written. The memory side
is ready in every cycle. The case fails when any pass holds an offered beat
off for more than 256 cycles, one spectrum time of the front end, and it also
applies every check of the random run except the coverage figures above.
Every run also reports the write rate: the beats written in the cycles in
which a fill is open and the memory side is ready, divided by those cycles,
and the longest run of beats written back to back. The figure is only
reported, and it stays below one because a fill is still open while its last
writes wait for their completions.

.. list-table::
   :header-rows: 1

   * - Group
     - Longest wait, passes 0, 1 and 2
     - Cycles
     - Live and fill samples
     - Write rate with a fill open
   * - ``ringwr_lag_gap``
     - 28, 34 and 50 cycles
     - 96,024
     - 342 and 5,496
     - 0.993 beats a cycle, 87,376 beats in the longest run

The ``third_gap`` case plays, in every pass at once, an outage of every beam
followed by two short losses while the fills run. Every beam gets a gap of
``GAP_MAX >> p`` samples, a spectrum, a gap of 4 samples and a spectrum, so
that it holds a long fill and a pending gap with a spectrum after it. Each beam
then loses a third stretch of 3 samples while its first fill is still active,
which the case checks through the trackers' fill flags. Beam 0 gets a gap of 2
more samples directly after its third one, which extends the newer entry while
both are in use. Sixteen rounds of spectra follow. The memory
side is ready in every cycle, and the case fails when any pass holds an offered
beat off for more than 256 cycles, as ``lag_gap`` does, and applies the same
checks. With a single pending gap per beam and pass the third gaps waited for
the long fills, and the longest waits were 16,417, 72,491 and 101,961 cycles.

.. list-table::
   :header-rows: 1

   * - Group
     - Longest wait, passes 0, 1 and 2
     - Cycles
     - Live and fill samples
   * - ``ringwr_third_gap``
     - 28, 31 and 47 cycles
     - 121,936
     - 252 and 7,258

The ``queue`` cases drive the overflow gap queues, with the memory side ready
in every cycle except in ``queue_resync``, which keeps the random pressure of
the ``random`` case. Each starts as ``third_gap`` does, so that every beam
holds a long fill and both pending gaps when its later gaps arrive.

- ``queue_gaps``: every beam then loses a fourth stretch of 2 samples and a
  fifth of 1 sample, each closed by a spectrum, while its first fill is still
  active. Both go to the queue, and the case fails when any pass holds an
  offered beat off for more than 256 cycles.
- ``queue_wrap``: as ``queue_gaps``, with every beam started
  ``(GAP_MAX >> p) + 8`` positions below the sequence wrap of its pass, so
  that the long fill crosses it and the queued gaps lie beyond it.
- ``queue_full``: beam 0 then sends ``GAP_QUEUE_DEPTH + 6`` gaps of one
  sample back to back. The queue of every pass must fill and its packer must
  then wait for room, and the wait limit applies until the queue fills. In
  the run below the packers waited 13,820, 24,363 and 29,962 cycles in all
  for room.
- ``queue_fit``: only beam 0 gets the long fill and both pending gaps. It then
  sends ``GAP_QUEUE_DEPTH + 1`` gaps of one sample, which fill the queue, and
  beam 1, which has no fill, sends a gap of 5 samples. That gap fits its
  tracker, so it must reach the tracker within 8 cycles of its offer, past
  the full queue, and the case fails unless the queue is still full and the
  gap does not go to it. The case reads the queue's room flag and the
  packer's hand-over to the trackers by name.
- ``queue_resync``: the fourth gaps (200 samples shifted right by ``p`` in
  beam 1) and fifth gaps go to the queue. Beam 2 then resyncs while its
  queued gaps wait behind those of beams 0 and 1, and it queues gaps of its
  new epoch behind them. Beam 1 resyncs once its queued gap of 200 samples
  is being filled.
- ``queue_clear``: ``queue_gaps``, then a halt with gaps still queued in at
  least one pass and a clear, then ``queue_wrap``. After the clear every
  queue must be empty, every fill inactive and every ring unstarted, and the
  wait limit applies throughout.

Every ``queue`` case also fails unless each pass queued at least
``NUM_BEAMS`` gaps.

.. list-table::
   :header-rows: 1

   * - Group
     - Longest wait, passes 0, 1 and 2
     - Cycles
     - Live and fill samples
     - Gaps queued a pass
   * - ``ringwr_queue_gaps``
     - 28, 31 and 47 cycles
     - 122,816
     - 276 and 7,288
     - 8
   * - ``ringwr_queue_wrap``
     - 28, 31 and 47 cycles
     - 122,816
     - 276 and 7,288
     - 8
   * - ``ringwr_queue_full``
     - 28, 31 and 47 cycles before the queue filled
     - 125,952
     - 108 and 7,654
     - 134
   * - ``ringwr_queue_resync``
     - not bounded
     - 264,981
     - 198 and 9,466
     - 10
   * - ``ringwr_queue_clear``
     - 28, 31 and 47 cycles
     - 147,090
     - 552 and 14,576
     - 16
   * - ``ringwr_queue_fit``
     - 28, 31 and 47 cycles before the queue filled
     - 39,784
     - 81 and 2,215
     - 129

Each random group runs 2,000 items a pass. You run one with
``dv/unit/ringwr/run.sh SEED [ITEMS] [CASE]``, where ``CASE`` is ``random``
(the default), ``lag_gap``, ``third_gap``, one of the ``queue`` cases above,
``wrap`` (a random run that starts every ring below the sequence wrap of its
pass) or ``reader``. The build goes to ``build/ringwr``
unless ``RINGWR_VERIF_DIR`` names another folder. ``dv/unit/ringwr/coverage.vlt``
turns the coverage counters of the primitives off in this build, because
their counted lines are judged at the sizes of the small configuration.

Code testbench
~~~~~~~~~~~~~~

``dv/unit/offcode/mfrb_offcode_tb.sv`` compares both companded codes with
the NumPy reference (``encode`` and ``decode`` of ``dv/ref/fdmt_ref.py``).
``dv/unit/offcode/expect.py`` writes the expected code of every 16-bit word
into the build folder at each run, together with a flag for the words that lie
exactly halfway between two levels.

.. list-table::
   :header-rows: 1

   * - Group
     - Words
     - Pass condition
   * - ``offcode_ring``
     - every 16-bit word at each of the 8 code scales of the 3-bit field,
       524,288 words, 1,694 of them ties and 206,651 at the largest code
     - ``mfrb_fdmt_off_code`` with 64 words a beat, as the off-chip engine
       has it, gives the reference code of every word; the beats go in random
       order with the code scale changing from beat to beat, with random
       bubbles and a clear about every 256 beats, after which the beats in
       flight must not come out and are sent again
   * - ``offcode_plane``
     - every 16-bit S/N word ``Z``, 65,536 words, 180 of them ties
     - the plane code functions of ``mfrb_trial_pkg`` give the reference code
       at code scale 0 and its decoded value

With ties rounded up, as the plane code did before, ``offcode_plane`` fails on
96 words, all of them ties. You run a group with ``dv/unit/offcode/run.sh
ring|plane SEED``. The build goes to ``build/offcode`` unless
``OFFCODE_VERIF_DIR`` names another folder.

Bound checkers
--------------

Every unit with concurrent assertions has a checker in ``rtl/chk``, which
``rtl/chk/mfrb_bind.sv`` binds into it. A checker sees the unit's ports and,
where a rule concerns internal state, some internal signals of the unit. The
internal signals are used to observe the event that a rule is about, such as
an issue, a placement or a push into a queue. Whether a rule applies and
what it expects come from the ports, from a shadow that the checker keeps or
from another unit, so that a wrong decision of the unit is not excused by the
same decision. The table lists the references that were moved from the unit
into its checker.

.. list-table::
   :header-rows: 1

   * - Checker
     - Reference
     - Taken from
   * - ``mfrb_fdmt_sched_chk``
     - the restart of a beam that lets ``a_key_order`` accept a smaller key,
       and the restart counts of ``a_restart_spread``
     - ``started``, ``epoch`` and ``generation`` of ``rw_all_ring_state``,
       compared with the previous cycle, and the checker's own count of
       restarts per beam and pass, modulo four
   * - ``mfrb_cluster_chk``
     - the floor of the detection's beam in ``a_fresh_late``, and the late
       test that ``a_fresh_friend``, ``a_decide_place`` and ``a_fresh_rel``
       leave out
     - the peak time of the beam's last candidate on ``clu_cq_cand``,
       forgotten at ``clu_cq_beam_clear`` and ``ctrl_all_clear``. A candidate
       on the port in the decide cycle counts already.
   * - ``mfrb_ctrl_chk``
     - ``CONTROL.SEARCH_RESET`` in ``intake_after_busy``, and the open input
       packet in both intake assertions
     - APB writes of 1 to the bit up to ``ctrl_all_clear``, and the ``s_axis``
       handshakes with ``s_axis_tlast``. ``intake_busy_bit`` asserts that the
       unit's own flag agrees.
   * - ``mfrb_cq_chk``
     - the triggers that hold back a new candidate in
       ``a_new_candidate_waits``
     - the triggers taken from the cluster unit, less those taken by the
       output framing and those dropped by the rate limit or on a full queue.
       A drop leaves the count in the cycle of its strobe.
   * - ``mfrb_cq_chk``
     - the full drops behind ``a_trigger_first`` and ``a_cand_accounted``
     - ``cq_ctrl_cand_drop_full`` and ``cq_ctrl_trig_drop_full``, one cycle
       after the decision. The checker also keeps the level of both queues
       from these strobes and the output handshakes, and
       ``a_cand_drop_when_full`` and ``a_trig_drop_when_full`` assert that a
       full drop finds ``CAND_DEPTH`` or ``TRIG_DEPTH`` entries.
   * - ``mfrb_cutout_chk``
     - the read position in ``a_overtaken_flagged``
     - the copy's read requests and returned beats. The position is the
       sample of the oldest beat still to return, or else the next sample to
       request, starting at the span's first sample of the epoch. It closes at
       the end of the span (cut to the slot), at an epoch change of the beam
       and at a slot write of a sample that was never requested, which is how
       a timed-out copy ends. It is compared from the copy's first read,
       because the unit places a copy for a few cycles before its own
       position is live, so a copy that reads nothing is not followed.
       ``a_read_in_order`` asserts that every request starts at the next
       sample.
   * - ``mfrb_fdmt_reader_chk``
     - the beam, pass and sample of a request in ``a_req_slot`` and
       ``a_req_ring``, and the request that ``a_req_durable`` checks
     - the blocks taken on ``sch_rd_blk``, split by the checker at the ring
       wrap, the block end and ``REQ_BEATS_MAX`` from the epoch at acceptance.
       The ring state is recorded as each request is formed and compared
       when the request is taken. A block whose beam restarts may end early,
       and so may a block that is not durable in the epoch in which it is
       accepted, because the scheduler issued it just before a restart.
       Restarts are the checker's own count of ``generation`` changes from
       one cycle to the next, per beam and pass, never a compare of two
       generation bits.
   * - ``mfrb_fdmt_reader_chk``
     - the restarts that ``a_req_epoch`` forbids before a request
     - the same restart count, taken one cycle after the block is accepted,
       when the reader takes its epoch. A request formed after any later
       restart of the block's beam and pass fails.
   * - ``mfrb_ingest_chk``
     - the commit decision behind ``a_ack_quiet``
     - ``ing_ctrl_newest_seq`` and ``ing_ctrl_newest_valid``, which
       ``a_ack_settled`` holds from the acknowledge until the first header
       after the hold has left the input buffer. ``a_ack_quiet`` keeps the
       hold and the buffer output.
   * - ``mfrb_ring_track_chk``
     - the bound of ``a_durable_cap``, the queued state that
       ``a_gap_behind_queue`` excludes and the quiet state that
       ``a_resync_quiet`` expects
     - the beam's queued gaps, pushed by the packer and handed over by the
       queue, the leftovers that a resync or a cancel leaves, the fill taken
       from the queue and followed by its completions, the live and fill
       writes in flight and the fill samples not yet taken. ``a_queue_counts``
       asserts that the tracker counts the same queued gaps and leftovers, and
       ``a_take_order`` that the queue hands the beam's gaps over in push
       order.
   * - ``mfrb_ring_track_chk``
     - the quiet, queued and leftover flags that ``a_flags_lag`` expects
     - the same counts, with the checker's own open fill. The fill opens with
       a gap or a take from the queue, and closes one cycle after no sample of
       it is owed (or a cancel came) and none is in flight, or a cycle later
       when a gap or a fill take reaches the tracker in that cycle.
   * - ``mfrb_ring_writer_chk``
     - the room of each gap queue, which ``a_queue_level`` compares with
       ``gapq_pack_room``
     - the gaps pushed into the queue and not yet handed to a tracker
   * - ``mfrb_ring_pack_chk``
     - the reasons that let ``a_gap_held`` and ``a_live_held`` hold an item,
       and the gaps that ``a_gap_queued`` sends to the queue
     - the input buffer, followed from the decimator handshake, the words of
       earlier spectra still in the sample FIFO, the trackers' room and queued
       flags at the packer's ports, and the cycle after each item on
       ``pack_trk_*``. ``a_head`` asserts that the buffer's output agrees with
       the copy, and ``a_gap_queued`` also compares the beam, first sample
       and size of every gap handed on.

The assertions that still take a reference from the unit they check are
listed in *Known issues*, section Weaknesses.

Each change in the table was tried against a one-line fault in a copy of the
unit, built from a copy of the file list that names the faulty file. The old
form of the checker was bound beside the new one under another module name,
so both saw the same run. For the queue, cut-out, reader and ingest faults a
plusarg of the copy switches the fault on, so one build served the runs with
and without it, and the runs were made with ``+verilator+error+limit`` raised
so that every failing assertion was counted.

.. list-table::
   :header-rows: 1

   * - Fault
     - Test
     - New form
     - Old form
   * - ``mfrb_fdmt_sched``, the generation test of every beam reads beam 0,
       so a restart of beam 0 also restarts every other started beam for one
       cycle
     - ``uc_restart_backward``
     - ``a_key_order`` fails for beam 1 at cycle 105,303, when the beam takes
       a block below its last key
     - silent in that cycle, and silent over the whole run of 726,150
       cycles when it is the only scheduler assertion bound. That run fails
       only in the end-of-test checks, on the cut-out completions of beams 1
       to 3 and on ``CNT_BLOCKS`` (571 against 517).
   * - ``mfrb_cluster_beam``, the working floor keeps its value on a release
     - ``cluster_random``, ``cluster_epoch``
     - ``a_fresh_late`` fails at the first detection decided below the floor
     - silent. Bound alone, it lets ``a_peak_order`` fail later in
       ``cluster_random``, and ``cluster_epoch`` ends with 30 records where
       34 are expected.
   * - ``mfrb_cq``, the trigger queue is left out of the test that holds back
       a new candidate
     - ``be_cutout``, ``be_flood``
     - ``a_new_candidate_waits`` fails 8 times in ``be_cutout`` and 77 times
       in ``be_flood``, each time a candidate is shown while a trigger waits
       in its queue
     - ``a_new_candidate_waits`` is silent. ``a_trigger_first`` fails in both
       forms, 8 and 20 times, for the candidates that the output framing then
       takes ahead of the trigger.
   * - ``mfrb_cq``, both queues report full one entry early (255 candidates,
       15 triggers)
     - ``be_flood``
     - ``a_cand_drop_when_full`` and ``a_trig_drop_when_full`` fail at each
       of the 1,101 and 1,093 full drops
     - silent, and the test passes, because the bench can only compare the
       drops with the counters
   * - ``mfrb_cutout_copy``, the return position of a copy starts half a
       ring (8,192 samples) ahead of the span
     - ``be_cutout``, on a copy of the bench in which ``valid_from`` equals
       ``durable`` from cycle 60,000, so the three copies after it are
       overtaken
     - ``a_overtaken_flagged`` fails from the first read of each of the three
       copies, 6,244 times in all. With the correct unit the same bench leaves
       it silent, and the three copies end with status 1.
     - silent, and the test passes, because the ring data in the memory model
       is still intact
   * - ``mfrb_fdmt_reader``, the sample of the next request of a block skips
       one sample
     - ``fdmt_stream``, ``fdmt_passes``
     - ``a_req_slot`` fails at the second request of each block split at a
       ring wrap, 3 and 1 times before the benches stop on their row errors
     - silent. Both tests fail in their row comparison.
   * - ``mfrb_ingest``, the commit idle leaves out the header stage
     - ``fe_commit_live``
     - ``a_ack_settled`` fails 8 times, when the newest sequence number
       moves after an acknowledge
     - ``a_ack_quiet`` fails 20 times, because the unit's own idle drops in
       the cycle after the acknowledge. The test fails on 10 commit
       decisions.

The ring tracker and packer faults were run in the ring writer testbench
(four beams of 1,024 channels), with the new checkers only. The old form was
not run beside them.

.. list-table::
   :header-rows: 1

   * - Fault
     - Test
     - Result
   * - ``mfrb_ring_track``, the bound of a fill taken from the queue is its
       end rather than its first incomplete sample
     - ``ringwr_queue_full``, ``ringwr_queue_resync``
     - ``a_durable_cap`` fails, together with ``a_durable_complete`` of
       ``mfrb_ring_writer_chk``. ``ringwr_queue_gaps``, ``ringwr_queue_wrap``
       and ``ringwr_third_gap`` pass with the fault.
   * - ``mfrb_ring_track``, the queued state leaves out a fill taken from the
       queue
     - ``ringwr_full``, ``ringwr_queue_resync``
     - ``a_gap_behind_queue`` fails 6 times in ``ringwr_full``, and
       ``a_durable_cap`` fails in both
   * - ``mfrb_ring_track``, the quiet state leaves out the live writes in
       flight
     - ``ringwr_full``
     - ``a_resync_quiet`` fails at the first resync that finds a live write
       outstanding. ``ringwr_queue_resync`` and ``ringwr_queue_full`` pass
       with the fault.
   * - ``mfrb_ring_pack``, a gap is sent to the queue while any beam of its
       pass has queued gaps
     - ``ringwr_full``
     - ``a_gap_queued`` fails 12 times, and the test passes otherwise.
       ``ringwr_queue_full`` and ``ringwr_queue_gaps`` pass with the fault.
   * - ``mfrb_ring_pack``, the room of a gap is read for the beam of the
       previous item
     - ``ringwr_queue_gaps``
     - ``a_gap_queued`` fails 18 times, with ``a_gap_room`` and
       ``a_gap_pending_tail`` of the tracker checker and
       ``a_durable_complete``
   * - ``mfrb_ring_pack``, a gap also waits while a second beat is buffered
       behind it
     - ``ringwr_queue_gaps``
     - ``a_gap_held`` fails from the first such gap, and the run stops
   * - ``mfrb_ring_track``, the quiet state leaves out the queued gaps
     - ``ringwr_queue_resync``, ``ringwr_queue_full``, ``ringwr_full``
     - ``a_flags_lag`` fails 4,489, 728 and 34 times, and the runs pass
       otherwise
   * - ``mfrb_ring_track``, the queued state leaves out a fill taken from the
       queue
     - ``ringwr_queue_gaps``, ``ringwr_queue_resync``, ``ringwr_full``
     - ``a_flags_lag`` fails in every cycle of a queued fill, until the error
       limit of 100,000 stops each run. ``a_gap_behind_queue`` also fails in
       ``ringwr_full``.
   * - ``mfrb_ring_issue``, ``valid_from`` of passes 1 and 2 raised to
       ``w - DEC_DEPTH`` instead of ``w + 1 - DEC_DEPTH``
     - ``ringwr_reader``, ``ringwr_full``
     - ``a_ring_slot`` fails from the same write as ``a_valid_from_cover``
       in ``ringwr_reader``, 46,513 times before the error limit of 100,000
       stopped the run. In ``ringwr_full``, which has no reader, only
       ``a_valid_from_cover`` fails, and the testbench finds ``valid_from``
       one short on 4 rings at the end.
   * - ``mfrb_ring_writer``, the lead limit of every tracker set to
       ``DEPTH - BLOCK_LEN``
     - ``ringwr_full``, ``ringwr_full_seed_2``, ``ringwr_lag_gap``
     - ``a_live_margin`` fails 16 and 36 times in the random runs, and the
       runs pass otherwise. ``a_live_lead`` takes the same limit and stays
       silent. ``ringwr_lag_gap`` passes with the fault, because its fills
       never hold a spectrum back.
   * - ``mfrb_ring_pack``, every gap waits while the queue of its pass is
       full, also one that fits its tracker
     - ``ringwr_queue_fit``, ``ringwr_queue_full``,
       ``ringwr_queue_resync``, ``ringwr_full``
     - ``a_gap_held`` fails while the gap of beam 1 waits, and the testbench
       finds it at its tracker 15,560, 26,123 and 31,607 cycles late in
       passes 0, 1 and 2. The other three groups pass with the fault,
       because no gap that fits its tracker meets a full queue in them, and
       so do the top-level groups ``fe_gap_queue_full`` and
       ``fe_gap_queue_all``, run on a copy of the whole tree.
   * - ``mfrb_ring_gapq``, the room flag drops one entry early
     - ``ringwr_queue_full``, ``ringwr_queue_fit``, ``ringwr_queue_gaps``
     - ``a_queue_level`` fails in both full cases, and ``ringwr_queue_full``
       passes otherwise. In ``ringwr_queue_fit`` the last gap of beam 0 then
       waits for room, and the gap of beam 1 behind it reaches its tracker
       15,566 to 31,613 cycles late. ``a_gap_held`` is silent, because it
       takes the room from the queue's port. ``ringwr_queue_gaps`` never
       fills its queue and passes.

The last six faults were run with ``+verilator+error+limit`` raised, so
that every failing assertion was counted, and with the checkers of the present
tree only. The old form of
``a_flags_lag`` compared the flags with ``quiet_now`` and ``cap_on`` of the
tracker, which carry the first two faults themselves, so it was not run.

The same kind of fault in the sequence stage of ingest shows at no port in
``fe_commit_live``, ``fe_commit_race`` or ``fe_reconfig``. Both forms stay
silent and the tests pass, because the acknowledge is registered and the
sequence stage has decided by the cycle in which it shows.

With every checker bound, the scheduler fault is caught first by
``a_same_count`` of ``mfrb_epoch_count_chk`` in the cycle of the made-up
restart, because the cluster unit and the cut-out admission count the
beam's epochs themselves. Without that checker, ``a_oldest_forward`` fails
one cycle later in both forms, because it already took its restarts from the
ring state. ``a_key_order`` was therefore tried with the other assertions of
both scheduler checkers removed. The fault does not show in
``fdmt_top_resync``. It has not been tried in ``fdmt_restart``, whose
testbench drives the generation bit of every ring as the ring tracker does.

Checker cost in simulation
~~~~~~~~~~~~~~~~~~~~~~~~~~

Verilator copies every variable that a concurrent assertion reads at the
start of each evaluation, so that the assertion sees the values from before
the edge. The top-level harness evaluates twice a clock cycle. Where a
property compares wide words or reads a shadow queue, the checker computes
the comparison in a one-bit signal of its own and the property reads that
bit. The signal is marked ``/* verilator public_flat_rd */``, because
Verilator otherwise substitutes the expression back into the property and
copies its operands again. Only the design and the checker change those
operands, never the harness between two evaluations, so the copied bit
always equals the comparison of the copied operands and an assertion fails
in the same cycles as before. The properties in this form are
``a_out_stable`` and ``a_data_order`` of ``mfrb_fifo_chk``, ``a_read_data``
of ``mfrb_ram_chk`` and the queue checks of the cut-out, candidate queue,
injector, off-chip FDMT and trial checkers. In the top-level harness the
copy fell from about 20,100 words an evaluation, most of them the shadow
contents of the FIFO checkers, to about 3,400, and from nine checker queues,
each of which allocated memory on every copy, to none.

``mfrb_ram_chk`` keeps a fixed shadow array over every address that the port
can carry, with a written bit a word, and a shift register of
``READ_LATENCY`` expected words with a count of the edges seen, in place of
an associative array and a queue. It makes the same checks and allocates no
memory while it runs.

Planted faults were applied to copies of the tree and run in ``prim_flop``
(seed 1, ``+verilator+error+limit+200``) with the old and the new checkers:
inverted ring data in ``mfrb_fifo`` and an inverted word at address 0 in
``mfrb_ram_1r1w``. Each fault gave the same 200 assertion failures at the
same times with both forms (``a_data_order`` and ``a_read_data``), and only
the order of the failures within one time step differed. The groups below
were run with the harness built before and after the change, side by side
under the same load (about 10 to 16 on 8 cores). Each printed the same lines
apart from its speed, and the coverage data of the two groups on the
coverage harness was equal point for point apart from the source lines of the
moved cover properties.

.. list-table::
   :header-rows: 1

   * - Group
     - Harness
     - CPU seconds before
     - CPU seconds after
   * - ``uc_cutout_stale_16``
     - normal
     - 53.7
     - 42.6
   * - ``search_normal``
     - normal
     - 160.7
     - 130.1
   * - ``uc_cutout_stale_two_beams``
     - coverage
     - 75.3
     - 61.1
   * - ``uc_bad_input``
     - coverage
     - 197.0
     - 175.9

Formal proofs
-------------

Each proof has a folder in ``dv/formal`` with its harness and ``.sby`` file,
and a test group whose command calls ``dv/formal/run_sby.sh``. ``make formal``
runs these groups, two at a time, and fails when a folder of ``dv/formal`` has
no group. ``make test`` runs every other group. You run one proof with::

   bash dv/formal/run_sby.sh ring_overrun

The script writes to ``build/formal`` unless ``FORMAL_VERIF_DIR`` names another
folder, runs up to ``SBY_JOBS`` tasks at once (2 by default), prints every
task's result and its time, and ends with ``PASS name`` or ``FAIL name``. The
exit status is 1 when a property fails and 2 when the proof does not run.

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit
     - Engine and size
     - Properties
   * - ``mm_rd_tracker``
     - ``mfrb_mm_rd_tracker``
     - ``abc pdr``, 4 IDs
     - an offered ID is free, an ID is offered whenever one is free, the IDs
       in use and their count equal the IDs handed out and not freed, and a
       response for an ID in use is known
   * - ``ring_ptr``
     - ``mfrb_ring_track``
     - ``smtbmc bitwuzla``, k-induction of depth 3, 5-bit positions, ring
       of 8, ``LEAD_MAX`` of 5, cover with ``smtbmc`` to 24 cycles
     - ``durable`` stays below every incomplete sample, ``durable`` and
       ``valid_from`` never pass the written position or move back within an
       epoch, a slot being written holds a sample below ``valid_from``, and
       no spectrum or fill sample is taken more than ``LEAD_MAX`` above the
       floor
   * - ``mm_rd_progress``
     - ``mfrb_mm_rd_tracker``
     - ``abc pdr``, 4 IDs, reads returned within 6 cycles, cover with
       ``smtbmc`` to 24 cycles
     - a burst that waits for a read ID gets one within 7 cycles
   * - ``ring_overrun``
     - ``mfrb_ring_track``
     - ``abc pdr``, 6-bit positions, cover with ``smtbmc``
     - ``trk_overrun`` pulses once for every raise of ``valid_from`` that
       passes the oldest sample a reader still needs, and at no other time
   * - ``fdmt_ring``
     - ``mfrb_fdmt_off_slot``
     - ``abc pdr``, passes 0 and 1, 3-bit block indices, cover with
       ``smtbmc`` to 48 cycles
     - see *FDMT engines*, section Checks

The ``ring_ptr`` proof is unbounded. Its harness offers the tracker what the
packer, the fill engine and the issue stage can offer (up to 3 live samples
waiting, gaps of up to 3 samples, 4 samples in flight) and keeps every sample
that is waiting or in flight. It offers a gap while no fill is active, or
directly after a gap to extend the active fill within 3 samples, so a gap never
becomes pending. As the issue stage does, it tells the tracker to raise
``valid_from`` for a written sample only when the sample's candidate lies above
``valid_from``. As the packer does, it holds a resync until the tracker's quiet
flag is set and for one cycle after each item, because the flag trails the
tracker by a cycle. The pending gap is left to the ring writer testbench and
the bound checkers.

The floor is a free input of the harness. It is assumed only to lie at or
below ``durable`` (by the signed difference of positions), because the floor
of a beam includes its own pass, and it is left free in the cycle of a resync
and the cycle after, while the floor register may still hold the old epoch.
Within an epoch it may rise and fall by any amount. The harness honours the
holds as the packer and the fill engine do:

- a spectrum is taken only two cycles after the previous item of the pass,
  and only when the spectrum hold was clear one cycle earlier, which is the
  cycle in which the packer takes it;
- a fill sample is taken only when the fill hold was clear one cycle earlier,
  in the cycle the fill engine offered it;
- once a cancel is offered, no spectrum or gap comes before its resync,
  because the resync waits at the packer's output ahead of them.

No further bound on the lead is needed. The holds keep every spectrum within
``LEAD_MAX`` of a floor at or below ``durable``, and a gap brings at most 3
samples past that, which the fill hold keeps from being written early. The
lead properties compare a spectrum with the floor two cycles before it reaches
the tracker and a fill sample with the floor one cycle before, since these
are the floors that the holds were worked out from. Each is also checked
against the present floor while the floor has not fallen in between. A fall
of the floor within these cycles, as when another pass of the beam starts a
fill, is one of the exemptions of the lead rule, and so is the fill that
holds up the head of a gap queue, which the harness never hands the tracker.

Strengthening invariants (the ``a_inv_*`` assertions, proved with the rest) tie the tracker's flops to that record:

- the written position, the live count and the fill count of the tracker equal
  those of the harness, and the fill samples in flight follow ``fill_pos`` one
  by one;
- the tracker's note that the newest item was a gap equals the harness's, and
  while it is set no live sample waits and the active fill ends at the written
  position with no live sample above it;
- while a gap is filled, the live samples written before it lead the queue of
  samples in flight and end just below ``fill_pos``, those accepted after it are
  consecutive from ``fill_hi`` up to the next live sample, and none of them
  completes while one from before the gap is in flight;
- every sample in flight lies between ``durable`` and the written position and
  less than a ring depth above ``valid_from``;
- one past the highest sample written in the epoch, which the harness keeps,
  lies between ``valid_from`` and the written position, at most a ring depth
  above ``valid_from``, and not below ``durable`` unless a cancelled fill has
  frozen it;
- ``live_lo`` is the oldest live sample not yet complete, unless frozen;
- the quiet flag is set only while no live sample is outstanding and no fill
  is active, or in the cycle after an item;
- the written position lies at most ``LEAD_MAX + 1`` above ``durable``, and
  at most 3 more while the newest item is a gap that is still being filled
  or was cancelled, the next fill sample and one past the highest sample
  written lie at most ``LEAD_MAX + 1`` above ``durable``, and a cancelled
  fill or a frozen ``durable`` is always followed by a waiting resync.

With these, induction closes at depth 3. The covers reach a spectrum taken
exactly ``LEAD_MAX`` above a floor below ``durable`` and a fill sample at the
largest lead that its hold allows (step 5), a gap filled with live samples
waiting behind it (step 6) and a raise of ``valid_from`` half a ring past the
epoch (step 16). The invariants read the tracker's flops by hierarchical
name, so a renamed flop in ``mfrb_ring_track`` stops the proof from building.

The depth of 3 is the length of the induction, not a bound on the trace. In
prove mode SymbiYosys runs two checks. The base case checks every trace of the
first 3 cycles from reset. The induction step starts from any 3 consecutive
states, reachable or not, in which every assertion and assumption holds, and
shows that the assertions also hold in the state that follows. Together they
cover every reachable state at any depth. The depth only has to be long enough
for the step to rule out the unreachable states that satisfy the assertions,
and the invariants above do that within 3 cycles. When the step does not
close, SymbiYosys reports no pass, and ``run_sby.sh`` fails every proof that
does not end in a pass, so a change that weakens the invariants cannot pass
quietly. The proof took 65 s and its cover 99 s on a shared 8-core machine,
101 s in all with the two run side by side.

Three altered copies of the tracker show that the lead properties catch a
fault. With the spectrum hold set one sample too late, or computed from
``durable`` instead of the floor, ``a_live_lead`` fails, and with the fill
hold's slack of 2 removed ``a_fill_lead`` fails. In each case a bounded run
of the harness from reset fails within 5 cycles, and it still does when the
check is left out for the first sample of an epoch, so the trace does not
rest on the floor of the old epoch.

The ``ring_overrun`` harness drives every input of the tracker freely, except
that it raises ``valid_from`` only to a candidate above it, as the issue stage
does. It assumes only that a resynchronization and an issued write never fall
in one cycle, which the packer guarantees by resynchronizing only when nothing
is in flight.

The proofs cover exclusive ownership (a read ID or a ring slot has one user at a
time), order (the ring pointers never move back), nothing lost or duplicated
(one overrun pulse for every overrun, the IDs in use equal the IDs handed out)
and progress within a bound (a waiting burst gets a read ID). The time order of
each beam's candidates and the single use of every input spectrum are checked
in simulation only.

The ``mm_rd_progress`` harness drives the tracker's requests freely and frees
only IDs in use. It assumes that every read frees its ID within
``RETURN_BOUND`` cycles of its grant (6 in CI) and proves that no ID is
missing for more than ``RETURN_BOUND + 1`` cycles. With one grant a cycle, the
oldest of the 4 IDs in use was granted 3 cycles before the newest, so the
longest wait that the cover reaches is 2 cycles, below the proven 7. The
assertion is written in the one-expression clocked form that Yosys reads
(``assert property (@(posedge clk) !rst_n || alloc_valid || wait_q <
WAIT_BOUND)``).

The assumed bound stands for everything outside the tracker: the
read-address queue, the memory's latency, the read-data channel and the
reorder buffer up to the last beat of the burst. The proof covers the
tracker's own part of the wait: with every ID in use, an ID is offered at
most one cycle after the next free, and no freed ID is lost or held back in
the free list. The tracker counts no cycles, so its part does not depend on
the value of the bound. The proof itself has been run only at the sizes in
the table below, the first in CI and the others by hand outside it.

.. list-table::
   :header-rows: 1

   * - IDs
     - ``RETURN_BOUND``
     - Result
     - Run
   * - 4
     - 6
     - proved in 1 s, with a wait of at most 7 cycles
     - ``make formal``
   * - 8
     - 40
     - proved in 35 s, with a wait of at most 41 cycles
     - ``sby`` by hand, with ``-G NUM_IDS=8 -G RETURN_BOUND=40`` added to
       the ``read_slang`` line
   * - 16
     - 200
     - undecided, ``abc pdr`` stopped after 15 minutes on a loaded machine
     - the same, with 16 and 200
   * - 64
     - 6
     - undecided, ``abc pdr`` stopped after 7 minutes (179 s of engine time)
       to free the machine
     - the same, with 64 and 6

The proof does not cover the bound itself. That a read returns at all, and
how long it takes, follows from the memory and the reorder buffer, which are
not in the proof. For the memory model of the testbenches the time is worked
out under *Read progress in simulation* (``READ_BOUND``, 6,640 cycles) and
checked by ``a_read_returns`` in the memory manager testbench only. A memory
that never answers a read keeps its ID in use, and nothing in the block times
it out, so with every ID held that way the manager stops reading until a hard
reset. The proof does not cover which client gets a free ID either. That is
the arbiter's weighted round robin, whose guaranteed share for the cut-out DMA
``mm_share`` checks in simulation.

The ``fdmt_ring`` proof runs with 3-bit block indices. Eight blocks are the
fewest that wrap the deepest ring of the small configuration (5 slots), and
its cover ``c_reuse`` reaches a block that writes over an older tile of that
ring at cycle 42.

The same properties run as concurrent assertions in the Verilator tests.

.. list-table::
   :header-rows: 1

   * - Proof
     - Assertions in simulation
   * - ``mm_rd_tracker``
     - ``mfrb_mm_rd_tracker_chk`` (every property of the proof, and the
       proof's assumption that only IDs in use are freed), ``a_arid_free`` and
       ``a_r_known`` of ``mfrb_mm_chk`` at the AXI port
   * - ``mm_rd_progress``
     - ``a_id_wait`` (the property of the proof) and ``a_read_returns`` (the
       proof's assumption, at the full bound) of ``mfrb_mm_rd_progress_chk``,
       in the memory manager testbench only
   * - ``ring_ptr``
     - ``a_durable_complete``, ``a_durable_forward``, ``a_valid_from_forward``
       and ``a_valid_from_cover`` of ``mfrb_ring_writer_chk``, and
       ``a_durable_known`` and ``a_valid_from_known`` of
       ``mfrb_ring_track_chk``
   * - ``ring_overrun``
     - ``mfrb_ring_track_chk`` (the overrun property and the proof's
       assumption on resynchronization)
   * - ``fdmt_ring``
     - ``mfrb_fdmt_off_chk``

``mfrb_ring_track_chk`` follows the written position from the tracker's
inputs, as the proof harness does, so the rule that ``durable`` and
``valid_from`` never pass it is checked in every top-level test. The same
checker asserts that every gap fits the room the tracker offered when the
packer took it (``a_gap_room``), and that a gap reaches a beam whose two
pending entries are in use only to extend the newer one
(``a_gap_pending_tail``), because the tracker places a gap on these conditions
without checking them again. The room is offered from a register, one cycle
behind the entries, so ``a_gap_pending_tail`` also catches a gap that the
older room let in but that no longer fits. ``a_room_open`` asserts that the room
is unlimited one cycle after an entry is free, and ``a_gap_held`` of
``mfrb_ring_pack_chk`` that the packer holds a gap only while the queue it
needs is full, words of earlier spectra are still in the packer or the room has
not yet seen the last item. ``a_queue_level`` of ``mfrb_ring_writer_chk``
asserts that a queue reports itself full exactly while more than
``GAP_QUEUE_DEPTH`` of its gaps have been pushed and not handed to a tracker.
``a_raise_ahead`` asserts at every tracker that the issue stage raises
``valid_from`` only to a candidate above it.

The quiet, queued and leftover flags trail the tracker's state by one cycle.
``a_flags_lag`` compares them with the checker's own counts of that state.
``a_resync_quiet`` asserts that a resync finds no live or fill write in flight
and no queued gap of its epoch, and every fill sample of the epoch taken unless
a cancel came. ``a_gap_behind_queue`` asserts
that a gap reaches the fill registers only while the beam has no queued gap
and no incomplete fill taken from the queue. Both use the checker's own
counts, not the tracker's flags.
``a_take_leftover`` asserts that a take from the gap queue meets an active
fill only as a leftover, and ``a_take_alone`` that a take that is not a
leftover never meets a gap from the packer, because the fill range loads on
such a take before the cancel is known.

Read progress in simulation
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``mfrb_mm_rd_progress_chk`` ages every read from the grant of its ID to the
free of that ID, when its last beat leaves the reorder buffer. ``a_read_returns``
fails when a read is older than ``READ_BOUND`` cycles, and ``a_id_wait`` when
no ID has been offered for ``READ_BOUND + 1`` cycles. ``READ_BOUND`` adds up
the worst waits that follow from the memory model of the testbenches, which
answers a read 120 +- 40 cycles after its address and sends one beat a cycle:

.. list-table::
   :header-rows: 1

   * - Wait
     - Cycles
   * - read-address queue (2 entries) and the reorder-buffer pipeline
     - 16
   * - read latency of the memory model
     - 160
   * - beats of the other 63 reads ahead on the read-data channel
     - 1,024
   * - reorder buffer: up to 64 bursts of 16 beats of the read's client, at
       least one beat in every 5 picks of the round robin and one idle cycle
       after each burst
     - 5,440
   * - ``READ_BOUND``
     - 6,640

The channel term assumes that the memory sends due reads oldest first. The
testbench model picks among the due reads at random and drops ``arready`` in
10 % of the cycles, so for it the bound is not a hard limit, only one that a
run exceeds with vanishing probability. The checker prints the longest read and
the longest wait of each run at the end of the test.

The checker is bound to ``mfrb_mm_rd_tracker`` by a bind line in its own file,
which ``dv/unit/mm/run.sh`` reads with the other memory manager checkers.
``rtl/chk.f`` leaves it out, because ``regs_search_events`` and
``regs_ring_overrun`` hold read data in the memory model on purpose, the
second for thousands of cycles.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
     - Make target
   * - the 9 memory manager groups (``mm_random_1``, ``mm_random_2``,
       ``mm_outstanding``, ``mm_bursts``, ``mm_share``, ``mm_halt``,
       ``mm_error``, ``mm_reset``, ``mm_fill``)
     - all pass, longest read 2,466 cycles (``mm_random_1``), longest wait
       for an ID 547 cycles (``mm_random_2``)
     - ``make test``
   * - a copy of the tree in which a client of ``mfrb_mm_rob`` whose ready
       flag is clear only becomes ready again when another client was picked
       last
     - ``mm_random`` seed 1 fails at cycle 8,650 on ``a_read_returns`` (IDs
       18 and 29), and on no other assertion
     - ``dv/unit/mm/run.sh random 1`` in the copy

Gate-level checks
-----------------

Three make targets check a netlist of the small-configuration top outside CI.
``make gate-netlist`` reads ``rtl/small.f`` with the ASAP7 macro define and
synthesizes the top with Yosys to the typical-corner RVT cells of the ASAP7
platform in ``$FLOW_HOME``. The storage of every RAM wrapper is kept out of
the cells, as a hard macro would be. The register-file and SRAM macros of the
macro view are read as black boxes, and the flop array of every wrapper below
the macro threshold is replaced by an instance of ``mfrb_ram_store``.
Everything around the storage is synthesized to cells with the rest of the
design: the address, enable and read-data registers of every wrapper, and the
group registers, selects and enables of the pipelined wrapper. ``make
gate-sim`` and ``make gate-reset`` link the macro models of ``rtl/macro`` and
the storage model ``dv/gate/mfrb_ram_store.sv`` to the netlist, so they
simulate it in the way that a netlist with hard macros is simulated.

Storage arrays
~~~~~~~~~~~~~~

After the coarse passes, Yosys holds each array of the RTL as one memory cell.
The script keeps the read registers out of these cells (``memory -nomap
-nordff``), so each array has one write port and one combinational read port.
Every memory of ``mfrb_ram_1r1w`` and ``mfrb_ram_sp`` is then mapped to
``mfrb_ram_store``, with its depth, width and address width as parameters, and
the target fails if a wrapper memory of any other shape is left. The model
writes the bits whose enable is set at the rising clock edge and reads
combinationally. A read and a write of one address in one cycle therefore
give the old word to the wrapper's read register, as in the RTL. The model has
no initial value, so its words are X in Icarus Verilog until they are written,
and random in Verilator, like every flop of the harness.

Arrays outside the RAM wrappers are mapped to flops as before. In the small
top these are 53 memories: the rings of ``mfrb_fifo``, the output stages of the
RAM-backed FIFOs, the small queues of the on-chip FDMT engine and one constant
table in ``mfrb_cutout_adm``.

Netlist
~~~~~~~

The hierarchy is kept, and each module is mapped to cells on its own. A flat
top spent over 30 minutes in the fine passes without reaching cell mapping,
and mapping every module at once did not fit in a 3 GiB address space.

``read_slang`` writes one module for every instance, so the small top arrives
as 429 modules, many of them copies of the same RAM, FIFO, bank select or
counter. Before any pass runs, ``syn/gate_dedup.py`` compares the modules of
each source module in their RTLIL form, with the private names that Yosys
numbers across the whole design renumbered in order of appearance. Copies
that are then identical are replaced by the first one with ``chtype``,
bottom up, so that a parent whose children have merged can merge in turn.
The comparison covers every cell, connection and parameter, so only modules
that elaborated to the same logic are merged. The small top keeps 179
modules, and each of them is synthesized once.

The synthesis leaves out the ``check`` and ``share`` passes of Yosys's
``synth``, because ``make elab`` runs the checks on the RTL and sharing only
saves area. The mapped netlist is then checked by ``check`` against the pin
directions of the cells and of ``mfrb_ram_store``, and any warning fails the
target. Yosys runs on 2 threads (``GATE_THREADS``) with its address space
capped at 8 GiB (``GATE_MEM_LIMIT``). ``make gate-sim`` and ``make
gate-reset`` run under the same cap.

The target writes these files to ``build/gate``:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``mfrb_top_cells.v``
     - the cell netlist with its hierarchy, written once the pin check
       passes
   * - ``mfrb_top_cells_unchecked.v``
     - the same netlist, left under this name when the pin check fails
   * - ``asap7_cell_functions.v``
     - every cell of the libraries as a module built from its liberty
       function, so that Verilator can compile the cell netlist
   * - ``modules.txt``
     - the modules that are synthesized, after the copies are merged
   * - ``ram_arrays.txt``
     - the wrapper arrays kept as ``mfrb_ram_store``, one line for each
       synthesized module
   * - ``other_memories.txt``
     - the arrays outside the wrappers, which are mapped to flops
   * - ``cells.txt``
     - cells and area of each module and of the top
   * - ``check.txt``
     - the report of the pin check
   * - ``synth_time.txt``
     - run time and peak memory of Yosys

Simulation checks
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Target
     - What it runs
     - Passes when
   * - ``make gate-sim``
     - the top-level harness of ``dv/tb/tb.mk``, built from the cell netlist,
       the cell functions, the macro models of ``rtl/macro``, the storage
       model and no checkers, running ``GATE_TEST`` (``fe_normal`` unless
       given) with seed 1
     - the test passes, as in ``make test``
   * - ``make gate-reset``
     - ``dv/gate/tb_gate_reset.sv`` in Icarus Verilog on the cell netlist,
       the platform's RVT cell models, the macro models and the storage
       model, with every flop and every storage word starting from X
     - every output below is 0 or 1 in every cycle from the first reset on,
       and the stream, APB and memory traffic reached every port

``fe_normal`` is the default test because it runs in 16 s on the RTL (in a
CI run of ``make test``) and still compares everything that the harness
checks at the end of a test: counters, status and bank registers, every
output record of a covered kind and every byte of the three input rings in
memory. It drives 600 periods of traffic in every beam, so the FDMT engines
and the back end run as well. A search test such as ``search_normal`` takes
94 s on the RTL, six times as long, and has not been run on a netlist. You
can run it with ``make gate-sim GATE_TEST=search_normal``.

``tb_gate_reset`` runs these phases in turn:

#. ``rst_n`` and every input start as X. The inputs go idle at the first
   falling clock edge (2 ns), and ``rst_n`` falls at 3.3 ns, is held low for
   8 cycles and is released between clock edges.
#. APB accesses run back to back from the first cycle after the release: a
   write of ``CONTROL.ENABLE``, reads of ``STATUS``, ``IN_FIFO_LEVEL`` and
   the first counter, and a write of ``IRQ_ENABLE``, for 200 cycles.
#. Spectra of every beam follow one another on ``s_axis`` for 600 cycles,
   while the APB accesses go on and an in-order memory model answers the AXI4
   port (reads after 12 cycles) and ``m_axis_tready`` is low in a quarter of
   the cycles at random.
#. ``rst_n`` falls again between clock edges in the middle of a packet, with
   APB accesses and memory bursts open, and is held low for 8 cycles. The
   memory model drops every transaction in flight, and the stream starts
   again with a header in the first cycle after the release.
#. The same traffic runs for 600 more cycles.

In every cycle, once the clock has settled after the rising edge, the
testbench checks that ``s_axis_tready``, every AXI4 valid and ready output,
``m_axis_tvalid``, ``pready``, ``pslverr`` and ``irq`` are 0 or 1. While a
valid output is 1, the ID, address, length, size and burst of its channel,
``m_axi_wlast``, ``m_axi_wstrb`` and ``m_axis_tlast`` must be known too, and
so must ``prdata`` in the access phase of a read. The write data and output
stream data are not required to be known. The testbench counts the beats in
which they hold an unknown bit and prints the count.

The modules of the netlist are named after their instance (for example
``mfrb_fdmt$mfrb_top.u_fdmt``), and a merged module keeps the name of the
first of its copies. The probes that ``dv/tb/tb_fdmt_bind.sv`` binds into
``mfrb_fdmt``, ``mfrb_mm`` and ``mfrb_ctrl`` therefore find no target there,
and a netlist run does not check ``s_axis_tready`` against the
``SEARCH_RESET`` bit.
``make gate-sim`` runs without them, and only tests that do not need them can
run on the netlist. The probe on the ports of ``mfrb_top`` is bound as usual.

Unit netlists
~~~~~~~~~~~~~

Neither simulator can hold the whole netlist within the 8 GiB cap (see
*Results* below), so both checks also run on parts of it.
``dv/gate/gate_unit.py`` reads the cell netlist and cuts out the module of an
instance with every module below it. You name the instances with
``GATE_UNITS``, as paths below the top (``u_ingest``, ``u_fdmt.u_off``).
Without ``GATE_UNITS`` both targets check the whole top. ``GATE_SIM_DIR``
gives each set of units its own harness build, and ``GATE_JOBS`` (2 unless
given) sets its compile jobs.

``make gate-sim GATE_UNITS="..."`` builds the top-level harness from the RTL
with the named instances replaced by their netlists. Each netlist module is
renamed to its RTL module, and the RTL file of that module is left out of the
list, so the RTL above it instantiates the netlist. The test runs and is
judged as in ``make gate-sim``, and every output record, counter, register
and ring byte is compared with the model, now through the cells of the named
units.

``make gate-reset GATE_UNITS="..."`` checks each named instance on its own in
Icarus Verilog. ``gate_unit.py`` writes a testbench for it that includes
``dv/gate/tb_gate_unit_body.svh``. The testbench starts the unit from X, holds
reset for 8 cycles with every input at 0, leaves it idle for 100 cycles,
drives every input at random for 300 cycles, resets it again in the middle of
that and leaves it idle for 100 more cycles. The output bits of the table
below must be 0 or 1 in every cycle of both resets and of the idle phases, a
bit with a strobe only in the cycles in which its strobe is not 0. The random
inputs follow no protocol of the unit, so an unknown bit in that phase is
counted and printed, not failed.

.. list-table::
   :header-rows: 1

   * - Output bits
     - Strobe
   * - every bit of an output whose name ends in ``valid``, ``ready``,
       ``done`` or ``err``
     - none
   * - the ``valid`` field of a packed struct output, in every element of an
       array of structs
     - none
   * - every other one-bit output
     - none
   * - a one-bit output whose name ends in ``last``, as on an AXI channel
     - the output of the same name ending in ``valid``
   * - ``ini_inb_beat``, a read address of the on-chip engine that is one bit
       wide in the small configuration
     - ``ini_inb_re``
   * - the ``last`` and ``err`` fields of a packed struct output, in every
       element
     - the struct's own ``valid`` field, or else the bit of the same element
       in the output named like the port with ``valid`` for its last word
       (``mm_cli_rd_data`` and ``mm_cli_rd_valid``). A field with neither is
       not checked

The bit positions of struct fields are those of the packed struct
definitions. ``gate_unit.py`` elaborates ``rtl/small.f`` with slang, writes
its syntax tree with every type expanded, and takes the type of each port of
the instance and the offset of each field from it. The script stops if a
port that it reads there is wider or narrower in the RTL than in the netlist.
Every other bit of a wider output (counts, addresses, data and the other
struct fields) is not checked.

Results
~~~~~~~

Every run below was made on the shared 8-core machine with a load average of
8 to 28, so the wall times are longer than those of a free machine. The
netlist and the reset checks are of the present RTL except the pending-gap
RAM of the trial unit's gap tracking, which moved to the pipelined wrapper
after them. The cell counts and the harness runs of every unit other than
``u_ctrl``, ``u_ingest``, ``u_rfi``, ``u_norm``, ``u_rst_sync``, ``u_inj``,
``u_decim``, ``u_ring_writer`` and ``u_out`` come from the earlier netlist,
made before the ring writer's lead rule, the injector's input register and
the off-chip engine's halt rule.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
     - Make target
   * - netlist of the small top, wrapper arrays as black boxes
     - passes in 36 min 23 s at 2.36 GB peak resident. 14 wrapper arrays
       are kept as black boxes and 53 other arrays are mapped to flops. On
       the earlier netlist (20 min 54 s, 2.34 GB) 250 module copies were
       merged, the 14 arrays were instantiated 56 times as
       ``mfrb_ram_store``, and the netlist held 1,862,847 standard cells,
       344,823 of them flops (25,279 with an asynchronous reset), 486 RAM
       macros and the 56 arrays, with 276,594 um2 of cell area outside them
     - ``make gate-netlist``
   * - ``fe_normal`` on the whole netlist
     - not done on this netlist. On an earlier netlist the first build
       stopped on a line of more than 40,000 tokens, which the script now
       wraps. The second ran out of the 8 GiB address space after
       93 s, at 8.35 GB resident, while Verilator was still reading the
       netlist
     - ``make gate-sim``
   * - reset check of the whole netlist
     - not done on this netlist. On an earlier netlist Icarus Verilog
       ran out of the 8 GiB address space after 55 s of elaboration, at
       8.38 GB resident. ``tb_gate_reset`` itself has run only against a
       behavioural model of the top's ports, written for the purpose and not
       kept, where it passes, and fails once ``irq`` is made unknown
     - ``make gate-reset``
   * - ``fe_normal`` on the RTL top with the netlists of ``u_ctrl``,
       ``u_ingest``, ``u_rfi`` and ``u_norm``
     - passes: 2,400 packets, 12,000 beats and 18,000 write beats, no
       error. Build and run took 18 min 35 s at 2.46 GB peak resident. The
       testbench follows ``CONTROL.SEARCH_RESET`` from the control unit's
       APB ports and clear output, because a probe of its internal flag
       reads an undriven net on the netlist
     - ``make gate-sim GATE_UNITS="u_ctrl u_ingest u_rfi u_norm"``
   * - ``fe_normal`` with the netlists of ``u_rst_sync``, ``u_inj``,
       ``u_decim``, ``u_ring_writer`` and ``u_out``
     - passes, with the same figures. Build and run took 13 min 45 s at
       4.74 GB peak resident
     - ``make gate-sim GATE_UNITS="u_rst_sync u_inj u_decim u_ring_writer
       u_out"``
   * - ``fe_normal`` with the netlist of ``u_mm`` (145,356 cells)
     - passes, with the same figures. Build and run took 9 min 40 s at
       3.27 GB peak resident
     - ``make gate-sim GATE_UNITS="u_mm"``
   * - ``fe_normal`` with the netlists of ``u_cluster``, ``u_cq`` and
       ``u_cutout`` (126,361 cells)
     - passes, with the same figures. Build and run took 16 min 44 s at
       3.70 GB peak resident
     - ``make gate-sim GATE_UNITS="u_cluster u_cq u_cutout"``
   * - ``fe_normal`` with the netlists of ``u_trial.u_ctx``,
       ``u_trial.u_fetch``, ``u_trial.u_peak``, ``u_trial.u_snr``,
       ``u_trial.u_stats`` and ``u_trial.u_wr`` (125,276 cells)
     - passes, with the same figures. Build and run took 17 min 40 s at
       3.40 GB peak resident
     - ``make gate-sim GATE_UNITS="u_trial.u_ctx u_trial.u_fetch
       u_trial.u_peak u_trial.u_snr u_trial.u_stats u_trial.u_wr"``
   * - ``fe_normal`` with the netlist of ``u_trial.u_box`` (228,192 cells)
     - passes, with the same figures. Build and run took 16 min 28 s at
       5.14 GB peak resident
     - ``make gate-sim GATE_UNITS="u_trial.u_box"``
   * - ``fe_normal`` with the netlists of ``u_fdmt.u_sched``,
       ``u_fdmt.u_reader``, ``u_fdmt.u_on.u_iter``, ``u_fdmt.u_on.u_init``
       and ``u_fdmt.u_on.u_out`` (131,151 cells)
     - passes, with the same figures. Build and run took 11 min 24 s at
       3.66 GB peak resident
     - ``make gate-sim GATE_UNITS="u_fdmt.u_sched u_fdmt.u_reader
       u_fdmt.u_on.u_iter u_fdmt.u_on.u_init u_fdmt.u_on.u_out"``
   * - ``fe_normal`` with the netlists of ``u_fdmt.u_on.u_lanes`` and
       ``u_fdmt.u_on.u_buf`` (113,026 cells)
     - passes, with the same figures. Build and run took 9 min 9 s at
       2.52 GB peak resident
     - ``make gate-sim GATE_UNITS="u_fdmt.u_on.u_lanes u_fdmt.u_on.u_buf"``
   * - ``fe_normal`` with the netlists of every unit but ``u_fdmt`` and
       ``u_trial``
     - not done on this netlist. On an earlier netlist Verilator held
       4.10 GB and had used 11 minutes of processor time in 24 minutes
       without writing its model when the build was stopped to free the
       machine
     - ``make gate-sim GATE_UNITS="u_rst_sync u_ctrl u_ingest u_rfi u_norm
       u_inj u_decim u_ring_writer u_cluster u_cq u_cutout u_mm u_out"``
   * - ``fe_normal`` with the netlist of ``u_trial`` (371,604 cells)
     - not done on this netlist. On an earlier netlist Verilator ran out of
       the 8 GiB address space after 8 min 22 s, at 8.38 GB resident
     - ``make gate-sim GATE_UNITS="u_trial"``
   * - reset check of each unit of the top and of the parts of ``u_fdmt``
       (table below), on the netlist of the first row
     - passes for every instance run. ``u_fdmt`` itself is not run, because
       it does not fit
     - ``make gate-reset GATE_UNITS="u_rst_sync u_out u_cq u_ctrl u_decim
       u_ingest u_norm u_cutout u_rfi u_inj u_ring_writer u_cluster u_mm
       u_trial u_fdmt.u_sched u_fdmt.u_reader u_fdmt.u_on.u_iter
       u_fdmt.u_on.u_init u_fdmt.u_on.u_lanes u_fdmt.u_on.u_buf
       u_fdmt.u_on.u_out u_fdmt.u_on.u_inbuf u_fdmt.u_on.u_hist
       u_fdmt.u_off"``

The harness runs cover the units in groups, one group at a time in the RTL
top, never all the netlists at once. ``u_trial`` is covered by its parts
except for its own logic and its two FIFOs (18,136 cells), whose modules are
shared with other units and so cannot replace their RTL alone. Of
``u_fdmt``, the scheduler, the reader and the initializer, iteration control,
adder lanes, block buffer and output stage of the on-chip engine have run
(244,177 of its 963,036 cells). Its history and input buffers and the whole
off-chip engine have not run in the harness. ``fe_normal`` checks the front
end, the ring writer and the memory manager through every ring byte and
counter. The back-end units run on its noise, and their outputs are compared
only as far as the test's records, counters and status bits reach. No search
test with pulses has run on a netlist.

The 56 arrays hold 73,004 bits, so the wrapper arrays below the macro
threshold would have been about 17 % of the flops, not most of them. The
other flops belong to the logic around the macros and to the engines.
``u_fdmt`` alone has 963,036 cells, most of them in the history and input
buffers of the on-chip engine and in the adder lanes of both engines. An
earlier netlist without black-boxed arrays (1.80 million cells, 307,400
flops) was synthesized from an older tree, so its counts are not comparable.

In the reset check of the units, Icarus Verilog needs about 11 KB for each
cell to elaborate a unit (3.96 GB for ``u_trial``). An attempt on ``u_fdmt``
whole, on an earlier netlist, had reached 6.48 GB after 5 minutes of
elaboration and was stopped, because at that rate it needs about 10.6 GB, so
its parts are checked instead. ``u_fdmt`` and ``u_fdmt.u_on`` hold almost no
cells of their own (2 and 3), so the parts cover it. No checked bit was
unknown with random inputs in the runs of the table. The whole list took
13 min 24 s, one instance a call, and the largest unit (``u_fdmt.u_off``)
1 min 29 s to build and 56 s to run.

.. list-table::
   :header-rows: 1

   * - Instance
     - Cells
     - Bits checked
     - Build memory
     - Build and run time
     - Result
   * - ``u_rst_sync``
     - 5
     - 1
     - 22 MB
     - under 1 s each
     - passes
   * - ``u_ctrl``
     - 16,224
     - 13
     - 256 MB
     - 1 s and 8 s
     - passes. The bits include the ``valid`` fields of ``ctrl_all_commit``
       and of the four elements of ``ctrl_all_bank_info``
   * - ``u_ingest``
     - 21,154
     - 10
     - 277 MB
     - 2 s and 3 s
     - passes
   * - ``u_rfi``
     - 28,715
     - 4
     - 339 MB
     - 2 s and 3 s
     - passes
   * - ``u_norm``
     - 22,446
     - 4
     - 272 MB
     - 2 s and 3 s
     - passes
   * - ``u_inj``
     - 41,493
     - 4
     - 517 MB
     - 4 s and 6 s
     - passes
   * - ``u_decim``
     - 17,980
     - 8
     - 205 MB
     - 1 s and 2 s
     - passes. The bits include the three bits of ``dec_rw_valid`` and the
       ``last`` field of each element of ``dec_rw_beat``
   * - ``u_ring_writer``
     - 106,169
     - 8
     - 1.24 GB
     - 9 s and 39 s
     - passes. The bits include the three bits of ``rw_dec_ready``
   * - ``u_fdmt``
     - 963,036
     - not run
     - not run
     - not run
     - not run, checked part by part
   * - ``u_fdmt.u_sched``
     - 17,175
     - 17
     - 263 MB
     - 2 s and 7 s
     - passes
   * - ``u_fdmt.u_reader``
     - 22,815
     - 6
     - 314 MB
     - 2 s and 6 s
     - passes
   * - ``u_fdmt.u_on.u_init``
     - 63,300
     - 3
     - 763 MB
     - 40 s and 15 s
     - passes. ``ini_inb_beat`` is checked only while ``ini_inb_re`` is 1
   * - ``u_fdmt.u_on.u_iter``
     - 5,212
     - 11
     - 80 MB
     - under 1 s each
     - passes
   * - ``u_fdmt.u_on.u_lanes``
     - 67,137
     - 1
     - 729 MB
     - 11 s and 7 s
     - passes
   * - ``u_fdmt.u_on.u_hist``
     - 229,030
     - 4
     - 2.34 GB
     - 42 s and 34 s
     - passes
   * - ``u_fdmt.u_on.u_inbuf``
     - 173,230
     - 4
     - 1.56 GB
     - 17 s and 42 s
     - passes
   * - ``u_fdmt.u_on.u_buf``
     - 45,889
     - 0
     - 447 MB
     - 5 s and 30 s
     - passes, with no output to check (its outputs are read data)
   * - ``u_fdmt.u_on.u_out``
     - 22,649
     - 3
     - 267 MB
     - 2 s and 3 s
     - passes
   * - ``u_fdmt.u_off``
     - 316,594
     - 7
     - 3.39 GB
     - 1 min 29 s and 56 s
     - passes
   * - ``u_trial``
     - 371,604
     - 6
     - 3.96 GB
     - 40 s and 46 s
     - passes
   * - ``u_cluster``
     - 83,489
     - 7
     - 1.03 GB
     - 24 s and 10 s
     - passes
   * - ``u_cq``
     - 15,724
     - 13
     - 229 MB
     - 1 s and 6 s
     - passes
   * - ``u_cutout``
     - 27,148
     - 14
     - 334 MB
     - 3 s and 4 s
     - passes
   * - ``u_mm``
     - 145,356
     - 43
     - 1.50 GB
     - 20 s and 36 s
     - passes. The 43 bits are the five bits of each of ``mm_cli_rd_ready``,
       ``mm_cli_rd_valid``, ``mm_cli_wr_ready``, ``mm_cli_wr_done`` and
       ``mm_cli_wr_done_err``, the ``err`` and ``last`` fields of the five
       elements of ``mm_cli_rd_data``, and eight one-bit outputs.
       ``m_axi_wlast`` is checked only while ``m_axi_wvalid`` is 1
   * - ``u_out``
     - 1,161
     - 7
     - 36 MB
     - under 1 s each
     - passes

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
working folder. It then runs the group's shortest test once with no mutant
selected, with a limit of one hour because it includes the build. When that
run passes, every row runs in a folder of links to the shared copy, with its
number in ``mfrb_mutant.sel``, so the testbench is built only once for the
group. Each worker thread keeps one such folder for the group and reuses it
row after row, because the unit scripts give Verilator absolute paths and a
call from another folder verilates the testbench again. The log of a row goes
to ``build/mutants/<id>/mutant.log``. When that build or run breaks (exit status 2, a signal or the time
limit), the group falls back to one copy and one build a row. When the test
fails with no mutant selected, the rows of the group are not run. Proof rows
always get their own copy, because the proof reads the RTL itself.
Every build goes through ccache where it is installed, and the copies share
the cache of the unmutated build.

The groups with the most test time build first. The rows of a group are
queued as soon as its build has passed, so that rows run while other groups
still build, and within a group the rows with the longest tests start first.
The test times come from ``dv/tests/durations.list``, which also orders
``make test``.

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
   * - fails unmutated
     - the group's test failed with no mutant selected, so the row did not run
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

The table holds 36 rows. M005, M025 and M037 left it because they do not
build, and M006 and M021 because their lines are gone (M006 with the rewrite of
the oldest-position scan of ``mfrb_ctrl``). The rows that a first run left
alive are settled as follows.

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
   * - M013
     - ``overrun_q`` of ``mfrb_ring_track`` held at 0
     - killed by ``formal_ring_overrun``
   * - M022
     - reset value of ``s2_first_q`` in ``mfrb_fdmt_sched`` set to 1
     - waived as equivalent
   * - M030
     - pass-0 epoch that ``mfrb_cutout`` passes to admission tied to 0
     - killed by ``be_cutout_upper``
   * - M034
     - default of ``ram_we`` in ``mfrb_cluster_seq`` set to 1, so that the
       working table is written to the RAM in almost every cycle
     - killed by ``cluster_corner_table_swap``
   * - M041
     - automatic mask enable of every committed set held at 0 in ``mfrb_ctrl``
     - killed by ``fe_reconfig``

Run with shared builds, every row of the memory manager (M001 to M004), the
front end (M007 to M016) and the FDMT engines (M017 to M020) was killed, and
the eqy proof of M022 passed. M007, M012 and M014 stall the front end. The
top-level harness fails a test when no port has moved a transfer for 200,000
cycles, and it kills them in 19 s, 20 s and 22 s, where they ran 350 to 411 s
into the 4,000,000-cycle watchdog before.

The rows of the trial, clustering, candidate-queue and cut-out units (M023,
M024, M026 to M036 and M038) ran with one shared build of the back-end
testbench: every row but M034 was killed by its back-end test, in 492 s with
two rows at a time, the build included. M034 is killed in 8 s by
``cluster_corner_table_swap``. Its mutant changes no record, because the RAM
word of the beam in the flops is never read before the swap writes it again,
but it writes 3,952 bits in almost every cycle where the design writes them
once a swap.

M030 survived ``be_cutout``, ``be_cutout_epoch``, ``be_cutout_restarts`` and
``uc_cutout_old_epoch``. With the epoch at 0, the copy engine reads the samples
of a span below the epoch instead of writing them as zeros, but only a stale
cut-out can straddle its epoch, and a stale one reads nothing either way. The
mutant shows once a span lies past sample 2^47, because sample 0 then counts
as later than the span under the modulo-2^48 compare. ``be_cutout_upper``
places its spans there, and the mutant leaves every complete slot zero with no
history read.

M041 replaces M006 as the row of the control unit. It survives
``fe_commit_live``, ``fe_masked_beam`` and ``fe_rfi_storm``, and is killed by
``fe_reconfig``, where the automatic mask changes ring samples after a commit.

M039 and M040 are the rows of the pulse injector, drawn after it joined the
top level. Both were killed by ``uc_reconfig`` on the first run, through
assertions of ``mfrb_inj_chk`` within 160 cycles. The rows name
``uc_reconfig_no_zdm``, which passed when ``uc_reconfig`` still failed with
zero-DM on.

M022 cannot be seen from outside. ``s2_first_q`` is read only into
``s3_first_q``, which loads it only when ``s2_valid_q`` is set, and
``s2_valid_q`` is set only in the cycle after ``s1_valid_q`` has loaded
``s2_first_q``. Its eqy script keeps these three flops inside one partition,
so that the sequential proof sees that rule.

Left to itself, eqy splits the scheduler into 3,125 partitions, one a bit,
and proves each with a Yosys run of its own, which made this proof the
longest item of the mutant stage. The script therefore keeps the bits of each
ring, durable block table and bank record in one partition, which leaves 652.
A partition with fewer cut points gives a proof that is no weaker. Run alone
with ``eqy -j 1`` at a load of about 8 to 10 on 8 cores, the proof took 400
CPU seconds (426 s) with one partition a bit and 118 CPU seconds (130 s) with
the grouped partitions, and both passed. Through ``mfrb_mutants.py run --ids
M022`` it took 110 CPU seconds (63 s), where the last CI run spent 720 s on
it. As a check of the grouped script, the same script was run on a copy in
which the loaded value of ``s2_first_q`` was also inverted, and it failed in
partition ``s3_first_q``, with ``sat`` undecided and ``sby`` finding the two
sides different.

Continuous integration
----------------------

CI runs ``bash .ci/run`` from the repository root. The script installs what is
missing (make, coreutils, g++, Python 3 with NumPy and pytest, util-linux and
ccache), requires Verilator, slang, Yosys, SymbiYosys, eqy and Verible on the
machine, and then runs the stages below side by side. Every Verilator build of
the run shares one ccache in ``build/ccache``. The tests run on coverage
builds, so the coverage stage only merges and judges the data that they leave.

The script sizes the stages from ``nproc``. The tests take all but two cores
(at least 2), because the coverage builds make them most of the work. Lint
and the proofs take 2 jobs each on 8 cores or more and 1 below, and the
mutants take 2 on 4 cores or more and 1 below. On 8 cores or more lint, the
share check, the small elaboration and the proofs start together. Below 8
cores they run one after another on one job, so that a 2-core machine carries
the tests, one side stage and one mutant row at a time rather than six builds
at once. The test runner gives each build as many compile jobs as the cores
left over by the groups it runs (``MFRB_BUILD_JOBS``, one whenever the groups
fill the cores), and the mutant builds compile on one job below 8 cores.

.. list-table::
   :header-rows: 1

   * - Stage
     - Command
     - Starts
     - Jobs on 8 cores
     - Jobs on 2 cores
   * - test
     - ``make test COVERAGE=1``
     - at once
     - 6
     - 2
   * - coverage
     - ``make coverage-report``
     - when the tests end
     - 1
     - 1
   * - lint
     - ``make lint``
     - at once
     - 2
     - 1
   * - formal
     - ``make formal``
     - at once on 8 cores, after the small elaboration below
     - 2
     - 1
   * - share-check
     - ``make share-check``
     - at once on 8 cores, after lint below
     - 1
     - 1
   * - elab-small
     - ``make elab-small``
     - at once on 8 cores, after the share check below
     - 1
     - 1
   * - elab-full
     - ``make elab-full``
     - when the proofs and the small elaboration have ended and
       ``fdmt_full_rows`` has finished, below 4 cores also the mutants
     - 1
     - 1
   * - mutants
     - ``make mutants``
     - when lint ends
     - 2
     - 1

Each stage writes its log to ``build/ci/<stage>.log``, and the progress of the
tests is printed as it comes. Every stage prints a line when it begins (after
any stage it waits for) and when it ends, with its wall time, the CPU seconds
of its processes and its exit status. Later the script prints its verdict
lines. At the end it prints these times once more for all stages, then the ccache hit count
and one closing line that adds up the passed and failed counts of the tests,
the proofs and the mutant rows. It fails when any stage fails. The CPU
seconds of a run are the work from which you work out its time on another
core count.

The full elaboration needs about 11.4 GB of memory on one core, and it was
once stopped by the out-of-memory killer beside other builds. It therefore
waits until the proofs have freed their cores, the small elaboration (about
3.6 GB) has ended and the other large build of the run, the full4 FDMT
testbench of ``fdmt_full_rows``, has finished. Below 4 cores it also waits
for the mutants, so that only the two test groups run beside it. The mutants
build the small configuration and start when lint ends.

``make test`` orders the groups by ``dv/tests/durations.list``, which gives
each group's run time and the build time of each runner script. The groups of
one script share its build, so the script's shortest group starts first and
builds alone, ranked by the chain that waits on it (the build, its own run and
the longest group of the script). Every other group ranks by its run time. A
group that is not in the list counts as 120 s. The runner writes the times it
measured to ``build/tests/durations-<selection>.txt``, from which you update
the list.

Elaboration checks
~~~~~~~~~~~~~~~~~~

``make elab-small`` and ``make elab-full`` run ``syn/yosys_elab.tcl`` on one
build each. The script reads the build with ``read_slang``, runs ``proc`` and
then the checks below. A problem that is not in the script's list of
intended exceptions (empty at present) fails the target.

.. list-table::
   :header-rows: 1

   * - Check
     - Design it runs on
     - Finds
   * - latch
     - the hierarchy after ``proc``
     - every ``$dlatch``, ``$adlatch``, ``$dlatchsr`` and ``$sr`` cell
   * - ``check -noinit``
     - the flattened design after ``bmuxmap``, with each asynchronous read
       port replaced as described below
     - combinational loops, conflicting drivers, used nets without a driver
       and unprocessed ``init`` attributes
   * - x-driven
     - the flattened design after ``bmuxmap``, read again, before any
       ``setundef``
     - every variable, or bit of one, that only an x constant drives
   * - undriven
     - the same design after the x-driven check, with ``setundef`` and
       ``opt_clean``
     - every net kept in the design that has no driver at all

The ``check`` pass models an asynchronous memory read port with an edge from
every address bit to every data bit, and it spends time in proportion to the
address width times the square of the data width. On the small build, with
1,310 such ports of up to 2,560 bits and a 32-bit index, that was two thirds
of the elaboration. The script therefore maps each asynchronous
``$memrd_v2`` cell with ``syn/yosys_elab_memrd.v`` before ``check``: one
OR-reduction of the address feeds inverters in 32-bit slices that drive the
data bits. Every address bit still reaches every data bit and nothing else,
so a loop through a read port is found exactly when it was before, and every
data bit keeps one driver and every address bit stays a load. Clocked read
ports are left as they are. Two things differ in the report. The number of
loop warnings for one loop can differ, because ``check`` lists the loops
that its search meets. A loop through a read port names the ``$not`` cell of
a slice (``g_data``), whose source attribute still gives the source line of
the memory read.

A memory without read ports loses its write ports in ``opt_clean``, which
would drop loads from the undriven check. The script therefore reads the
build again after ``check`` and runs the undriven check on the design as it
was before the mapping, so that check covers exactly what it covered
before.

``read_slang`` drives every bit of a variable that nothing assigns from an x
constant through a ``$buf`` cell, and ``setundef -undriven`` counts that cell
as a driver. The x-driven check therefore gives the x input of every ``$buf``
its own ``$anyconst`` cell before ``opt_clean`` folds the buffers, and
reports every wire that these cells drive, with a bit range where only part
of the wire is affected. An output port that nothing drives is
reported by this check as well. Don't-care constants inside other cells,
such as the default branch of a ``case``, are not reported and are tied to 0
before the undriven check. A variable that nothing drives and nothing reads
is removed by ``opt_clean`` before the list is written, so it is left to
lint.

With the x-driven check in place, ``make elab-small`` passed in 2 min 0 s at
3.64 GB peak resident and ``make elab-full`` in 4 min 19 s at 11.4 GB, and
neither reported a net. A module written to test the script, with a variable
that feeds a flop and has no driver, an internal 4-bit vector of which two
bits are assigned and an output port without a driver, fails with each of
them named. Before the check was added, only the output port was reported.

Run time
~~~~~~~~

A run of ``.ci/run`` on a fresh clone with coverage in took 2,428 s on 8
cores and passed (132 groups, proofs and mutant rows). A placement and two
32-beam harness builds ran beside it, with a load average of 14 to 37, so the
stage times are longer than on an idle machine: tests 1,792 s with 6 groups at
once and coverage judged 5 s after them, lint 715 s, proofs 190 s,
``make elab-small`` 1,790 s, ``make elab-full`` ending at 2,050 s, and the 36
mutant rows ending at 2,428 s. The elaborations took several times their
earlier figures, most of it in the reading and the loop check, and were not
timed on an idle machine. The 2-core figure below is an estimate from the stage work, not a
run.

The small elaboration was then timed pass by pass, running the Yosys command
of ``make elab-small`` with ``-d`` added, on a shared machine with a load
average of about 17 on 8 cores, so only the CPU seconds are comparable. Before the read ports were mapped,
``make elab-small`` took 204 CPU seconds and 3.4 GB, of which ``check`` took
134 s and the two ``opt_clean`` runs of the undriven check 44 s. With the
mapping it took 144 CPU seconds and 3.4 GB (``check`` 51 s, the mapping 3 s,
the second read 13 s), with the same result (no problem found). The full
build has not been elaborated with the mapping, so its figure below is
scaled from the small build by the same ratio, an estimate.

The last run before coverage took 1,911 s on 8 cores: lint 287 s, proofs
517 s, both elaborations 735 s, tests 1,242 s with 4 groups at once, and the
mutants 1,174 s with 2 rows at once. Each stage is converted into core-seconds
(wall time times its jobs, or the sum of its groups where the durations list
gives them). On a shared machine the following were measured for the new
layout: ``make elab-small`` took 339 s of CPU time and 2.7 GB, the normal
top-level harness 286 s of CPU time to build and the coverage harness 427 s,
and the coverage harness ran its tests 1.59 times as long as the normal one
(``fe_common_gap`` 44.1 s against 27.7 s, ``fdmt_top_resync`` 17.8 s against
11.2 s, both pairs run side by side). The 14 long groups of
``dv/cov/skip.txt`` stay on the normal harness. The 13 of them that CI has
timed take about 1,630 s, and ``uc_interferer`` has no CI time yet.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work (core-seconds)
     - Expected on 8 cores
   * - test
     - about 7,260 (3,340 s of counted groups times 1.6, 1,630 s of groups on
       the normal harness, 290 s for its build)
     - 0 to about 26 minutes
   * - coverage
     - under 60
     - about 1 minute after the tests
   * - lint
     - at most 574
     - 0 to about 6 minutes
   * - formal
     - about 480
     - 0 to about 9 minutes
   * - elab-small
     - about 240 (339 before the mapping, times 144 / 204)
     - 0 to about 4 minutes
   * - elab-full
     - about 520 (735 before the mapping, times 144 / 204)
     - about 9 to 18 minutes
   * - mutants
     - about 2,350, plus about 300 for builds that no longer find the test
       objects in ccache
     - about 6 to 28 minutes
   * - total
     - about 11,720
     - about 28 minutes

On 8 cores the work alone needs 25 minutes, and the mutants, which start when
lint ends, set the end at about 28 minutes. On 2 cores the tests run 2 groups
at once, the side chain (lint, small elaboration, proofs, about 1,300
core-seconds) and then the full elaboration run on one job beside them, and
the mutants take 2 jobs once lint has ended. No chain is longer than the
total work over two cores, so the run takes about 11,720 / 2 = 5,860 s or
about 98 minutes, inside the 120-minute limit. The estimate assumes that the
2-core machine runs a job as fast as one core of the 8-core machine.

A run of ``.ci/run`` on a fresh clone held to two cores of the shared
machine (``taskset -c 6,7``, so ``nproc`` gave 2), while placements and
other builds ran on the other six, passed in 5,214 s (87 minutes). The
stages took:

.. list-table::
   :header-rows: 1

   * - Stage
     - Began (s)
     - Wall (s)
     - CPU (s)
   * - tests, 2 groups at once
     - 0
     - 5,211
     - 6,937
   * - lint
     - 0
     - 223
     - 154
   * - small elaboration
     - 225
     - 347
     - 135
   * - proofs
     - 576
     - 371
     - 148
   * - mutants, 2 jobs
     - 225
     - 2,898
     - 2,645
   * - full elaboration
     - 3,075
     - 656
     - 345
   * - coverage report
     - 5,211
     - 3
     - 3

The tests set the end. The CPU time of all stages is about 10,400 s, below
the 11,720 s of the estimate above. The run does not show which stage took
less.

CPU time
~~~~~~~~

A run of ``.ci/run`` on 8 cores before the change below used 11,959 CPU
seconds: 9,384 in the tests, 1,888 in the mutants and 687 in the other
stages. A 2-core machine cannot finish it faster than half of that, about 100
minutes, so the CPU seconds of the run matter more than its wall time there.

``fdmt_full_rows`` was built with four Verilator threads in that run and took
1,484 s of wall time, the longest group by far. Its threads meet at every
evaluation and wait for each other by spinning, so a thread that loses its
core holds up the other three while they burn theirs. The test runner therefore
sets ``FDMT_THREADS=1`` for every group it starts, unless you set it
yourself. The figures below were measured on the shared machine, with a
load average of 9 to 12 on 8 cores, and both builds printed the same result
line.

.. list-table::
   :header-rows: 1

   * - ``fdmt_full_rows``
     - Four threads
     - One thread
   * - first 250,000 cycles
     - 89.5 CPU s in 29 s
     - 11.2 CPU s in 11 s
   * - whole run, 1,051,729 cycles
     - 378 CPU s in 132 s
     - 45 CPU s in 45 s
   * - build and run, as the group
     - not measured
     - 318 CPU s in 205 s

Coverage builds with the evaluation at ``-O2``, the constructors at ``-O0``
and the split functions in place were measured against the present ``-O1``
builds, group by group in CPU seconds. They gave no gain on the top-level
harness, which runs most of the counted work, so the coverage builds stay at
``-O1``.

.. list-table::
   :header-rows: 1

   * - Build or group
     - ``-O1``
     - ``-O2``
   * - top-level coverage harness, build with 2 jobs
     - 263
     - 254
   * - ``fdmt_top_gaps``
     - 43.9
     - 44.6
   * - ``search_normal``
     - 159.9
     - 156.6
   * - ``fe_gaps``
     - 169.7
     - 169.3
   * - ``be_noise``
     - 43.9
     - 37.9
   * - ``be_straddle``
     - 16.8
     - 16.0
   * - ``fdmt_passes``
     - 20.2
     - 22.4
   * - ``fdmt_stream``
     - 40.9
     - 40.6

Every build of the run goes through ccache, which starts empty in a fresh
clone. Built with two jobs through an empty cache, the top-level coverage
harness took 253 CPU seconds against 263 without ccache, so a cache that
finds nothing costs no measurable time. The hits that the mutant builds find
within a run have not been measured.

A profile of ``search_normal`` on the top-level coverage harness puts 12 % of
its time in the run-time assertion control of Verilator
(``assertCtlGet`` and ``assertOnMask``), which every concurrent assertion
calls, and spreads the rest over the generated evaluation code. No build
option removes that share without turning assertions off. The query walks a
bit mask in a loop with a branch a bit, and at ``-O3`` the compiler unrolls
it. In profiles of ``fe_normal`` on the coverage harness, the query took
4.1 CPU seconds with the run-time library at ``-O1`` and 2.1 s with it at
``-O3``, so the coverage builds compile that library at ``-O3``.

The whole run on 8 cores after the change, with 144 groups against 132, used
11,204 CPU seconds (8,818 in the tests and 1,713 in the mutants), so a run on
2 cores needs at least about 93 minutes. It has not been run on 2 cores.

Later changes compile the constructors of every Verilator build at ``-O0``,
run the checkpoint group on the normal top-level harness built with
``--savable``, end an FDMT testbench run at its first watchdog, move 20 more
top-level groups to the normal harness, and run the mutant rows of one shared
unit testbench in one folder per worker. The README lists each with the
CPU seconds measured before and after, under CI run time.

Earlier runs
~~~~~~~~~~~~

A CI run with the stages one after the other took 2,833 s on 8 cores (lint
219 s, tests 1,241 s with elaboration beside them, mutants 1,373 s). With the
stages overlapped, a run of ``.ci/run`` on a fresh clone took 1,330 s on 8
cores: lint 209 s, proofs 398 s, elaboration 579 s, tests 908 s, and the 36
mutant rows 748 s after the elaboration. A later run, with five more test
groups, took 1,911 s: lint 287 s, proofs 517 s, elaboration 735 s, tests
1,242 s and the mutants 1,174 s after the elaboration. The changes below were
timed one by one on a shared machine.

.. list-table::
   :header-rows: 1

   * - Change
     - Before
     - After
   * - ``fdmt_ring`` proof with 3-bit block indices
     - 580 s
     - 101 s
   * - back-end mutant rows (14), two at a time
     - 923 s, one build a row
     - 492 s, one shared build
   * - M034
     - survived ``be_flood``
     - killed by ``cluster_corner_table_swap`` in 8 s
   * - M007, M012, M014, stalled front end
     - 350 s, 365 s and 411 s to the 4,000,000-cycle watchdog
     - 19 s, 20 s and 22 s to the stall watchdog (200,000 cycles without a
       transfer)
   * - lint (219 s)
     - before the tests
     - beside the tests
   * - proofs (``ring_ptr`` 370 s, the longest)
     - among the tests
     - ``make formal``, beside the tests
   * - mutants (1,373 s)
     - after the tests
     - beside the tests, from the end of lint

The ``ring_ptr`` proof was bounded to 12 cycles with ``abc bmc3`` in these
runs. With ``abc pdr`` on the harness without invariants it did not finish in
20 minutes, and plain k-induction failed at every depth, because the harness can
stall in any state. It is now the unbounded proof by k-induction of depth 3
described under *Formal proofs*.

Coverage
--------

Coverage is collected from the test runs themselves. ``make test COVERAGE=1``
builds every testbench with Verilator line and user coverage into
``build/cov``, and each test group writes its counts to ``build/cov/data``.
``make coverage-report`` then merges the data with ``verilator_coverage`` and
judges it, and ``make coverage`` runs both steps. CI runs the tests this way,
so coverage costs no build of its own.

The target is per file. Every RTL file of the small configuration must reach
90 % of its lines and 90 % of its branches, which is stricter than the same
figures over all files. Every cover property of ``rtl/chk/mfrb_cover.sv``,
which holds the events of the test plan, must be hit. The report fails when a
file is below either figure, when a test plan cover point is not hit, or when a
counted group has left no data file. It exits with 2 when
``verilator_coverage`` is missing, when ``make test COVERAGE=1`` has not run or
when an exclusion row is stale. The cover points of the unit checkers are
listed for information and are not judged.

You can run a subset, for example::

   make coverage TESTS=fe_bank_fallback,counter_saturation

The report then judges only the data of those groups, so most files miss.

Builds
~~~~~~

With ``COVERAGE=1`` the test runner puts ``dv/cov/bin`` first on the path and
points every ``*_VERIF_DIR`` variable of the runner scripts to a folder under
``build/cov``, so that the normal builds are not touched. Its ``verilator``
passes lint runs through unchanged and adds the following to every build:

- ``--coverage-line`` and ``--coverage-user``;
- ``dv/cov/coverage.vlt`` ahead of every source, which turns the line counters
  off in the bound checkers and the testbench sources, because they are never
  judged and cost run time;
- ``--output-split 8000 --output-split-cfuncs 800`` and ``-O1`` for the
  generated code;
- ``mfrb_cov_dump``, bound into the top of the testbench, whose final block
  writes the counts to the file named by ``MFRB_COV_FILE``;
- ``mfrb_cover``, bound into ``mfrb_top``, if ``rtl/chk.f`` does not list it.

A harness is rebuilt when one of its sources changes, not when the wrapper
or ``dv/cov/coverage.vlt`` does, so you remove ``build/cov`` after changing
either. The runner names one file per process (``<group>.<pid>.dat``), because some
groups run a testbench more than once. A harness must call ``final()`` on the
model at the end of a test, or the test leaves no data.

The split and ``-O1`` matter. Without them the coverage counters turn each
unit into one large function, and the back-end testbench took about 27
minutes to compile at ``-O2``. With them it built and ran ``be_flood`` in
3 minutes 19 seconds with two compile jobs.

Groups without coverage
~~~~~~~~~~~~~~~~~~~~~~~

``dv/cov/skip.txt`` names the simulation groups that run on normal builds, one
a row as ``group | reason``. Every other simulation group is counted and must
leave data.

.. list-table::
   :header-rows: 1

   * - Group
     - Reason
   * - ``fdmt_ref``, ``fdmt_model``
     - reference and model checks with no RTL
   * - ``be_model``, ``be_tables``
     - model self-checks and the table comparison, with no RTL
   * - ``fdmt_full_rows``
     - builds the full4 configuration, while the counted lines are those of
       the small configuration
   * - 55 top-level groups, among them ``fe_random_long`` (both seeds),
       ``fe_normal_seed_5``, ``fe_gaps``, most search groups, the ``bank_wrap``
       groups and most use-case and cut-out groups
     - kept on the normal top-level harness to keep the CI time. For 35 of
       them the row names the counted groups that hit every point the group
       hits on a coverage build, and the counted groups alone give the same
       judgement of every file and all 40 test-plan cover points as every
       group together did in a CI run. The other 20 have no such check
       (*Known issues*).
   * - ``checkpoint_accept_throughput``
     - resumes from a checkpoint on the savable normal harness, and Verilator
       cannot build a savable harness with coverage

In a coverage run, the groups of this list that use the top-level harness
build the normal harness in ``build/top_verif`` beside the coverage harness.
The checkpoint group runs on the same build, which is savable. The test
runner keys the two builds apart, so each is built once.

Counting
~~~~~~~~

Counts are summed over every instance of a module and over every testbench
before a file is judged, so a line is hit when any instance in any test ran
it.

.. list-table::
   :header-rows: 1

   * - Figure
     - Counted
   * - lines
     - every source line that carries a Verilator line or branch point, through
       the point's own line or the span of its body; a line is hit when every
       point on it was hit at least once, the rule by which
       ``verilator_coverage --annotate`` marks a line
   * - branches
     - every branch point (each arm of an ``if``, the implicit ``else``
       included, and each arm of a conditional operator) and every line point
       that Verilator labels ``if``, ``else``, ``elsif`` or ``case``
   * - cover points
     - every ``cover property`` of the checkers; a point is hit when it matched
       at least once

Packages, checkers and testbench files are not counted. Code that only the
full configuration elaborates has no points in the small builds, so it does not
count either. The full-size unit groups build the ring writer and the ring
encoder at full size, and their counts of those files are merged with the
others, so the multi-beat writes and the saturated codes are judged. A file whose code is only instances and continuous assignments
has no points and is listed as such.

Exclusions
~~~~~~~~~~

``dv/cov/exclude.txt`` lists the lines that cannot be reached in the small
configuration, one a row as ``file | text | reason``. The text must be found
on exactly one line of the file (or gives a ``first .. last`` block), and every
point of those lines is left out. A stale row stops the report with exit
status 2. A line that the tests could reach is never excluded.

.. list-table::
   :header-rows: 1

   * - File
     - Lines
     - Reason
   * - ``mfrb_ram_1r1w``, ``mfrb_norm_recip``
     - the constant functions
     - evaluated only at elaboration
   * - ``mfrb_rst_sync``
     - the implicit ``else`` of the shift enable
     - the enable is the constant 1

Results
~~~~~~~

The whole set of simulation groups has not yet run with coverage, because
that is the CI run. The figures below come from 67 of the 70 counted groups,
run with ``make test COVERAGE=1`` in three subsets on the committed RTL with
seed 1 and merged, before the long groups moved to the skip list. The three
counted groups that did not run are ``regs_cluster_evict``,
``regs_late_drop`` and ``regs_search_reset``.

Over all files the run hit 6,771 of 6,855 lines (98.8 %) and 2,945 of 2,997
branches (98.3 %), and every one of the 40 test plan cover points. 76 files
reach both figures, 2 miss and 5 have no points (``mfrb_fdmt``,
``mfrb_fdmt_on``, ``mfrb_mm_rd``, ``mfrb_norm_recip`` after its exclusion and
``mfrb_ring_writer``). The four files that the earlier subset left below 90 %
now pass.

.. list-table::
   :header-rows: 1

   * - File
     - Lines
     - Branches
     - Reached by
   * - ``mfrb_bank_sel``
     - 25 of 25
     - 11 of 11
     - ``fe_bank_fallback``, whose beam 3 starts before every valid bank
   * - ``mfrb_ctrl``
     - 418 of 427 (97.9 %)
     - 165 of 170 (97.1 %)
     - ``regs_map`` and the other register tests, now counted
   * - ``mfrb_ctrl_counter``
     - 6 of 6
     - 7 of 7
     - ``counter_saturation``, now counted
   * - ``mfrb_ring_issue``
     - 137 of 139 (98.6 %)
     - 44 of 47 (93.6 %)
     - the groups with gap fills, after the exclusion of the multi-beat arms
   * - ``mfrb_fdmt_off_code``
     - 63 of 70 (90.0 %)
     - 26 of 29 (89.7 %), missed
     - not reached: the code saturation and the limit of code scale 0
   * - ``mfrb_trial_box_lane``
     - 21 of 23 (91.3 %)
     - 8 of 9 (88.9 %), missed
     - not reached: the clamp of a boxcar S/N at the top of its byte

Two long groups of the skip list, ``search_fidelity`` and ``uc_cutouts``,
were also run once on the coverage harness as a probe. Merged with the
rest, they add two lines and one branch and reach neither of the two files
that miss.

The nine cover points that the earlier subset missed are hit by these groups.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Hit by
   * - ``c_irq``
     - ``regs_irq`` and the other event tests
   * - ``c_resync_drop``
     - ``regs_counters``
   * - ``c_ring_overrun``
     - ``regs_ring_overrun``
   * - ``c_cand_drop_rate``, ``c_trig_drop_full``
     - ``regs_search_events`` and ``uc_bad_input``
   * - ``c_cutout_refused``, ``c_cutout_incomplete``
     - ``regs_search_events``
   * - ``c_cutout_timeout``
     - ``regs_cutout_timeout``
   * - ``c_search_reset_during_fill``
     - ``fe_search_reset_fill``, which writes ``SEARCH_RESET`` while a fill
       burst of a 1,000-sample gap in every beam is open

In that run one arm of ``mfrb_ring_issue`` was counted and not taken: the
update of its count of pending writes, which runs when a completion arrives
before its record has reached the head of the completion queue. The ring
writer testbench takes it, because its completions can come two cycles after
the marked beat.

The exclusions of ``mfrb_ring_issue`` and ``mfrb_fdmt_off_code`` have been
dropped since. Run alone with ``make test COVERAGE=1``, the groups
``offcode_ring``, ``offcode_plane``, ``ringwr_full`` and
``ringwr_full_seed_2`` take all 76 lines and 29 branches of
``mfrb_fdmt_off_code``. In ``mfrb_ring_issue``, ``mfrb_ring_fill``,
``mfrb_ring_pack`` and ``mfrb_ring_track`` they take every line and arm,
the formerly excluded ones included, except the arms of ``ctrl_all_clear``
and ``ctrl_all_halt``, which the top-level groups take. The whole set has
not run with coverage since, and the arms of ``mfrb_ring_track`` and
``mfrb_ring_pack`` for extended fills and pending gaps, added later, have not
run with coverage at all.

The counters cost run time. With every source counted, the coverage harness
ran ``fe_common_gap`` in 63.4 s of CPU time, against 35.6 s for the normal
harness run beside it (1.78 times). With the checkers and testbench sources
left out by ``dv/cov/coverage.vlt``, the same pair took 44.1 s against 27.7 s
(1.59 times). The cover properties of the checkers are still recorded.
