Known issues
============

This is the one list of failing tests, missed or unmeasured targets, features
not yet built and weaknesses found by tests, probes or reading. Each entry has
its reason. A failing test listed here does not fail ``make test``.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Reason
   * - ``be_pulses``
     - 15 of 20 pulses reach 80 % of the ideal S/N computed from the stimulus,
       against a target of 95 %. The RTL equals the model on every detection
       and record, so the shortfall lies in the rules. The five misses are
       dispersed pulses at high trials (62 to 78 %), where the row scale has
       been raised by earlier bright pulses seen at wrong trials (see the
       weakness on scale pumping) and passes 1 and 2 lose S/N as in
       ``search_fidelity``. A single-row pulse placed in the first blocks
       after its group turns valid is also reported at 1.26 of its ideal,
       because the warm scale is a one-block estimate.
   * - ``search_fidelity``
     - 7 of 24 pulses reach 80 % of the ideal S/N from NumPy, against a target
       of 95 %. The RTL equals the model on every record. The reported S/N is
       about 0.75 to 0.8 of the ideal in pass 0, 0.6 to 0.7 in pass 1 and 0.5
       to 0.6 in pass 2. The test runs the front end with clipping and zero-DM
       off, because the default clip of 5 cuts a bright pulse to about 4 sigma
       a channel.

Features not built or not measured
----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Item
     - State
   * - pulse injector
     - ``mfrb_inj`` is specified in *Back-end rules* but not built, so use
       case 4's injected pulses are not run.
   * - four beams at full size end to end
     - Not run. The top-level harness fixes the small sizes, and pass 2 at
       2,048 delays needs about 8,700 periods before its first report, which
       is well over an hour of simulation. ``make fdmt-full`` runs the FDMT
       engines alone at full size.
   * - 32-beam acceptance run
     - The per-period work of the whole block (target 30,720 cycles),
       sustained memory traffic (target under 24 GB/s) and the fidelity and
       trigger-latency figures at full size are not measured. The FDMT
       engines alone are measured at 32 beams by ``make fdmt-full``.
   * - coverage
     - ``make coverage`` does not exist.
   * - back-end mutants
     - The 14 rows of the trial, cluster, candidate-queue and cut-out units
       were run once outside CI: 13 killed, and M034 (the default of the
       cluster table's write enable stuck at 1) survived ``be_flood``. Reading
       the unit, the mutant writes the resident beam's table back to its own
       address every cycle, and that entry is read only after the beam is
       swapped out, so it looks equivalent, but no proof or killing test
       exists yet. M037 did not build and left the table. CI does not run the
       back-end rows.
   * - proofs
     - The ring writer proof is bounded to 12 cycles. The FDMT ring proof was
       not made smaller and takes several minutes of CI.
   * - CI time
     - ``bash .ci/run`` took 2,833 s (47 minutes) on 8 cores, against an aim
       of 30 minutes once the mutants run: lint 219 s, ``make test`` 1,241 s
       with the elaboration beside it, and ``make mutants`` 1,373 s. The
       longest items are the FDMT ring proof (about 8 minutes) and three
       front-end mutants that are killed by the cycle watchdog after about 6
       minutes each.
   * - layout
     - ``make pnr`` is not set up, and no gate-level simulation has been run.

Timing and area
---------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Item
     - State
   * - RFI excision
     - With a register after the statistics RAM, the worst setup slack of
       ``mfrb_rfi`` (full configuration, slow corner, ideal clock) after
       placement and resizing is -9.4 ps at 40 % utilization (-421 ps before
       the register). The path runs from the read address through the row
       select of the statistics RAM macros into the first stage. Detailed
       placement failed to legalize cells beside the RAM macros at 40 % and
       at 30 % utilization (-77 ps there), so the unit has no legal placement
       yet.
   * - other units
     - Only ``mfrb_norm`` has been placed (93.7 ps of setup slack at the slow
       corner). The FDMT engines, the back end and the memory manager have
       been synthesized for area at most and not timed.
   * - full elaboration memory
     - Yosys takes about 9 GB to elaborate the full build, and was stopped by
       the out-of-memory killer once while other builds ran beside it.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Item
     - State
   * - scale pumping in the trial unit
     - A bright pulse seen at a wrong trial covers several blocks of a row and
       raises its scale by up to 3/16 a block, which then falls by 1/16 a
       block (2,048 samples in pass 2), so a later pulse in that row is
       reported low. Limiting each rise to ``S >> 6`` improved the dispersed
       pulses of ``be_pulses`` in a run with that rule, but a scale below 64
       could then never rise again, so a row that saw a long run of zeros (a
       masked beam that is unmasked) would report noise as detections. The
       rule is not changed.
   * - power-on in the top-level harness
     - With some seeds of the random initial state (5 to 7 were seen) every
       top-level test fails in its first cycles: outputs are high while
       ``rst_n`` is low and the reset-quiet assertions fire. The harness holds
       ``rst_n`` low from time 0, so the simulator sees no falling edge and
       the asynchronously reset flops keep their random value until the first
       clock edge. The tests in the list run seed 1. The harness should give
       the reset a falling edge, and the RTL side has not been examined.
   * - flagged samples in the row statistics
     - Gap-filled samples enter the trial statistics, because no flag travels
       with the ring data.
   * - front-end statistics rounding
     - The front-end statistics update floors its shift, so the mean and
       scale sit about ``2^(A-1)/256`` counts low. At an update shift of 10
       the normalized sigma came out at 7 instead of 3.75 in a probe.
   * - bank retirement
     - Retirement waits a settling time of ``4 * IN_FIFO_DEPTH + 1,024``
       cycles after a beam starts or resynchronizes. When a bank is freed
       depends on FDMT and back-end progress, which the ports do not show, so
       the live-commit test accepts either outcome of a commit that finds no
       free bank while a retirement is possible.
   * - cut-out timeout granularity
     - The DMA waits for a whole read chunk (up to 16 samples in the small
       configuration) to be durable, so a timed-out cut-out stops at a chunk
       boundary. *Back-end rules* describes the wait per sample.
   * - write share during gap fill
     - While the ring writer fills a gap, the FDMT and trial clients get no
       write bandwidth. Only the cut-out DMA's share is guaranteed.
   * - arbiter corner test
     - ``mm_corner_arb_turn`` keeps the cut-out DMA idle, so its credit path
       is covered by ``mm_share`` and ``mm_fill`` only.
   * - short write bursts in the small configuration
     - A spectrum of 64 channels is one beat, and consecutive samples of a
       beam are not written back to back, so ring writes are single-beat
       bursts. The full configuration writes 16-beat bursts.
   * - FDMT load test
     - The 32-beam load test starts from empty rings, which held at most 7
       blocks in the run, so the off-chip engine read fewer beats per block
       than it does with full rings. Block times from the full-ring run
       project to about 15,700 busy cycles per period for the off-chip
       engine, still under the limit.
   * - off-chip lag-0 queue
     - The queue holds 1,024 beats where the engine needs up to 929.
   * - cut-out slot count
     - When ``CUTOUT_SLOTS`` does not divide 256, the slot index rule of the
       interface specification jumps at the wrap of ``CUTOUT_FILL``. The DMA
       restarts its slot pointer instead. The specification should say so.
   * - ``$past`` in generate loops
     - Verilator 5.052 reads ``$past`` of a signal declared inside a generate
       loop from the first loop instance. Checkers keep explicit previous-value
       flops instead.
