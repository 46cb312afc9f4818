Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below gives the failing case, its
severity, the fix taken and the test or run that covers it. A second reading
of the plan against the requirements added the rows numbered R1 to R6. A
reading of the first landed RTL added R7 to R10, and later tests and probes
added R11 to R25. Every row but R24, a timing budget covered by layout runs,
names tests that pass in ``make test`` or ``make formal``, and R17 and R19
also name what they leave open. Where a figure also comes from a run outside CI that was
shortened or not made, the row says so.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A 60-sample gap or an engine stall of about 56 periods makes the ring
       writer overwrite a 64-sample decimated ring slot before it is read.
     - serious
     - Decimated rings of 1,024 samples, gaps filled up to 1,024 samples with
       resynchronization above that, the writer bounded by ``valid_from``
       with readers using zero below it, overruns counted.
     - ``fe_gaps`` (gaps of 1, 60, 1,024 and 1,025 samples),
       ``fdmt_top_gaps``, ``fdmt_overrun`` and the ring pointer proof
       ``formal_ring_ptr``, ``search_gap_sweep`` (gaps inside a pulse's sweep,
       end to end). The 200-period output stall runs in ``be_flood`` and in
       ``search_storm_flood``.
   * - 2
     - One channel a cycle needs 32,768 cycles a period at 32 beams, above the
       30,720 budget, and a second statistics pass doubles it.
     - serious
     - Four channels a cycle, one spectrum held locally for zero-DM.
     - ``fe_common_gap`` checks the input FIFO high-water mark during a gap in
       every beam. At 32 beams, ``accept_throughput`` (``make accept-part``,
       outside CI) measured 22,403 and 22,592 cycles a period over its first
       two windows of 1,024 periods on an earlier tree. Its last window and
       final checks have not run (see the known issues).
   * - 3
     - Linear 8-bit ring words clip a width-1 pulse of S/N 100 at about 62.
     - serious
     - Companded byte code for the FDMT rings and the plane.
     - ``fdmt_model`` (codes beyond the linear range and saturation, full
       configuration), ``fdmt_basic`` with the pass-0 NumPy track-sum check,
       ``fdmt_full_rows`` (saturated codes at full size), ``search_fidelity``
       (pulses up to S/N 200 against the NumPy ideal) and ``search_bright``
       (pulses that drive every channel of their track to full scale).
   * - 4
     - 32 maximum cut-outs at 0.5 GB/s are overwritten by the ring before they
       are copied.
     - serious
     - 2 GB/s guarantee for the cut-out DMA, admission counted in periods,
       refusals flagged and counted, DMA position checked.
     - ``mm_share``, ``mm_fill``, ``be_cutout`` (admission by both rules,
       refusals flagged and counted), ``search_storm_flood`` and
       ``uc_cutouts``. ``uc_cutouts`` sends a pulse at the top trial in every
       beam at once, compares every completed cut-out byte for byte with the
       model and checks that each of these longest requests is admitted or
       flagged as refused. In the small configuration all four are admitted,
       so refusals are checked in ``be_cutout`` only. ``a_overtaken_flagged``
       of ``mfrb_cutout_chk`` checks the DMA's read position in every
       top-level test.
   * - 5
     - One pending configuration set is applied to a lagging pass-2 block
       with the wrong values, and a second commit is lost.
     - serious
     - Four banks with effective sequence numbers, bank chosen per sample,
       refused commits reported.
     - ``fe_reconfig``, ``fe_commit_race``, ``fe_commit_live`` (commits under
       full traffic), ``fdmt_passes``, ``fdmt_top_pass_enable``, and
       ``uc_reconfig`` and ``uc_reconfig_no_zdm`` (masks, thresholds, a pass
       enable and injector programs changed inside pulses, one refused
       commit, every record compared with the model).
   * - 6
     - After a hard reset under traffic stale read beats and a half-sent write
       burst corrupt the memory port, and statistics start from random SRAM.
     - serious
     - ``rst_n`` also resets the memory port, search reset drains first,
       statistics carry valid bits and seeds.
     - ``mm_reset``, ``fe_hard_reset``, ``fe_search_reset``,
       ``fdmt_top_hard_reset`` and ``uc_reset_traffic`` (both resets with
       reads outstanding and a write burst open). Every test starts from
       random initial state.
   * - 7
     - A full cluster table with release held for time order stalls the trial
       unit and hangs the search.
     - serious
     - Evict the cluster with the smallest peak, floor per beam, release never
       waits on the output, triggers dropped and counted too.
     - ``be_flood`` on the back end alone, and ``search_storm_flood`` and
       ``uc_bad_input`` at the top (storms and a flood in every beam, output
       held, time-order checker, drop counters against the model).
   * - 8
     - A ring row with lags 63 to 65 needs three tile slots.
     - moderate
     - Table gives first and last slot, ring depth ``ceil(Lmax/32) + 2``.
     - ``fdmt_stream`` and ``fdmt_model`` (every row of the small table in the
       testbench, the three-slot rows of the full table in the model).
   * - 9
     - The plan's history and SRAM figures were wrong and close to 4 MiB.
     - moderate
     - Exact history table and SRAM budget per unit in *FDMT formulation*.
     - ``fdmt_ref`` checks the history table and the SRAM budget tables of
       *FDMT formulation* against their generator, and the macro use of the
       history. ``make synth`` reports each unit's macro count, but no run
       compares the macro bits of every unit with the budget.
   * - R1
     - One packet with a flipped high sequence bit resynchronizes its beam far
       ahead, every later packet reads as old, and lag fill floods the other
       beams. A beamformer restart from 0 has the same effect.
     - serious
     - A packet that jumps by more than 1,024 is held and dropped; the beam
       resynchronizes only when the next packet continues it. Held packets do
       not move the newest position, and lag fill is limited to a window and
       to 1,024 samples.
     - ``fe_seq_corrupt`` (one corrupt header) and ``fe_restart`` (restart
       from 0).
   * - R2
     - A 1,000-sample gap in all 32 beams pushes 32,000 flagged spectra
       through the statistics at 256 cycles each, so about 7 MB of live input
       must wait.
     - serious
     - A gap travels as one item and the ring writer fills the rings with
       zeros in the background, below live spectra.
     - ``fe_common_gap``.
   * - R3
     - Iteration-0 running sums correlate neighbouring samples, so a width-64
       boxcar at a high delay has noise 1.77 times the assumed value.
     - serious
     - Boxcar scaling by a generated constant per row group and width
       (*Back-end rules*, section Boxcar scaling).
     - ``be_tables`` checks the constants, and ``be_noise`` finds no
       candidate in noise alone.
   * - R4
     - Which of two blocks completing together enters clustering first
       depends on write-response timing, so eviction and merging differ from
       the model.
     - serious
     - Blocks of a beam enter clustering by end sample, then pass
       (*Back-end rules*, section Block order into clustering).
     - The scheduler issues each beam's blocks in key order, and
       ``mfrb_row_order_chk`` asserts the order at the trial unit's input.
       ``fdmt_order`` runs all three passes, restarts and a pass enabled
       mid-run under random latency, and every ``fdmt_top`` test checks the
       order.
   * - R5
     - A repeating interferer links every detection and keeps a cluster open
       without limit, so release either breaks time order or waits for
       minutes.
     - moderate
     - A cluster also closes at its first sample plus a window limit, and
       closed clusters wait only for open ones with earlier peaks.
     - ``uc_interferer``. A dispersed pulse repeats every 40 samples for 1,600
       samples in one beam, with ``SH_CLUS_WINDOW`` at 256. Every record
       equals the model. While the interferer lasts, its clusters close with
       the window flag, every one of them spans at most 415 samples, and
       pulses at other trials of that beam leave within 768 periods of their
       tail.
   * - R6
     - The cut-out DMA wraps onto a slot that software is still reading.
     - moderate
     - Software release count, admission only with a free slot, refusal
       flagged and counted.
     - ``be_cutout`` (slots released late by the test).
   * - R7
     - After an epoch the first block seeds each row's scale from FDMT rows
       that still hold the zeros from before the epoch, so noise alone gives
       about ten candidates while the scale rises.
     - serious
     - A row group waits until its longest track lies after the epoch, seeds
       from that block and takes one full-weight clipped update before it
       reports (*Back-end rules*, section Row statistics).
     - ``be_noise`` (no candidate in noise alone, against a printed Gaussian
       expectation), ``be_tables`` (the generated wait per group).
   * - R8
     - The ring writer's strict priority lets a background gap fill hold the
       memory port for many periods, so the cut-out DMA's 2 GB/s guarantee
       fails.
     - serious
     - Gap-fill writes are marked and rank below the DMA credit, and live
       ring writes keep their priority.
     - ``mm_fill`` (DMA share over a 2,048-sample fill with every other
       client busy), ``regs_cutout_bandwidth`` (a 1,024-sample gap in every
       beam with cut-outs pending, at the top level).
   * - R9
     - A cut-out whose span never becomes durable holds the DMA until a
       search reset.
     - serious
     - The wait is bounded by ``CUT_WAIT_CYCLES`` without progress, after
       which the cut-out completes with status 2 and is counted.
     - ``be_cutout_wait`` (a span that stops becoming durable, and a beam
       that restarts after admission).
   * - R10
     - Commits had been tested only with the front end idle, but software
       commits while spectra stream in.
     - moderate
     - The rule for which headers count when a commit is decided is written
       in *Interface specification*, section Configuration sets.
     - ``fe_commit_live`` (commits in every cycle position relative to a
       header under full traffic).
   * - R11
     - Every bright pulse lifts the scale of all rows of its pass by up to 3/16
       a block, and the scale falls back by 1/16 a block, which is 2 and 4
       times slower in real time in passes 1 and 2. With pulses about 900
       samples apart the row scale stayed 1.2 to 1.45 times too high, and the
       reported S/N fell to 0.6 of the ideal. A one-block warm-up with a mean
       of 0 gave a poor first estimate.
     - serious
     - The seed takes the block mean, the warm-up lasts four blocks with
       falling weight, and a valid update limits the mean step to ``S / 16``,
       holds the scale when the block mean is beyond one scale and limits its
       rise to ``max(S / 64, SCALE_FLOOR)``. One boxcar scale per 4 rows in
       the small configuration (*Back-end rules*, sections Row statistics and
       Boxcar scaling).
     - ``be_pulses``, ``search_fidelity`` (each pulse against the NumPy ideal),
       ``be_noise``.
   * - R12
     - The front-end statistics updates rounded toward minus infinity, so the
       scale settled half a count low at a shift of 8 and fell to its floor at
       a shift of 12, and slow statistics could not be used to keep a wide
       pulse out of its own channel statistics.
     - moderate
     - Each update adds half of its last step, and the automatic mask also
       treats a scale at or below that step as too low, because a constant
       channel now stops decaying there (*Front-end processing*, section
       Channel statistics).
     - ``search_fidelity`` (slow statistics), ``search_masked_beam``,
       ``fe_masked_beam``.
   * - R13
     - A search reset while the trial unit waited for write completions of a
       block never finished, because the block waiting in the completion FIFO
       counted as memory work under halt.
     - serious
     - Only marked writes sent and not yet completed count as memory work
       under halt, and the clear empties that FIFO.
     - ``regs_search_reset``, ``uc_reset_traffic``.
   * - R14
     - The injector placed a pulse at the lower edge of each channel without
       the smear of a real pulse, so width-1 injected pulses missed the FDMT
       tracks by a sample in some channels and were recovered at 0.68.
     - moderate
     - An injected pulse covers each channel's own share of the sweep
       (*Back-end rules*, section Pulse injector).
     - ``uc_reconfig`` (recall of injected pulses against the NumPy ideal).
   * - R15
     - ``LAG_LIMIT`` and ``CUTOUT_SLOTS`` clamped the whole written word
       instead of their fields, and a search reset could clear while the RFI
       and normalization units still held an item.
     - moderate
     - The fields are taken before the clamp, and the search reset also waits
       for the front end to drain.
     - ``regs_map``, ``regs_search_reset_fe``.
   * - R16
     - With zero-DM on, the injector added its pulses after the subtraction,
       so they reached the lowest trials, whose rows carry almost no noise,
       and 4 of 20 were reported far above their ideal ahead of the arrival.
     - major
     - When zero-DM is on in the spectrum's bank, the injector removes the
       channel mean of its own addition, holding one spectrum in a double
       buffer until the sum is known (*Back-end rules*, section Pulse
       injector).
     - ``uc_reconfig`` (20 of 20 with zero-DM on).
   * - R17
     - Pulse streaks that stay within one scale of the mean still raised the
       row scale by up to ``S / 64`` a block, so over a dense survey the
       pass-2 scale sat 15 to 18 % high and 122 of 462 pass-2 pulses reached
       80 % of the ideal. A filled gap entered the statistics as zeros, cut
       the scale at the full fall weight and left it rising at ``S / 64`` a
       block, so the noise after a 1,024-sample gap read as several sigma.
     - serious
     - A valid row tracks a quantile of the deviation with a bounded step
       for each sample, a disturbed block (two samples beyond the clip limit
       or a clipped sum beyond 16 scales) leaves the scale alone until 15 in
       a row have passed, and a block whose rows' span meets a missing sample
       of its beam, which the ring writer reports to the trial unit, leaves
       every statistic unchanged (*Back-end rules*, sections Update on a row
       block and Scale in operation). This replaces the scale limits of R11.
     - ``search_gap_one``, ``search_gap_all`` (a 1,024-sample gap in one and
       in every beam), ``be_model`` (steps of the noise to twice and half),
       ``be_noise``, ``be_pulses``, ``search_fidelity``. The bound of 3 % on
       the scale at each pulse's row is not met (see the known issues). Over
       2,000 pulses of the dense sky the pass-2 scale still sits 7 % high at
       the median, and 337 of 462 pass-2 pulses reach 80 % of the ideal.
   * - R18
     - With 5 cut-out slots, the rule that took slot ``CUTOUT_FILL mod
       CUTOUT_SLOTS`` gives slot 0 at a fill count of 255 and again at 0,
       after the count wraps. With releases four behind, that second
       admission passes the slot rule and overwrites slot 0 before software
       has released it. Any slot count that does not divide 256 has the same
       jump.
     - serious
     - The DMA takes slots from its own pointer, which wraps after slot
       ``CUTOUT_SLOTS - 1``, keeps its place over a search reset and starts
       again at slot 0 when the count changes (*Interface specification*,
       section DM-time plane and cut-out slots).
     - ``uc_cutout_slot_wrap`` (255 slots, 334 cut-outs across the wrap of
       ``CUTOUT_FILL``, then a search reset and a count of 3).
   * - R19
     - The trial unit's gap queue kept 16 bits of each pending gap. A beam
       with every pass off for more than 2^15 samples while gaps arrived
       filled its queue of 512 entries and could compare stale entries with
       the wrong sign, so blocks after the passes came back took the wrong
       gaps. A restart at an earlier sample left the old run's
       recorded sample ahead of the new blocks, which read as gapped, and
       froze their statistics, until the beam passed it again.
     - serious
     - Pending gaps keep their full first sample and a 16-bit length, and a
       full queue drops its oldest entry, which no later block can need. A
       gap before the beam's newest gap, or a first block whose key is not
       above the previous one, clears the beam's gap tracking (*Back-end
       units*, section Gap tracking). A restart that the trial unit cannot
       see while the back end lags far behind stays a known issue.
     - ``be_gap_off``, ``be_gap_restart`` (both failed before the fix),
       ``be_gap_stats``.
   * - R20
     - Beam 0 alone from sequence 2^48 - 100 across the wrap. A pass-p
       position is the sequence number shifted right by p and wraps at
       2^(48 - p), while every compare of positions and block numbers was
       modulo 2^48, so pass 1 read the wrap as a step back, was never ready,
       and the search of the beam stopped for good. The FDMT ring slots of a
       depth that is not a power of two also jumped at the wrap.
     - serious
     - Positions and block numbers of a pass are reduced and compared modulo
       their own range in every unit and checker, and ring slots count on
       past the wrap (*Back-end rules*, Time, blocks and banks; *FDMT
       formulation*, HBM rings).
     - ``seq_wrap``, ``seq_wrap_search`` (every record and cut-out across the
       wrap in all three passes), ``seq_wrap_inject`` (injected pulses across
       the wrap in all three passes), ``fdmt_top_wrap``, ``ringwr_seq_wrap``,
       ``fdmt_seq_wrap``, ``trial_ctx_wrap``, ``be_wrap``.
   * - R21
     - Write responses held for 1,500 cycles with two beams running. The
       off-chip engine's ring sweep and sequencer took a context again when
       their pointers came round to it, because nothing recorded that it had
       been taken, so ring reads were issued twice and later blocks read the
       tiles of the wrong rows.
     - serious
     - A context's ready flag clears when the sweep takes it and its loaded
       flag when the sequencer starts it, with assertions that each is taken
       once per allocation.
     - ``fdmt_bresp_stall``, ``fdmt_bresp_stall_random``, ``fdmt_write_hold``.
   * - R22
     - A gap of 1,000 samples in all 32 beams, then the real rate. Each
       lag-filled beam's own gap item waited at the ring writer for that
       beam's fill and held the whole pass stream, so the waits followed one
       another and the input FIFO filled from the third period on.
     - serious
     - A gap that continues a beam's active fill extends it, and any other
       gap of that beam waits as one pending gap without holding other beams
       (*Front-end processing*, Ring writing; *Interface specification*,
       Flow control and the input FIFO).
     - ``ringwr_lag_gap``, ``fe_gap_lag_all``, and at full size
       ``accept_common_gap_realtime`` of ``make accept``, outside CI. The
       case of a third gap is row R25.
   * - R23
     - An owed trigger of a cluster raised after its beam resynchronized
       backwards, or restarted forwards, was admitted and its cut-out copied
       the new epoch's spectra and completed with status 0.
     - moderate
     - The cluster unit marks the clusters of a beam that restarted after
       their block, and it counts the blocks of every beam issued and not yet
       started, so a block issued before a restart is known as old however
       many restarts come while it is in flight. Triggers carry the mark and
       the beam's epoch count, and admission marks a trigger of an earlier
       epoch stale, so its slot is written as zeros and it completes with
       status 1 (*Back-end rules*, Copy and completion). This holds for any
       number of restarts.
     - ``uc_cutout_old_epoch``, ``uc_cutout_restart_forward``, the
       ``uc_cutout_stale`` groups (15, 16, 31 and 32 restarts, forward round
       the wrap, back to the same start and to the cluster's own epoch start,
       a restart during the copy, two beams), ``uc_cutout_stale_flight_63``,
       ``_64`` and ``_128`` (restarts while blocks wait for read data),
       ``uc_cutout_restart_in_copy``,
       ``be_cutout_epoch``, ``be_cutout_restarts``, ``be_cutout_upper`` (no
       history read below the epoch) and ``cluster_epoch``.
   * - R24
     - The unit port budgets allowed 70 % of the period on each side of a
       boundary, left nothing for paths through a unit, and let a receiving
       unit assume an input hold of 83.3 ps that no driving unit provided.
     - serious
     - Every net between units, or between the parts of a unit laid out by
       sub-module, has one arrival share at both its ports, nets on a path
       through a unit, a part or a parent's own logic have their own shares,
       inputs are taken to hold for 20 ps and outputs are held to it, and the
       period is 1,666.67 ps (``syn/constraint.sdc``).
     - Layout runs, not tests: ``make pnr`` of ``mfrb_norm``, ``mfrb_out``,
       ``mfrb_fdmt_on_iter``, ``mfrb_fdmt_on_out``, ``mfrb_trial_fetch``,
       ``mfrb_trial_snr``, ``mfrb_trial_peak``, ``mfrb_fdmt_off_slot`` and
       ``mfrb_trial_wr`` pass at both corners with these budgets (README,
       section Timing). ``make share-check`` compares
       the shares with a search of every path between ports. ``make top-sta``
       times the assembled boundaries against the leaf units' routed
       abstracts, which most leaves do not have yet (see the known issues).
   * - R25
     - The outage of R22, then samples 51,004 to 51,007 and 51,012 to 51,015
       lost in every beam while the fills run. The third gap of each beam
       waited at the ring writer behind its pending gap for the beam's first
       fill, so the beams waited in turn and the input FIFO filled at the real
       rate.
     - serious
     - Each beam and pass holds two pending gaps, filled in order, and a gap
       that continues the newest gap of its beam extends it. A gap that finds
       no room there goes to an overflow gap queue of its pass, and it waits
       only while that queue is full (*Front-end processing*, Ring writing).
     - ``ringwr_third_gap``, the ``ringwr_queue`` groups,
       ``fe_gap_wait_beams``, ``fe_gap_pending_four``,
       ``fe_gap_pending_lag``, the ``fe_gap_queue`` groups,
       ``fe_gap_ring_lead``, ``fdmt_top_gap_queue`` and
       its resync and clear variants, and at full size
       ``accept_gap_wait_realtime``, ``accept_gap_flap_realtime`` and
       ``accept_gap_flap_five_realtime`` of ``make accept``, outside CI (no
       stall, high-water mark 1,517 after the opening bursts).
