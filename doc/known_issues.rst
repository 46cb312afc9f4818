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
   * - ``make fidelity-full`` (outside CI)
     - Not run at its 2,000 pulses on the current row rules, because the
       model runs about 20 periods a second on a shared machine. On the model
       at the reset front-end setting (zero-DM on), 38 of 40 pulses of the
       clear sky (95.0 %) and 257 of 300 of the dense sky (85.7 %, 98.0 % at
       70 %) reach 80 % of the ideal S/N, against a target of 95 % of 2,000.
       The dense sky reached 68.5 % of 2,000 with the earlier row rules. The
       largest remaining loss is in the FDMT rows (median 0.87 to 0.89 of
       the ideal after that stage, see the loss budget in the verification
       document). The RTL part of the target (3,600 periods) has not been
       run.
   * - row scale at each pulse's row (outside CI)
     - With pulses, the row scale at 104 of 300 dense-sky pulses lies more
       than 3 % from its value in the same noise without pulses
       (``dv/fidelity/compare_scale.py``), against a bound of 3 % at every
       pulse. The median per pass is within 1.1 %, so the streak bias of the
       earlier rules is gone, and the spread is the jitter of the quantile
       step (about 3.3 % rms), which decorrelates between two runs whose
       disturbed blocks differ. A slower step would break the bound on the
       step of the noise, and a second, slow filter of the scale needs bits
       that the 39-bit statistics word does not have.
   * - ``full_search`` (``make top-full4``, outside CI)
     - Four beams at full size, 16 pulses: every record and 30,408,704 ring
       bytes equal the model, but only 1 of 16 pulses reaches 80 % of the
       ideal (7 of 16 with the earlier row rules). This ran with the earlier
       reset channel mean weight of 1/64 and a stimulus that placed two
       pulses inside the row warm-up and stopped before the pass-2 clusters
       closed. Both faults are fixed in the test. On the model, the fixed
       stimulus with pulses smeared within each channel and the current reset
       gives 13 of 16. The RTL has not run the test since.

Features not built or not measured
----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Item
     - State
   * - 32-beam acceptance run
     - Not run as specified (4,096 periods). The ``full`` harness simulates
       2,831 cycles a second without threads and 5,010 with four Verilator
       threads (40 periods of ``accept_realtime``), so the real-rate run needs
       about 9 hours and the throughput run about 5, and the harness cannot
       yet save and restore its state with the model. Shortened runs of
       ``make accept`` on the tree before the injector gave 20,736 cycles a
       period over a window of 128 periods after 64 periods of warm-up
       (target 30,720 over 1,024), and at the real rate over 72 periods an
       input FIFO high-water mark of 1,500 of 4,096, 6.78 GB/s and a mean
       read burst of 14.96 beats. Those windows cover the start-up after the
       epoch, before pass 2 reports, so they are not steady-state figures,
       and no trigger latency exists at 32 beams.
   * - CI time
     - The one run of ``.ci/run`` with coverage in took 2,428 s on 8 cores
       beside a placement and other builds, above the 30 minutes aimed at.
       Both elaborations took about 30 minutes of it, several times their
       earlier figures, mostly in the driver and loop check, and have not
       been timed on an idle machine. No run has been made on 2 cores, and
       the figure of about 100 minutes there is an estimate from the stage
       work.
   * - coverage in CI
     - ``make coverage`` runs in CI on the test builds. Before the last
       changes, over 67 of the 70 counted groups it reached 98.8 % of lines
       and 98.3 % of branches and all 40 test plan cover points.
       ``search_bright`` brings ``mfrb_trial_box_lane`` to 9 of 9 branches.
       The saturation arms and the code scale 0 arms of
       ``mfrb_fdmt_off_code`` cannot be reached in the small configuration
       (its largest high-half word is 10,496 against a saturation threshold
       of 16,128, and no off-chip iteration has code scale 0), so they are
       excluded with that reason, and no run that measures coverage
       exercises them.
   * - proofs
     - Candidate order and the single use of each input spectrum are checked
       in simulation only. The read progress proof covers the read tracker
       alone at 4 IDs and assumes that every read returns within 6 cycles. Its
       end-to-end counterpart, ``mfrb_mm_rd_progress_chk``, runs only in the
       memory manager testbench, because ``regs_search_events`` and
       ``regs_ring_overrun`` hold read data on purpose, and its bound of 6,640
       cycles is not a hard limit for the testbench memory model, which picks
       among due reads at random. The ring pointer invariants read flops of
       ``mfrb_ring_track`` by hierarchical name.
   * - layout
     - ``make pnr`` has routed ``mfrb_out`` only, which passes. No other
       unit has been routed, and no unit has been routed at the reduced sizes.
       No gate-level target has completed, so no netlist has passed a
       top-level test or been checked out of reset from X.
       ``make gate-netlist`` now keeps the hierarchy and maps one module at
       a time. On the loaded shared machine its coarse and fine passes took
       29 minutes and it had mapped 400 of 411 modules after 93 minutes, at
       2.75 GB resident. Memory grows as modules are mapped, so a cap of
       3 GiB may not be enough to finish. ``make gate-sim`` (``fe_normal``) and
       ``make gate-reset`` have not run.

Timing and area
---------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Item
     - State
   * - units that miss timing
     - After placement at the slow corner (``make synth``), the earlier
       ``mfrb_mm`` missed by 261.1 ps and the earlier ``mfrb_trial_stats`` by
       745.1 ps, on wires from one register to many RAM macros. Both now use
       the pipelined RAM wrapper (inputs registered per group of up to eight
       macros, read data registered beside each group and selected in a
       second register): the reorder buffer behind a registered read request
       with each client's write beat registered before its combiner, and the
       row statistics in four parts with a request register each. Neither
       changed unit has been placed, because one layout runs at a time on the
       machine and the slot was taken for the whole run
       (``make synth UNIT=mfrb_mm CONFIG=full``,
       ``make synth UNIT=mfrb_trial_stats CONFIG=full``).
   * - RFI unit timing
     - ``mfrb_rfi`` missed by 386.8 ps after placement, because the row
       select register of its statistics RAM drove the row mux of every
       column across about 18,000 um2 of macros. With both halves of that RAM
       on the pipelined RAM wrapper it misses by 99.3 ps (98,569 cells with
       140 macros, 53,313 um2, ``make synth UNIT=mfrb_rfi CONFIG=full``).
       The limiting path runs from a group's read-row register of the wrapper
       (``group_row_q``) through about 20 repeaters to the group's read-data
       register, because one register selects among the macros of a group
       across the whole word. Replicating that register per macro column, or
       registering each macro's read data before the select, is the next
       step. It has not been made or placed.
   * - clustering unit
     - The old ``mfrb_cluster`` missed by 67.2 ps after placement, on a write
       decision with a fanout in the thousands. The decision is now one-hot
       per entry and forwarding is applied a stage earlier, with the same
       results and cycles. The changed unit synthesizes flat to 102,245 cells
       and 20,030 um2 and has not been placed. It cannot be split, because
       the table's 8,766 pins do not fit a die sized for its cells and the
       critical path crosses all three sub-modules, so it must be placed
       whole, which took about 2.5 hours.
   * - units without a placed figure
     - ``mfrb_decim`` failed detailed placement beside its 128 register-file
       macros (DPL-0036). The shared configuration now gives it a 5 um macro
       halo and a placement density of 0.50, but it has not been placed with
       them, so the fix is unproven. ``mfrb_ctrl`` (16,425 pins) and
       ``mfrb_cutout`` (17,460 pins at full size, 57,353 cells) do not fit
       their pins on a die sized for their cells. The shared configuration
       now sizes their die from the pin count (168.75 um and 179.38 um a
       side, pins on M4 to M7), and neither has been placed with it.
       ``mfrb_ingest``,
       ``mfrb_inj`` (65,320 cells), ``mfrb_ring_writer``,
       ``mfrb_fdmt_sched`` (four-beam size), the history
       ``mfrb_fdmt_on_hist`` (four-beam size, 64 macros, queued for layout but
       not reached), the other sub-modules of both FDMT engines and of the
       trial unit were not placed. ``mfrb_cq`` was placed before its last
       rate-window change.
   * - pulse injector
     - Timed before placement only: worst slack +192 ps, the 13 by 11
       product +358 ps.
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
   * - flagged samples in the row statistics
     - Gap-filled samples enter the trial statistics, because no flag travels
       with the ring data.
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
   * - injector mean removal
     - The injector adds after normalization, so an injected pulse is never
       clipped and never enters the channel statistics, as a bright real
       pulse would. With zero-DM on, its channel mean is removed in whole
       counts spread over the channels rather than exactly.
   * - pass-2 row scale
     - With pulses about 900 samples apart, the pass-2 row scale still sits
       about 9 % above its noise value in ``search_fidelity``.
   * - ideal S/N of smeared pulses
     - The ideal uses a boxcar of the true width on a pulse smeared within
       each channel, so narrow pass-2 pulses are reported at up to 1.57 of it.
   * - cut-out bandwidth at the top
     - ``regs_cutout_bandwidth`` sees the DMA at 0.100 beats a cycle during a
       gap fill, but the memory model never saturates the port, so the
       guarantee itself is tested only in ``mm_fill``.
   * - counter saturation at the top
     - No top-level test drives a counter to 0xFFFF_FFFF. The primitive is
       tested alone in ``counter_saturation``. Late drops are raised only
       below floors that evictions set within a pass-0 block, and no drop
       from a lagging pass is exercised.
   * - search reset and commit status
     - *Interface specification* does not say whether a search reset clears
       ``COMMIT_STATUS``.
   * - flagged spectra event
     - ``CNT_FLAGGED`` has no event bit.
   * - mutant runner
     - The mutant runner does not stop its test processes if it is itself
       killed.
   * - survey ideal and zero-DM
     - The ideal of the full-size survey does not take zero-DM into account,
       as the ideal of ``uc_reconfig`` does, so wide pulses at low DM count
       the subtraction's loss against the search.
   * - pulses joined into one cluster
     - When a brighter pulse follows another in the same beam a few hundred
       samples later, its detections at low trials can link both into one
       cluster, and only the brighter pulse is reported.
   * - FDMT reader request load
     - The request register of ``mfrb_fdmt_reader`` now loads in four slices,
       each on its own copy of the empty flag, so the ring-state select drives
       only the valid flag. The reader has not been placed since, and
       synthesis may merge the four copies into one flop.
   * - on-chip history macro view
     - No simulation runs the history with the ASAP7 macro models. Lint
       covers that view, and every test runs the flop-array model of
       ``mfrb_ram_sp``.
   * - on-chip cycle table
     - The per-iteration cycle counts of the on-chip engine were measured
       before the history gained six stages. The document adds the six
       cycles per iteration by count, not by a new measurement.
   * - cut-out release count
     - Admission still uses ``CUTOUT_RELEASE`` in the cycle it arrives,
       because a slot counts as free from the cycle after the release write.
       The path is an 8-bit subtract and a compare into the fill count, the
       slot pointer and the admission record. Only ``CUTOUT_SLOTS`` is
       registered in the unit.
   * - back-end testbench cut-out wait
     - The back-end testbench now counts a cut-out's wait only while its next
       chunk is not durable, as the DMA does, but it clears its count in any
       cycle in which no chunk waits where the DMA holds it, and it also
       counts for a cut-out that the DMA has not started. No test fails on
       this.
   * - trial gap queue
     - The trial unit holds four pending gaps a beam. A further gap that does
       not continue the newest one, such as an upstream-flagged spectrum while
       the back end lags, is merged into it, so the blocks between the two
       gaps are left out of the statistics where the rules update them
       (cover point ``c_gap_merge``). The gap tracking also assumes that the
       ring writer stays less than 2^15 samples ahead of the trial unit.
   * - gap tests count clusters
     - ``search_gap_one`` and ``search_gap_all`` bound the noise candidates
       after a gap, so a flood of detections that clusters into a few
       records passes. No test bounds the reported S/N of a pulse from above.
   * - loss budget resolution
     - The loss budget of the verification document covers 40 clear-sky
       pulses and does not separate zero-DM from the rest of the front end,
       nor the FDMT tracks from intermediate rounding and the companded code.
   * - memory manager write-data path
     - The data-valid select of ``mfrb_mm_wr`` and the pop it returns make a
       round trip between the central send logic and the five combiners, and
       the pop drives the enables of each combiner's 576-bit output register.
       It has not been timed after placement and is the likeliest next
       limiting path of the unit.
   * - RFI ready path
     - ``rfi_ing_ready`` is combinational from the zero-DM beat compare, the
       worst path of ``mfrb_rfi`` before placement (+318 ps on the unplaced
       netlist). The zero-DM buffer RAM is not pipelined and reads through
       its row mux into the subtract.
   * - harness rebuild during a run
     - Every top-level test rebuilds the shared harness if a source is newer.
       A source edited while ``make test`` runs can make a test start on a
       binary that is being linked, which fails it. Sources never change
       during a CI run.
   * - ring writer pending count
     - The arm of ``mfrb_ring_issue`` that moves its count of pending writes
       (a write response and a completion pop in different cycles) was never
       taken in the groups run with coverage. It is counted, not excluded,
       because whether it can happen was not worked out from the
       specification.
   * - multi-beat ring writes
     - The continuation of a ring write past its first beat is excluded from
       coverage, because small-configuration spectra are one beat. Only the
       full-size runs outside CI exercise it, and they do not measure
       coverage.
   * - long groups without coverage
     - The 13 longest top-level groups run on the normal harness in CI to
       keep its time, so their coverage is not counted.
   * - gate-level synthesis time
     - ``read_slang`` writes one module for every instance, so the 411
       modules of the small top include many copies of the same RAM, FIFO
       and counter, and each copy is synthesized and mapped again. The first
       166 modules alone held 685,719 single-bit gates before mapping, the
       largest the on-chip history (107,642 without its columns), so the
       netlist is large for a gate-level simulation.
