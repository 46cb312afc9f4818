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
   * - ``be_noise``
     - Noise alone gives about ten candidates after the 2,048-sample settling
       time. The first block after an epoch seeds the row scale from samples
       that are zero before the epoch, and the scale then rises by at most
       3/16 a block (*Back-end rules*, section Update on a row block). The
       rule, not the RTL, needs changing: the RTL matches the model.
   * - ``be_pulses``
     - Nine of twenty pulses fall below the test's own S/N bound. The bound
       assumes correlated rows, but the test's single-row pulses sit in
       independent noise, where the boxcar scaling lowers wide widths. The RTL
       matches the model on every record. The bound must be recalibrated.

Features not built or not in the top level
------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Item
     - State
   * - back end in the top level
     - The trial, clustering, candidate-queue and cut-out units pass their own
       testbench against the back-end model but are not instantiated in
       ``mfrb_top``. The top takes every FDMT row and drops it, so no
       candidate, trigger or cut-out record leaves the block yet.
   * - block order into clustering
     - *Back-end rules* requires one beam's blocks to reach clustering by end
       sample, then pass. The FDMT scheduler picks ready blocks round robin, so
       it must change before the back end joins the top.
   * - pulse injector
     - ``mfrb_inj`` is specified in *Back-end rules* but not built.
   * - four-beam search end to end
     - Not run, because the back end is not in the top level.
   * - full-size acceptance run
     - The 32-beam run over 4,096 periods, the per-period work figure
       (target 30,720 cycles), sustained memory traffic (target under
       24 GB/s), the fidelity test (target 95% of pulses at 80% of the ideal
       S/N) and the trigger latency (target 512 periods) are not measured.
   * - coverage, mutants and formal in CI
     - ``make coverage`` does not exist, and CI does not run the mutants yet.
       ``make mutants`` ran all 30 rows on copies: 22 were killed by their
       tests; M002 (a reset value of the write-response path), M004 (the
       round-robin turn of the arbiter), M006 (the oldest position used for
       bank retirement), M013 (a ring-track output) and M022 (a scheduler
       line) survived and need a test or an equivalence proof; M005 and M025
       do not build and M021's line is gone, so those three rows leave the
       table at the next draw. The three proofs (memory-manager read tracker,
       ring writer pointers, FDMT ring slots) run in ``make test``; the ring
       writer proof is bounded to 12 cycles.
   * - Murphi models
     - ``make model`` fails, because rumur is not installed and no model is
       written.
   * - layout
     - ``make pnr`` is not set up, and no gate-level simulation has been run.

Timing and area
---------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Item
     - State
   * - RFI statistics path
     - Placement of ``mfrb_rfi`` (full configuration) failed setup by 421 ps
       at the slow corner, from the statistics RAM read data into the first
       multiply stage. A register stage now follows the RAM, but placement
       has not been run again, so the fix is not confirmed.
   * - other units
     - Only ``mfrb_norm`` has been placed (93.7 ps of setup slack at the slow
       corner). The FDMT engines, the back end and the memory manager have
       been synthesized for area at most and not timed. The designers name the
       cycles they expect to be tight in their sections of *FDMT engines* and
       *Back-end units*.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Item
     - State
   * - cut-out guarantee against gap fills
     - The ring writer has strict priority in the memory manager. A background
       gap fill can take the whole port for many periods, and the cut-out
       DMA's 2 GB/s guarantee does not hold during it.
   * - bank retirement
     - Retirement waits a settling time of ``4 * IN_FIFO_DEPTH + 1,024``
       cycles after a beam starts or resynchronizes, because ring positions
       show a new epoch only when it reaches the ring writer. The top-level
       model takes bank retirement from the block and commits only while the
       front end is idle.
   * - short write bursts in the small configuration
     - A spectrum of 64 channels is one beat, and consecutive samples of a
       beam are not written back to back, so ring writes are single-beat
       bursts. The full configuration writes 16-beat bursts.
   * - FDMT buffers
     - The on-chip engine sizes its block buffers by the row total, about 1.5
       times what the table needs, because a constant-function search over the
       full tables exhausts Verilator's memory. A generated constant would
       remove the excess.
   * - cut-out slot count
     - When ``CUTOUT_SLOTS`` does not divide 256, the slot index rule of the
       interface specification jumps at the wrap of ``CUTOUT_FILL``. The DMA
       restarts its slot pointer instead. The specification should say so.
   * - a cut-out whose span never becomes durable
     - It holds the DMA until a search reset.
   * - SRAM budget
     - The budget in *FDMT formulation* does not yet include the trial
       unit's row FIFO and plane read buffer, the cluster order matrix or the
       cut-out copy buffer (about 130,000 bits together, still within 4 MiB).
   * - ``$past`` in generate loops
     - Verilator 5.052 reads ``$past`` of a signal declared inside a generate
       loop from the first loop instance. Checkers keep explicit previous-value
       flops instead.
