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
   * - ``uc_cutout_stale_flight_early``
     - The pulse's input block is read as zeros, so its detections never
       form. Here the hold of read data begins as soon as the pulse segment
       is taken. The reader has already requested the whole pass-0 block
       that ends at 20,415 (samples 20,381 to 20,415) and the pass-1 block
       that ends at 20,415, and their data return while the ring writer is
       still taking the far restarts. The reader then checks each returned
       sample against the ``valid_from`` of the current epoch (about
       1,000,000) and writes zeros, although each restart wrote only a sample
       or two, at other ring slots. The block reaches clustering with
       no detection, and nothing counts the zeros, because the check is made
       in the numbering of a later epoch and ``CNT_RING_OVERRUN`` sees only
       overwrites inside one epoch. The model runs the block with its ring
       data and predicts the candidate, trigger and incomplete cut-out. In
       ``uc_cutout_stale_flight_63``, ``_64`` and ``_128`` that block's
       input returns before the hold, and only the later steps of the block
       wait across the restarts, so they pass. With the ``valid_from`` check
       taken out of a copy of the reader, the group passes with no error, so
       the zeros are the only cause. *FDMT engines*, section
       Resynchronization, leaves the contents of a block in flight at a
       restart undefined, and the reader resolves them as zeros without a
       count. The same holds for the requests of such a block that are not
       yet formed and for a block that waits in the hand-off at the restart.
       Reading the reader also shows the opposite fault. After a restart to
       an earlier sample, an old sample at or above the new epoch passes the
       check even where the new epoch has rewritten its slot, so new data can
       stand in for old without a count. No test makes that case.
       A mend would have to judge the samples of an old-epoch block by the
       ring slots that the later epochs have written (``valid_from`` does not
       show the write position in the first ring depth of an epoch), and
       count every zeroed block. It has not been made. On the present tree
       the group passes, after the issue stage of the ring writer and the
       pending-gap store of the trial unit changed their timing. The cause
       above stands, and why the block's data no longer return during the
       restarts has not been analysed, so the group stays on this list.
   * - ``uc_restart_two_beams``
     - ``CNT_BLOCKS`` reads fewer blocks than the model (469 against 475 on
       seed 1), while
       every record, cut-out byte, ring byte and other counter equals the
       model. At the restarts the search is 19 blocks behind the input. The
       model runs every complete block of the old epoch of a beam, while
       *FDMT engines*, section Scheduling, moves the next block of a beam to
       the block that holds the new epoch sample as soon as the epoch
       changes. Only the blocks already in flight finish, so the durable
       blocks of the old epoch that were still waiting are never run and
       not counted. The RTL follows that section, and the model is wrong
       for a search that lags its input at a restart. The number of such
       blocks depends on how far the search lags, so the model cannot
       predict it from the port traffic alone. Note that a pulse in those
       blocks would be lost without a count, and the *Interface
       specification* does not say so. A mend would state in that document
       that a restart drops the old epoch's blocks not yet issued, and would
       let the model take the dropped count from the block's progress or
       leave ``CNT_BLOCKS`` out of the comparison after such a restart.
   * - ``make fidelity-full`` (outside CI)
     - Missed on the model. At the reset front-end setting (zero-DM on),
       1,890 of 2,000 pulses of the clear sky (94.5 %, 98.5 % at 70 %) reach
       80 % of the ideal S/N, against a target of 95 %. Pass 0 limits the
       score (909 of 1,006, against 527 of 532 and 454 of 462 in passes 1
       and 2). Of the 110 misses, 97 are pass-0 pulses and 49 are one or two
       samples wide. The limiting stage is the FDMT tracks (pass-0 median
       0.926 of the ideal, 5th percentile 0.699), whose integer split of
       every sub-band's delay leaves channel start lags about 0.8 samples
       rms from the exact sweep, about 7 % more than a direct sum along the
       nearest integer delays loses for narrow pulses. Zero-DM takes the
       pass-0 5th percentile from 0.849 to 0.763, because it removes part of
       wide pulses at low DM. The loss budget by stage is in
       *Verification*, section Loss budget. The figure comes from the ring code that
       rounds ties to the even level, whose loss is about 1 % in every pass.
       The dense sky (85.2 %) and the RTL step ran on the ring code before
       that rule, and no step has run since the plane code took the same
       rule. The clear sky ran in 12 parts
       (``FIDELITY_PARTS``), each taking 55 to 70 minutes at 50 to 70
       periods a second on the loaded machine. The RTL step (``make fidelity-full
       FIDELITY_STEPS=rtl``, the first 3,600 periods of the dense sky) ran in
       full before the tie change. Its 56 records (22 candidates, 17
       triggers, 17 completions), 784 blocks and 22,626,304 ring bytes equal
       the model, and 0 of its 6 pulses reach 80 % of the ideal (ratios
       0.26, 0.69, 0.70 and 0.76, and two wide pulses of beam 2 with no
       candidate). The only pulses whose clusters close inside 3,600 periods
       are pass-0 pulses of sweep 36 to 52 samples and widths of 3 to 47
       samples, so the step checks the RTL against the model and its score
       is not a figure of the survey.
   * - row scale at each pulse's row (outside CI)
     - With pulses, the row scale at 825 of 2,000 dense-sky pulses lies more
       than 3 % from its value in the same noise without pulses
       (``dv/fidelity/compare_scale.py``), against a bound of 3 % at every
       pulse. In passes 0 and 1 the median is within 0.6 %, and the spread is
       the jitter of the quantile step (about 3.3 % rms), which decorrelates
       between two runs whose disturbed blocks differ. A slower step would
       break the bound on the step of the noise, and a second, slow filter of
       the scale needs bits that the 39-bit statistics word does not have. In
       pass 2 the median is 1.072 and the highest 1.393, most likely because
       the dense sky places its pass-2 pulses last and about 600 samples apart,
       so that most pass-2 blocks of their rows hold a streak. The clear sky
       has not been compared.
   * - ``full_search`` (``make top-full4``, outside CI)
     - Four beams at full size, 16 pulses over 8,600 periods of 2,400
       cycles. The last run (24,357,716 cycles, about 75 minutes on one
       Verilator thread) ran on the tree with the ring issue stage's fill
       skip removed and the cluster unit's count of blocks in flight, before
       the scheduler's generation rule, the reader's restart flag and the fill
       engine's urgent-request change. Its 53 records (23 candidates, 15 triggers, 15 completions), 1,876
       blocks and 43,614,208 ring bytes equal the model, but 12 of 16 pulses
       reach 80 % of the ideal S/N (75 %, against a target of 95 %). The four
       misses are a pass-0 pulse of width 7 (0.74), two pulses of width 1 and
       2 (0.62 and 0.65) and one of width 8 (0.79). The trigger latency was
       386.7 periods on average and 434 at worst over 15 pulses, within the
       limit of 512, and the pulse of S/N 12.1 (beam 0, arrival 5,901) raised
       no trigger. The input FIFO high-water mark was 206 of 512. On the
       model, with its own noise, 10 of the same 16 pulses reach 80 % of the
       ideal, and 14 of 16 when each channel is cut into 16 sub-bands
       (``bash dv/fidelity/run_fidelity.sh --config=full4 --plan=full_search``,
       with ``--subbands=16``), so the target of 95 % is missed on the model
       as well.


Features not built or not measured
----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Item
     - State
   * - 32-beam acceptance run
     - Not run to its end. The real-rate run at 38,400 cycles a period is
       157 million cycles, so only the throughput acceptance, with spectra
       offered as fast as taken, runs at the specified length. ``make
       accept-part`` runs it one window of 1,024 periods a call from a
       checkpoint. Three calls fed 64 periods of warm-up and three windows
       (3,136 of 4,160 periods, 58.6 million cycles, about 4 hours on three
       Verilator threads beside other jobs), on the tree before the peak
       finder's threshold change, the off-chip engine's halt rule, the
       injector's input register, the ring writer's lead rule and the
       pipelined gap RAM of the trial unit. The first two windows gave
       22,403 and 22,592 cycles a period, 16.11 and 17.28 GB/s and mean read
       bursts of 12.14 and 11.79 beats, and no record differed from the
       model. The fourth window and the final checks have not run, and the
       checkpoint belongs to that earlier tree. A stop and resume has been
       compared with an unbroken run only on the small harness. The
       real-rate figures (72 periods of ``accept_realtime``, input FIFO
       high-water mark 1,500 of 4,096, 6.78 GB/s, mean read burst 14.96
       beats) come from the tree before the injector and cover the start-up
       after the epoch, before pass 2 reports. No trigger latency exists at 32
       beams.
   * - SRAM budget per unit
     - ``make synth`` reports each unit's macro count, but no run compares
       the macro bits of the synthesized units with the SRAM budget of *FDMT
       formulation*. ``fdmt_ref`` checks the budget against its generator and
       the macro use of the FDMT history only.
   * - other seeds
     - The ``search_*`` and ``uc_*`` tests of ``make test`` ran on seeds 2
       and 3 on an earlier tree, except ``search_fidelity``,
       ``search_gap_all`` and ``search_gap_queue`` on seed 3 and the
       ``uc_cutout_*``, ``uc_release_first_cycle``, ``uc_gap_passes_off``,
       ``uc_restart_backward`` and ``uc_interferer`` tests on both seeds.
       On a later tree 37 of them passed on seed 4 (*Verification*, section
       Runs on other seeds), ``uc_reconfig`` and ``uc_reconfig_no_zdm`` with
       their present stimulus, which writes each shadow set a period ahead
       of its commit. Those two have not run on seeds 2 and 3 with that
       stimulus. No run on another seed is recorded for the
       ``uc_cutout_stale_flight`` groups, ``uc_output_priority``,
       ``uc_mem_errors``, ``uc_reset_held_record``, ``uc_counters_live``,
       ``uc_mask_beam_commit`` and ``uc_restart_two_beams``. No seed above 4
       has run.
   * - CI time
     - The last run of ``.ci/run``, on 8 cores from a fresh clone with an
       empty compiler cache, beside the whole-block synthesis and one
       layout, passed in 1,942 s (32 minutes) and used about 12,000 CPU
       seconds (9,169 in the tests, 1,848 in the mutants). A two-core run
       takes about half of its CPU seconds, about 100 minutes at this load,
       close to the 120-minute limit. The CPU seconds of a run depend on the
       load of the machine (the run before used about 16,000 beside two
       layouts), so the figure is an estimate. No two-core run of the
       present tree has been made: one held
       to two cores beside two layouts was stopped after 58 minutes, and a
       run held to two cores passed in 109 minutes on an earlier tree. The
       simulation profile of the normal top-level harness is flat (no
       function above 5 %, of which Verilator's assertion-control query is
       about 4 %), so the remaining time is the evaluation of the RTL.
       Coverage builds at ``-O2`` gave no gain on the top-level harness
       (*Verification*, section CPU time). The full elaboration (about
       11.4 GB) is the largest process, and a machine with less memory than
       this one has not been tried.
   * - coverage in CI
     - ``make coverage`` runs in CI on the test builds. In the last run it
       reached 99.2 % of lines (8,317 of 8,386) and 98.8 % of branches
       (3,724 of 3,771), every file at 90 % or more, and all 40 test plan
       cover points. The 61 groups of
       ``dv/cov/skip.txt`` (top-level groups kept on the normal harness to
       keep the CI time, checks without RTL, the full4 build and the
       checkpoint group on the savable harness) are not counted. The
       saturation and code scale 0 arms of ``mfrb_fdmt_off_code`` and the
       multi-beat arms of ``mfrb_ring_issue`` are not excluded, because
       ``offcode_ring`` and the ``ringwr_full`` groups run them with
       coverage.
   * - proofs
     - Candidate order and the single use of each input spectrum are checked
       in simulation only. The read progress proof covers the read tracker
       alone at 4 IDs and assumes that every read returns within 6 cycles
       (8 IDs and 40 cycles were also proved outside CI, and 16 IDs with
       200 cycles did not finish in 15 minutes). Its
       end-to-end counterpart, ``mfrb_mm_rd_progress_chk``, runs only in the
       memory manager testbench, because ``regs_search_events`` and
       ``regs_ring_overrun`` hold read data on purpose, and its bound of 6,640
       cycles is not a hard limit for the testbench memory model, which picks
       among due reads at random. The ring pointer invariants read flops of
       ``mfrb_ring_track`` by hierarchical name. The ring pointer proof holds
       for the tracker at 5-bit positions and a ring of 8 with the harness's
       limits on waiting, gapped and in-flight samples, which are smaller
       than the writer's. The top-level tests check the same properties on
       the writer of the small configuration, with positions of 48 - p bits.
       The harness also hands the tracker a fill take in the cycle that the
       tracker's flags allow it, while the fill engine reports a take one
       cycle after it offered the sample, so the proof does not cover a take
       that arrives together with a cancel. That case is left to simulation,
       and no run has been shown to reach it. The harness takes the first
       sample of a new fill range two cycles after the range loads, one
       cycle sooner than the fill engine can, because the registered fill
       hold has seen the range only from then on.
   * - whole-block synthesis
     - ``make synth`` without a unit synthesizes the whole top at the full
       size and has not yet finished. The flow's memory size check of 4,096
       bits, which refused the on-chip engine's stage and queue arrays, now
       passes. The first run was killed for memory at 10.7 GB after 1 hour
       32 minutes, in the fine synthesis passes, beside two layouts. The
       second passed the check (88 memories, the largest 3,072 bits) and the
       fine synthesis at a peak of 10.8 GB, and was mapping the kept modules
       with ABC one at a time, 96 of 615 after 3 hours 31 minutes, when it
       was stopped for time. Slang writes a module for every instance, so
       identical copies (the 32 history columns, for example) are mapped once
       each. The whole block therefore has no synthesized cell count and no
       timing figure. ``syn/synth_sta.tcl`` has run only on the output
       framing.
   * - layout
     - ``make pnr`` without a unit fails, because not every entry of
       ``PNR_LAYOUTS`` has been laid out to a pass on the present tree. Its
       own run of ``mfrb_out`` passed with the README's figures, the scaling
       lane of the boxcar bank passed on its first layout, and the other
       entries run on the present tree are listed below with where they
       stopped. Several detailed routings need 11 GB to 20 GB (below), so
       the full list needs the machine alone and runs for more than a day.
       Earlier trees passed ``make pnr`` at both corners on ``mfrb_out``, ``mfrb_norm``,
       ``mfrb_fdmt_on_iter``, ``mfrb_fdmt_on_out``, ``mfrb_trial_fetch``,
       ``mfrb_trial_snr``, ``mfrb_trial_peak``, ``mfrb_fdmt_off_slot``,
       ``mfrb_trial_wr`` and ``mfrb_ring_pack`` at the full size, and on
       ``mfrb_fdmt_sched``, ``mfrb_fdmt_reader``, ``mfrb_ring_pack`` and
       ``mfrb_ring_fill`` at the four-beam size. ``mfrb_ring_fill`` at the full size passes with its
       present logic (+95.6 ps), routed under the earlier share of 50 % for
       the trackers' fill hold, which the trackers now drive from a flop at
       15 %. At the four-beam size it passes under the present shares
       (+102.6 ps). One ring tracker
       passes at the four-beam size with its default parameters (+55.2 ps).
       No other unit or part has been routed.
       Detailed routing
       needs far more memory than the cell count suggests (8.6 GB for
       ``mfrb_trial_snr`` at 29,294 cells, 9.1 GB for ``mfrb_fdmt_on_out`` at
       30,064, on two threads), so every unit past about 40,000 cells needs
       the machine (8 cores, 23 GB) nearly alone. These layouts did not
       finish:

       - ``mfrb_decim`` needs more memory than the machine has. Its detailed
         routing reached 22.7 GB within the first iteration, alone on three
         cores, and was killed. Each decimation stage is therefore laid out
         on its own, and the pass-2 stage left its first detailed-routing
         iteration with 3,263 violations and was killed at 16.3 GB in the
         second, beside other jobs. No stage has been routed.
       - ``mfrb_fdmt_on_lanes`` (82,432 cells after synthesis) stood at
         -17.4 ps of setup slack after global routing and its repair, and
         was stopped at 10.5 GB, 10 % into its first detailed-routing
         iteration.
       - ``mfrb_fdmt_on_inbuf`` (130,593 cells with 420
         ``fakeregfile_32x46``, on the macro-bound settings) had a mean clock
         insertion of about 1.2 ns at the slow corner and -358.1 ps of setup
         slack over 3,986 endpoints after clock tree synthesis, and global
         routing was still clearing overflow in its ninth extra iteration
         when it was stopped for time. ``mfrb_fdmt_on_buf`` stopped at
         detailed placement with DPL-0036 before it had the macro-bound
         settings, and has not run with them.
       - ``mfrb_trial_box`` synthesized whole to 283,344 cells
         (34,816 um2), nearly all of them the 96 scaling multipliers and the
         scan adders of the boxcar bank, which do not shrink at a reduced
         size, and was stopped for time in global placement. It is now laid
         out part by part, as the sum stage (``mfrb_trial_box_sum``) and the
         scaling lane (``mfrb_trial_box_lane``, eight instances). A flat
         Yosys synthesis outside the flow, mapped by ABC to the
         typical-corner cells, gives about 54,700 cells for the sum stage
         and 21,600 for one lane. The lane passes ``make pnr`` at both corners (README). The sum stage
         (69,553 cells after the flow's synthesis) stands at +67.9 ps of setup
         slack after global routing, and its detailed routing was killed for
         memory at 10.9 GB, 10 % into the first iteration, beside the
         whole-block synthesis.
       - ``mfrb_trial_ctx`` (82,271 cells) missed setup by 1,474 ps over
         14,133 endpoints after clock tree synthesis, on the write data of
         its pending-gap RAM (gap RAM size and timing), and was stopped.
         With the pipelined gap RAM it synthesized to 92,845 cells, and its
         first layout was stopped for time in global placement. The present
         unit synthesizes to 87,225 cells and has not been placed.
       - ``mfrb_cq`` stands at +66.7 ps of setup slack after global routing
         and its repair, again on the present tree. Its detailed routing was
         killed for memory at 15.7 GB, 30 % into the first iteration (3,032
         violations so far), beside other jobs.
       - ``mfrb_fdmt_off_prefetch`` (63,046 cells after synthesis) stopped at
         detailed placement with DPL-0036 between its tile RAM macros. It
         now has the macro-bound settings, and that run was stopped for time
         during clock tree synthesis.
       - ``mfrb_fdmt_off_iter`` (24,431 cells after synthesis) stands at
         +110.2 ps of setup slack after global routing. Detailed routing came
         down to 5 violations in eight iterations (metal spacing and shorts
         against ``VSS`` on M3, a short on M4 and end-of-line rules), and the
         ninth, on the stubborn tiles, grew from 7.3 GB to 19.2 GB and was
         killed for memory.
       - ``mfrb_fdmt_reader`` with the restart flag of its requests stands
         at +12.5 ps of setup slack at the slow corner after global routing,
         in two runs. Its detailed routing was stopped for memory at 40 % of
         the first iteration (10.5 GB) in the first, and killed for memory at
         13.4 GB at 60 % of it (5,455 violations so far) in the second, each
         beside other jobs, so the README's routed figure is that of the unit
         before the flag.
       - ``mfrb_inj`` (57,040 cells after synthesis) stands at +78.5 ps of
         setup slack after global routing, and its detailed routing was
         killed for memory at about 12.7 GB in the first iteration, beside
         other jobs.
       - ``mfrb_fdmt_off_write`` (73 macros) stopped at detailed placement
         with DPL-0036 on the shared settings. With the macro-bound settings
         it was stopped for memory during clock tree synthesis, so it has
         no figure. ``mfrb_fdmt_off_ring`` (221 macros) has not been run on
         those settings.
       - ``mfrb_fdmt_off_code`` was stopped for time in detailed routing
         (``mfrb_fdmt_off_code`` routing).
       - ``mfrb_ctrl``, on its die sized for 16,425 pins, was stopped for
         time during clock tree synthesis after 70 minutes on two cores, 58
         of them in placement, at no more than 1.1 GB. Its worst setup slack
         after detailed placement, with the clock ideal, was -8.1 ps.

       ``mfrb_ingest`` has changed since its placed miss and has not been
       placed again. ``make top-sta`` has timed one parent, the ring writer
       at the four-beam size (assembled boundary timing).
   * - gate-level checks
     - ``make gate-netlist`` gives the small top with 14 wrapper arrays
       kept as black boxes in 36 minutes at 2.36 GB resident (the earlier
       netlist held 1,862,847 cells, 344,823 of them flops, and 486 macros).
       The netlist predates the pipelined gap RAM of the trial unit.
       Neither simulator holds a netlist of the
       whole top within 8 GiB (Verilator stopped at 8.35 GB while reading an
       earlier one with slightly fewer cells, Icarus at 8.38 GB while
       elaborating it), so ``make gate-sim`` and ``make gate-reset`` have not
       run on the whole top, and no check has run with every unit at gate
       level at once. The reset check passes on every unit of the top alone
       except ``u_fdmt``, which needs about 10.6 GB in Icarus and passes part
       by part. ``fe_normal`` passes on the RTL top with the netlists of every
       unit but ``u_trial`` and ``u_fdmt`` in place of their RTL, one group of
       units at a time, on the earlier netlist, and again on the present one
       for the control unit, the front end, the injector, the decimators, the
       ring writer and the output framing. ``u_trial`` ran out of 8 GiB in Verilator on an
       earlier netlist and passes part by part, without its own logic and its
       two FIFOs (18,136 cells). Of ``u_fdmt`` only the scheduler, the reader
       and five parts of the on-chip engine (244,177 of 963,036 cells) have
       run in the harness. No search test has run on a netlist, so the
       back-end netlists are checked only as far as the records, counters and
       status bits of ``fe_normal`` reach.

Timing and area
---------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Item
     - State
   * - units that miss timing
     - These units miss setup at the slow corner in their latest figures
       (README, section Timing):

       - ``mfrb_ingest``, placed, by 28.7 ps on ``ing_ctrl_beam_exp``, a flop
         that drove an output at a share of 25 % across the die. The control
         unit now takes the beam view into its read register in the setup
         cycle of a read, so the four beam view nets arrive at 50 %, and the
         unit has not been placed with that share.
       - ``mfrb_mm``, placed with the earlier budgets, by 49.2 ps from the
         input ``ctrl_mm_weight`` (500 ps input delay) through the write
         arbiter's weight compare into a combiner's descriptor ring. The
         weight and the halt are now registered where they enter the unit,
         and the unit is now laid out as its read and write paths, which
         have no placed figure (units without a placed figure).

       Two layouts that did not finish also stood at negative setup slack:
       ``mfrb_ctrl`` after detailed placement (layout) and
       ``mfrb_fdmt_off_code`` after global routing (``mfrb_fdmt_off_code``
       routing). ``mfrb_decim`` has no figure after clock tree synthesis
       under the present clock rule. Its last layout with one, made under
       the earlier rule and stopped after clock tree synthesis, missed setup
       by 442.7 ps on ``dec_ctrl_idle`` and hold by 346.0 ps on the input
       beat into the pass-0 FIFO.
   * - RAMs read directly on many macros
     - The RFI statistics, the reorder buffer, the trial row statistics, the
       cluster table, the ingest input FIFO, the decimator partials, the
       off-chip iteration buffers, lag-0 queue and output queue, the on-chip
       block and input buffers and the trial unit's pending gaps are read
       through the pipelined RAM wrapper, and the off-chip prefetch record
       queue is held in flops. At the full size the FDMT reader's buffer (16
       macros, two rows of eight) is still read directly. Its read enable and
       address reach every macro from one register or from logic, and its
       rows are selected in one step. The reader met timing with this buffer
       when it was placed at the four-beam size with the earlier budgets. The
       counts follow from the tiling rule and the SRAM budget of *FDMT
       formulation*.
   * - clustering unit
     - ``mfrb_cluster`` meets setup after placement at the four-beam size
       with 328.3 ps of slack (README, section Timing), but it has not been
       routed, so it has no figure at the fast corner or for hold. The worst
       path is the flop of ``clu_trl_ready`` to its port, and the worst
       register-to-register path (371.2 ps) runs from the sequencer state
       through the stall of the detection stages into the read of the input
       FIFO. The unit has not been placed at the full size.
   * - units without a placed figure
     - The pin-bound units need a die sized from their port count (*Unit
       layout*, section Shared configuration). ``mfrb_cutout`` (17,463 pins
       at full size, 57,353 cells) has not been placed on its die, because
       its placement was stopped for time. ``mfrb_ctrl`` was placed on its
       die only within a ``make pnr`` run that did not finish (layout).
       ``mfrb_fdmt_on_init`` (19,768 pins) and ``mfrb_fdmt_on_inbuf`` (18,570
       pins, against 16,976 pin sites on a die sized for its cells) have not
       been run on theirs.

       ``mfrb_mm`` (176,391 instances) and ``mfrb_fdmt_off_buf`` (175,043
       instances) stopped at detailed placement with DPL-0036 on cells
       between macro columns. ``mfrb_fdmt_off_buf`` now takes the
       decimators' halo, density and utilization, which have not yet been
       run on it. ``mfrb_mm`` is now laid out part by part, as its read
       path ``mfrb_mm_rd`` (36,786 generic cells and the 72 macros of the
       reorder buffer, on the decimators' settings) and its write path
       ``mfrb_mm_wr`` (43,071 generic cells and 45 macros, on the shared
       settings), and its own logic is 74 generic cells. Neither part has
       been placed or routed. The cell counts come from a generic Yosys
       synthesis with the macros as black boxes. Together they come to
       79,931 cells, against the flow's 176,391 instances for the whole unit.

       The on-chip history ``mfrb_fdmt_on_hist`` at the four-beam size
       synthesized in 65 minutes to 315,764 instances with 64 macros
       (178,752 um2 of macros, 219,209 um2 in all), and its macro placement
       took 42 minutes. Its global placement was stopped after 2 hours 20
       minutes, so it has no slack figure.

       ``mfrb_ring_writer`` is laid out by part, because synthesized whole at
       the full size (466,174 instances, 39,415 of them tie cells) it was
       stopped in the timing repair of its floorplan at -99.6 ps, on
       wire-load estimates, from the issue sequence register of ``u_fill``
       and the ``trk_valid_from`` registers of the 96 ring trackers.
       ``mfrb_ring_issue`` passes routed at the four-beam size (README,
       section Timing), so every leaf of ``mfrb_ring_writer`` at that size
       has a routed abstract. At the full size it has not been placed.

       The parts of the FDMT engines and of the trial unit that have
       neither a row in the README nor a layout that did not finish (layout)
       have not been placed.
   * - on-chip FDMT buffers
     - The block buffers and the input buffer of the on-chip engine read
       through the pipelined RAM wrapper. Counted from the wrapper's RTL, its
       registers add about 56,000 flops to the eight block buffer RAMs and
       about 41,000 to the 35 input buffer banks at the full size, beside
       153,000 um2 of their macros. The input buffer registers its write
       beat once per group of five banks. Most of its remaining flops hold
       read data, registered beside each bank and again in the wrapper's
       group select, which a bank of one macro row does not need but which
       keeps the wrapper's latency of four. Neither buffer has been placed
       (``make synth UNIT=mfrb_fdmt_on_buf CONFIG=full`` and
       ``UNIT=mfrb_fdmt_on_inbuf``), so their slack is unknown.
   * - pulse injector
     - The input beat and the bank table are registered inside the unit, so
       the bank selection starts from flops and every beat takes one cycle
       more. Placed this way, ``make synth UNIT=mfrb_inj CONFIG=full`` meets
       setup at the slow corner by 155.0 ps with the clock ideal. Its worst
       paths end in the products ``F(u) * K`` of stage 6 (+155.0 ps), and the
       next worst leave on the output ports (``inj_dec_valid``, +216.6 ps).
       The bank selection has +511.5 ps. The unit has not been routed, so it
       has no figure with the clock propagated or at the fast corner.
       ``mfrb_rfi``, ``mfrb_fdmt_sched`` and ``mfrb_trial_ctx`` also take
       ``ctrl_all_bank_info`` from their ports straight into
       ``mfrb_bank_sel``. ``mfrb_rfi`` meets timing placed, the path has
       +257.0 ps in ``mfrb_fdmt_sched`` placed at the four-beam size, and
       ``mfrb_trial_ctx`` has not been placed whole.
   * - unit boundary budgets
     - Most placed figures in the README were measured with the earlier
       budgets, so those units have not been timed against the present ones.
       The shares are checked only against a Yosys search of the small
       configuration for paths between ports (``make share-check``). The
       search finds a path but not its depth, so every net at a share of
       30 % or less is taken to leave its part through a few gates after a
       flop. That was measured only on ``mfrb_fdmt_on_iter`` under the
       earlier clock rule, where a flop-driven output through two gates
       needed 492 ps from the clock edge, 140 ps of it clock latency,
       against a share of 30 % (500 ps). The search also takes every bit of
       an arithmetic, compare or select cell to depend on every input bit,
       so it can report a path that does not exist. No path was found that
       one period cannot hold, but these are tight and have not been laid
       out:

       - The off-chip prefetch stage's busy flag leaves at 37 %, so the
         engine's idle join has 8 % of the period before ``off_ctrl_idle``
         at 45 %. The path from ``swept_pairs`` to ``busy`` in
         ``mfrb_fdmt_off_prefetch`` is the only one with less than 15 % of
         the period.
       - The packer turns the issue stage's drop (20 %) and the trackers'
         quiet flags (15 %) into its cancel request (60 %) in the same cycle,
         and the ring writer's glue decodes that request by beam before the
         trackers take it at 70 %.
   * - clock insertion at unit ports
     - From clock tree synthesis on, every port is timed from the unit's
       reference flop (*Unit layout*, section Reference flop), so a port
       sees only the unit's own skew about the reference. The reference is
       picked by its slow-corner arrival, so at the fast corner it can sit
       off the mean by up to that skew.
   * - assembled boundary timing
     - ``make top-sta STA_PARENT=mfrb_ring_writer CONFIG=full4`` runs on
       routed abstracts of all three parts and fails. At the slow corner it
       misses setup by 199.2 ps (10 paths listed, all from
       ``rd_rw_oldest`` at its share of 40 % through about 1.1 ns of the
       trackers' unplaced logic into a tracker flop). At the fast corner it
       misses hold by 5.8 ps where ``rst_n`` meets the 25.8 ps removal time
       of the glue's flops, against the 20 ps minimum input delay of the
       port budget. Both failures sit in the glue, which is mapped without
       timing repair (parents' own logic). The reports list the ten worst
       paths of each corner, all of these two kinds, so whether a path
       between two routed parts also fails is not shown. No other parent
       has been timed.
       ``make top-sta`` fails before mapping while any leaf of the parent
       lacks a routed abstract at either corner, and most leaves have not
       been routed under the present rule (layout). The check reads each
       leaf's abstract from that leaf's layout at the configuration given
       and without parameters. A full-size run therefore cannot use the
       leaves laid out at the four-beam size (the FDMT scheduler and reader,
       the on-chip history and the clustering unit), and no run can use
       ``mfrb_decim``, whose stages are laid out one at a time under another
       name.

       The check has run only in the small configuration, on stand-in
       abstracts made outside the project, in which every leaf meets its own
       port budgets with a fixed margin. There a path between two leaves had
       exactly the two margins as slack whatever the leaves' insertions, a
       stand-in made late on ``dec_rw_valid`` (``mfrb_decim`` into the
       packers of ``mfrb_ring_writer``) failed setup on that path, and one
       made early on ``rd_on_valid`` (``mfrb_fdmt_reader`` into the input
       buffer of ``mfrb_fdmt_on``) failed hold on it. The leaves' clock pins
       model a top-level tree balanced to every leaf's reference flop. That
       tree has not been built, and its skew and uncertainty are not
       budgeted.
   * - parents' own logic
     - The glue of the parents is mapped and buffered by ``make top-sta``
       but never placed, so its wires are not timed, its flops are clocked
       at the clock port without a tree, and nothing repairs its setup or
       hold. It is large in places: about 14,700 cells in the top level
       (per-beam bookkeeping and the idle and oldest-sequence joins), 59,135
       in ``mfrb_fdmt_off`` (with 23 macros), 19,344 in ``mfrb_trial`` (with
       9 macros) and 295,844 in ``mfrb_ring_writer`` at the full size, the
       last counted before the ring writer gained its registered handshake
       and overflow gap queues. With the stand-in abstracts, the small
       configuration still missed setup in the ring trackers, which are
       mapped with the ring writer's glue. The gap room reached the packers
       later than its share, the issue stage's candidate position
       (``iss_trk_cand``) went through a compare in every tracker, and one
       path between two tracker flops missed by a few picoseconds. The gap
       room now leaves each tracker from a register and the compare is made
       once in the issue stage. The run of the four-beam ring writer on
       routed parts misses setup only in the trackers, on the oldest
       position from the scheduler (assembled boundary timing).
       These are figures of unplaced logic and stand-in abstracts, not of a
       layout. Timed alone, ``mfrb_fdmt`` also misses hold where its own
       ``rst_n`` port meets the removal time of a glue flop, which exceeds
       the 20 ps that the port's budget gives. In the assembled block that
       reset comes from the top level's synchronizer flop and meets hold.
   * - ring writer parts
     - The packers of passes 1 and 2 are timed with the abstract of pass 0,
       although their sequence positions wrap at a narrower width. The 96
       ring trackers have port widths that differ by pass, so they have no
       abstract and are mapped, unplaced, with the ring writer's glue. They
       can become parts only with an abstract for each pass under a name of
       its own, because an instance whose port widths differ from its part's
       default makes ``make top-sta`` fail. One tracker has been routed alone
       at the four-beam size with its default parameters (README, section
       Timing). Placed, its worst path is the filling flag, an OR of three flops
       that leaves 191.0 ps after the clock (share 15 %, 250 ps). Its quiet,
       queued, leftover and hold flags leave within 140 ps, its gap room
       123 ps (share 20 %, 333 ps), and a gap size from the packer (40 %)
       reaches the fill range with 74.1 ps to spare and the cancel request
       (70 %) the leftover count with 79.1 ps.
   * - ``mfrb_ingest`` placement
     - ``s_axis_tready`` comes from the register of the input buffer, and
       ``make share-check`` finds no path from an input port of the unit
       that ends at it. The ready keeps the default share of 40 %, so the
       check fails on a new path to it from an input whose share is above
       30 % (the ``s_axis`` inputs among them), but not from an earlier input
       such as ``ctrl_ing_commit_hold`` (20 %). The placed unit misses on
       another path (units that miss timing).
   * - ring writer input ready
     - ``rw_dec_ready`` comes from the register of each packer's input
       buffer, and ``make share-check`` finds no path from an input port of
       ``mfrb_ring_pack`` or ``mfrb_ring_writer`` that ends at it. The ready
       keeps the default share of 40 %, so the check fails on a new path to
       it from an input whose share is above 30 % (``dec_rw_valid`` and
       ``dec_rw_beat`` among them), but not from the trackers' flags (15 %
       and 20 %) or ``ctrl_all_clear`` (25 %).
   * - ``mfrb_fdmt_off_code`` routing
     - The unit has no routed figure. With the library's hold buffers
       (*Unit layout*, section Shared configuration), hold repair adds 4,692
       buffers, nearly all HB4xp67, the flow's port buffers come out as
       HB3xp67, and global routing passes at the shared 40 % utilization and
       0.60 density with no overflow (18 % average usage). After global
       routing the unit had -23.9 ps of setup slack on an input word
       register with the present budgets, and its detailed routing was
       stopped for time with 1,878 violations left after the second
       iteration. The platform leaves its xp cells out to ease congestion.
       Every pin of the placed unit has an access point, but no detailed
       routing has finished to show whether these cells route cleanly.
   * - layout after the last design changes
     - The sequence wrap, the context flags of the off-chip engine, the ring
       writer's pending gaps, input buffers, registered handshake and
       overflow gap queues, the epoch count of cut-outs, the block
       count of clustering and the reader's restart flag changed ``mfrb_decim``, ``mfrb_ring_writer``, ``mfrb_fdmt_sched``,
       ``mfrb_fdmt_reader``, ``mfrb_fdmt_off``, ``mfrb_trial``,
       ``mfrb_cluster`` and ``mfrb_cutout``. The README marks the figures
       that predate these changes. ``mfrb_trial_ctx`` and ``mfrb_cutout``
       have no figure at all, and ``mfrb_ring_issue`` and ``mfrb_cluster``
       have placed figures only. The registered handshake added 3,626 flops
       at the full size (counted from the RTL), most of them in
       ``mfrb_ring_issue``, and the reset-loaded bank flag added 4 flops to
       ``mfrb_ctrl``. The stage arrays of ``mfrb_fdmt_on_hist`` and
       ``mfrb_fdmt_on_init`` and the row queue of ``mfrb_fdmt_on_out`` are
       now packed, and the initializer clears the later sums of each chain as
       it starts. A sequential equivalence check with Yosys and ABC, run by hand
       outside the make targets, proved the packed arrays equal to the
       unpacked ones at both sizes (the clear of the chain sums came later
       and was not checked), and the split boxcar bank equal to the whole one
       in the small configuration. ``mfrb_fdmt_on_out`` has not
       been laid out again since, so its routed figure is that of the
       unpacked queue. The boxcar bank and the memory manager are now
       parents, and none of their parts has a figure except as listed under
       layout.
   * - full elaboration memory
     - Yosys takes about 11.4 GB to elaborate the full build, and was stopped
       by the out-of-memory killer once while other builds ran beside it.
       CI starts it only after the other large jobs of the run.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Item
     - State
   * - exemptions from the lead rule
     - A fill that holds up the head of a gap queue is written even when it
       runs more than ``LEAD_MAX`` samples ahead of the floor of its beam,
       and another pass joins the floor only while it has a fill or queued
       gaps and the same start count modulo 4. In either case a reader that
       waits on a slower pass can still lose a sample, which counts in
       ``CNT_RING_OVERRUN`` although the model predicts none. No test has
       shown it. The ``ring_ptr`` proof checks the holds of one tracker
       against a free floor at or below its ``durable``. It cannot show how
       far the floor falls when another pass joins it, and it never hands
       the tracker a queued gap, so both exemptions rest on simulation.
   * - pending completion count of the issue stage
     - ``pend_q`` of ``mfrb_ring_issue`` moves only when a write completion
       arrives before its record has reached the head of the completion
       FIFO, which takes a completion in the cycle after its marked beat is
       accepted. The memory manager and the memory side of the ring writer
       testbench both answer three cycles or more after the beat, so the
       update of the count in a cycle where a completion and a completion pop
       differ is never covered. A coverage run of ``ringwr_full``,
       ``ringwr_seq_wrap``, ``ringwr_lag_gap``, ``ringwr_queue_resync`` and
       ``ringwr_queue_clear`` covered 149 of 151 lines and 62 of 65 branches
       of ``mfrb_ring_issue``, and missed only that update.
   * - time base of the ring writer unit streams
     - The ``random`` and ``wrap`` cases of the ring writer testbench drive
       three streams that are not tied to one another in time, so the floor
       joins the passes of a beam there only by chance, and the holds it
       causes are not counted. The directed cases start the passes of a beam
       at one full-rate sample, and ``fe_gap_ring_lead`` checks the cross-pass
       floor at the top level.
   * - bank retirement
     - Retirement waits a settling time of ``4 * IN_FIFO_DEPTH + 1,024``
       cycles after a beam starts or resynchronizes. When a bank is freed
       depends on FDMT and back-end progress, which the ports do not show, so
       the live-commit test accepts either outcome of a commit that finds no
       free bank while a retirement is possible.
   * - FDMT ring slots past the sequence wrap
     - The slot unit counts block numbers on past one wrap after each block
       with ``first`` set. A run of blocks without a ``first`` block that
       crossed the wrap twice (2^48 samples, more than 500 years of input)
       would jump a slot. ``formal_fdmt_ring`` runs the slot unit at a 3-bit
       index that never wraps, so only ``fdmt_seq_wrap`` covers the count
       past the wrap.
   * - durable check after a resync
     - The ring writer checker keeps incomplete samples by their distance
       from the epoch of its own record, and it skips ``a_durable_complete``
       for a beam and pass from the cycle a resync is taken at its input
       until the tracker has published a new ``generation`` for every
       resync taken and the same epoch, because until then ``durable``
       still belongs to the old epoch.
   * - ring writer input buffer at a clear
     - The search clear does not reset the packers' input buffers. They are
       empty at the clear because ``rw_ctrl_idle`` counts them, and no beat
       arrives in the clear cycle because the decimators are idle by then.
       ``mfrb_ring_pack_chk`` asserts both. The search reset groups of the
       top level and the ``queue_clear`` case of the ring writer testbench
       reach a clear.
   * - packer FIFO at a search clear
     - While the block is halted, ``rw_ctrl_idle`` counts the packers' input
       buffers but not their sample FIFOs, which the drop empties at one beat
       a cycle and the clear does not reset. At the full size such a FIFO
       holds up to 32 beats when the drop begins, and the control unit clears
       three cycles after every unit is idle, so a clear that soon after the
       drop would leave beats of the old search at the head of a pass. The
       ``queue_clear`` case of the ring writer testbench (four beams of 1,024
       channels) shows it when it clears in the cycle after ``rw_ctrl_idle``
       rises: a pass-2 FIFO still holds beats, its next resync waits for
       them and the run stops at its time limit. The case therefore waits
       ``2 * SPEC_BEATS + 8`` cycles before the clear. The search reset
       groups of the top level use the small configuration, whose FIFOs
       hold two beats.
   * - layout of the ring writer files
     - ``mfrb_ring_fill.sv``,
       ``mfrb_fdmt_reader.sv``, ``mfrb_decim_chk.sv``
       and ``mfrb_fdmt_reader_chk.sv`` differ from the output of ``make
       format`` in their port and parameter indentation.
   * - cut-out timeout granularity
     - The DMA waits for a whole read chunk (up to 16 samples in the small
       configuration) to be durable, so a timed-out cut-out stops at a chunk
       boundary. *Back-end rules* describes the wait per sample.
   * - cut-outs across the 48-bit wrap in the back-end testbench
     - The back-end testbench counts positions past 2^48 without a wrap, and
       its cut-out checks compare the model's wrapped span with those
       counts, so ``be_wrap`` runs with triggers off. Admission and copy of a
       span next to the wrap are checked only at the top level, where
       ``seq_wrap_search`` compares 8 cut-outs of pulses just after the wrap
       and ``seq_wrap_inject`` compares 7 cut-outs whose spans cross it.
   * - ring writer gap tests
     - The outage of every beam at the real rate and full size is run only by
       ``accept_common_gap_realtime``, ``accept_gap_wait_realtime``,
       ``accept_gap_flap_realtime`` and ``accept_gap_flap_five_realtime`` of
       ``make accept``, outside CI. CI runs the case in ``ringwr_lag_gap``,
       ``ringwr_third_gap`` and the ``ringwr_queue`` groups (four beams of
       1,024 channels), ``fe_gap_lag_all``, ``fe_gap_wait_beams``, the
       ``fe_gap_pending`` and the ``fe_gap_queue`` groups (the small configuration, faster than the
       real rate). A gap that fits its tracker while the queue of its pass
       is full is played only by ``ringwr_queue_fit``, and no top-level
       group sends one. The ``ring_ptr`` proof covers fills extended by a
       directly following gap, but never a pending or queued gap, which the
       ring writer testbench and the bound checkers check alone. The depth
       of the full-size gap queue rests on the fill backlog estimated in
       *Interface specification*, section Flow control and the input FIFO,
       and no run at full size has measured the number of queued gaps. The
       four acceptance runs pass with the overflow gap queues and every pass
       off, and ``accept_gap_flap_realtime +search=1`` passes with every
       pass on (the search went idle 22.9 million cycles after the fills).
       The five-loss run has not been made with the search on. The
       search-on run was made on the ring writer before its last tracker
       outputs were registered. None of the runs has been repeated since the
       lead rule of *Front-end processing*, section Lead over the fills, was
       added.
   * - pending gap cost
     - The first pending gap adds 69 flops to each beam and pass of the ring
       writer, 6,624 in the full configuration. The second entry adds its
       valid bit, end position (``48 - p`` bits in pass ``p``), size (11 bits)
       and live count (8 bits), 66 to 68 flops a beam and pass and 6,432 in
       the full configuration, so the pending gaps cost 13,056 flops there.
       The register of the room that each tracker offers adds 11 flops a
       beam and pass, 1,056 at the full size. The oldest live position picks
       among two entries' live counts. Only one tracker has been placed and
       timed alone (ring writer parts, above). The ring writer as a
       whole has not been synthesized, timed or placed, and neither have the
       overflow gap queues, their hand-over to the trackers, their urgent
       request or the floors and holds of the lead rule (4,800 flops at the
       full size). The floor register takes the lowest of three 48-bit
       positions in one cycle, and the fill engine subtracts the floor from a
       fill's position in the cycle it picks or continues a fill.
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
   * - off-chip lag-0 queue
     - The queue holds 1,024 beats where the engine needs up to 929.
   * - off-chip RAMs read directly
     - In the off-chip engine the write queue (64 x 541, nine
       ``fakeregfile_64x64`` in one row at full size) and the six prefetch
       tile RAMs (eight ``fakeregfile_128x64`` each, two rows of four) are
       still read directly, with the read enable from logic. The output
       queue is on the pipelined wrapper, but its 23 macros in one row take
       their address and enables from one register. None of these RAMs has a
       placed figure.
   * - ``$past`` in generate loops
     - Verilator 5.052 reads ``$past`` of a signal declared inside a generate
       loop from the first loop instance. Checkers keep explicit previous-value
       flops instead.
   * - checker references taken from the unit
     - The assertions below still take the cycles in which they apply, or
       the value they expect, from a decision of the unit they check, so a
       fault in that decision is not caught by them. Each would need a
       shadow of part of the unit's pipeline that its checker does not keep.

       - ``mfrb_cluster_chk``, the decide-cycle assertions (``a_fresh_*``,
         ``a_decide_place``) apply while ``seq_idle`` is high, because the
         checker has no model of the sequencer. A placement in another cycle
         is not compared with a fresh search.
       - ``mfrb_ring_writer_chk``, ``a_fill_slot_free`` takes the fill
         sample from the fill engine's offer (``fill_iss_*``), and
         ``a_queue_order`` and ``a_queue_room`` take the gaps that enter a
         queue from ``pack_gapq_push``, because the checker does not model
         the fill engine's choice or the trackers' room. The assertions on
         the memory port and ``a_durable_complete`` follow the checker's own
         record of the items taken at ``dec_rw_*``, and take only the kind of
         a beat (``rw_mm_wr_fill``) and the published ``generation`` from the
         unit.
   * - cut-out overtaking
     - The back-end bench keeps ``durable`` below every pending span's
       first sample plus ``HIST_DEPTH``, so it never overtakes a cut-out
       copy, and no top-level test is known to do so. ``a_overtaken_flagged``
       and the status 1 of an overtaken copy have been run only on a copy of
       the back-end bench (*Verification*, section Bound checkers).
   * - injector mean removal
     - The injector adds after normalization, so an injected pulse is never
       clipped and never enters the channel statistics, as a bright real
       pulse would. With zero-DM on, its channel mean is removed in whole
       counts spread over the channels rather than exactly.
   * - pass-2 row scale
     - With pulses about 900 samples apart, the pass-2 row scale still sits
       about 9 % above its noise value in ``search_fidelity``.
   * - noise count after a gap at full size
     - The gap step of ``make fidelity-full`` passes, but its noise count at
       the threshold of 8 would still expect only 0.13 candidates if every
       row scale of a beam fell to 0.75 of its value after the gap, so it
       misses a moderate drop. The mean row scale and the boxcar S/N spread
       after the gap are printed without a bound, and the full-size gap has
       run on the model only, not on the ``full4`` RTL. ``search_gap_one``
       and ``search_gap_all`` still count a record for a pulse from 80
       samples before its first sample, a window that covers part of the
       samples in which the rows recover from the gap.
   * - ideal S/N of smeared pulses
     - The ideal uses a boxcar of the true width on a pulse smeared within
       each channel, so narrow pass-2 pulses are reported at up to 1.57 of it.
       The survey scripts also score each pulse against the best boxcar
       of any width at the true sweep, but no full-size survey has run with
       that score, so the clear and dense skies give the first figure only.
   * - cut-out bandwidth at the top
     - ``regs_cutout_bandwidth`` sees the DMA at 0.0918 beats a cycle read
       and 0.0923 written during a gap fill, but the memory model never saturates the port, so the
       guarantee itself is tested only in ``mm_fill``.
   * - counter saturation at the top
     - No top-level test drives a counter to 0xFFFF_FFFF. The primitive is
       tested alone in ``counter_saturation``. Late drops are raised only
       below floors that evictions set within a pass-0 block, and no drop
       from a lagging pass is exercised.
   * - sequence wrap in the other benches
     - Only ``seq_wrap``, ``seq_wrap_search``, ``seq_wrap_inject``,
       ``fdmt_top_wrap`` and the ``stress_*`` groups start beams below 2^48.
       The benches of the use-case,
       acceptance and register tests and the survey sky of the model still
       keep sequence numbers as plain integers, so they must not be started
       near the wrap. A second wrap of one epoch is not tested.
       ``seq_wrap_inject`` places injected pulses of passes 0, 1 and 2 across
       the wrap, one of them with its sweep starting before the wrap and its
       arrival after it, in the small configuration only and with zero-DM
       subtraction off, so the mean removal of injected pulses and the
       injector's window bound of the full configuration are not run at the
       wrap.
   * - harness error messages
     - The top-level harness prints only the first 40 failed checks and
       counts the rest, so the summary of a late check, such as the count of
       ring bytes that differ, can be missing from the log of a test that
       fails early.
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
     - The request register of ``mfrb_fdmt_reader`` loads in four slices,
       each on its own copy of the empty flag, so the ring-state select drives
       only the valid flag. Each copy has a keep attribute, because Yosys
       would otherwise merge the four into one flop. A Yosys synthesis of the reader
       alone at the four-beam full size (the flow's frontend options, generic
       synthesis without ABC and mapping to the ASAP7 flops, run outside
       ``make synth``) left one flop on the copies before the change and four
       after it, each on the enable of its own slice. The reader has not been
       placed since.
   * - on-chip history macro view
     - Only the small configuration has run the history on the ASAP7 macro
       models, in the ``basic`` and ``stream`` tests of the FDMT testbench
       built with ``FDMT_VIEW=macro`` (32 ``fakeram7_256x256`` in the
       history). The
       full history (288 macros) has not been simulated on them. No CI group
       builds the macro view, which would add one more testbench build to
       the CI time, and the top-level tests run the flop-array model of
       ``mfrb_ram_sp``.
   * - on-chip cycle table
     - The per-iteration cycle counts of the on-chip engine were measured
       before the history gained six stages. The document adds the six
       cycles per iteration by count, not by a new measurement.
   * - cut-out release count
     - Admission takes ``CUTOUT_RELEASE`` from a register in ``mfrb_cutout``,
       as it takes ``CUTOUT_SLOTS``, so the 8-bit subtract and compare do not
       start at a port. The register file takes a ``CUTOUT_RELEASE`` write in
       its access cycle and passes the written count to the cut-out unit in
       that cycle, so that a released slot is free from the next cycle. This
       leaves a path from the APB inputs through the address decode and an
       8-bit select of ``mfrb_ctrl`` to the release register of
       ``mfrb_cutout``. Neither unit has been synthesized or placed with it.
   * - cut-out release ahead of the fill count
     - *Interface specification*, section Memory registers, says which
       ``CUTOUT_RELEASE`` values software writes and that any other value is
       taken modulo 256 by the admission rule. The assertion
       ``a_slot_released`` of ``mfrb_cutout_chk`` counts modulo 256, as
       admission does, so it accepts a release count ahead of
       ``CUTOUT_FILL`` (0xFD with four slots after a hard reset). No
       committed test writes such a value. A variant of
       ``uc_release_first_cycle`` that writes 0xFD with four slots after the
       hard reset passes, with 1 candidate, 1 trigger and 1 completion equal
       to the model, but it is not in the tree.
   * - back-end testbench cut-out wait
     - The back-end testbench counts a cut-out's wait only while its next
       chunk is not durable, as the DMA does, but it clears its count in any
       cycle in which no chunk waits where the DMA holds it, and it also
       counts for a cut-out that the DMA has not started. No test fails on
       this.
   * - restart seen late by the gap tracking
     - The trial unit sees a restart of a beam only through a gap before the
       beam's newest gap or a first block whose key is not above the previous
       one, not in the order of the ring writer. Both fail when the back end
       lags the ring writer by more than about ``GAP_MAX`` samples at a
       restart to an earlier sample. If the new run's first block then has a
       larger key than the old run's last block and its first gap lies after
       every gap of the old run, neither sign appears, and the old run's
       pending gaps and recorded sample mark blocks of the new run as gapped
       where their samples pass the old gaps. If only the first block shows
       the restart, gaps of the new run reported before it are dropped with
       the old ones. A restart event from the ring writer, in the order of
       the gap reports, would close both. ``be_gap_restart`` covers the two
       signs with the back end close behind, and no test makes the lagging
       case.
   * - gap entries closer than 64 samples
     - A gap that arrives while a block of its beam is looked up is never
       joined to the newest entry, so two entries can start less than 64
       samples apart. The drop from a full queue, and the bound that
       ``a_gap_drop_safe`` checks, assume the spacing of 64.
   * - gap RAM size and timing
     - The gap RAM holds 16,384 words of 64 bits in the full configuration,
       one word of a 64-bit register-file macro each (128 macros). Read and
       written directly, it failed ``make pnr UNIT=mfrb_trial_ctx
       CONFIG=full`` (82,271 cells, a die of 342 um a side) after clock tree
       synthesis with -1,474 ps of setup slack over 14,133 endpoints, all on
       the write data and address pins of the RAM. It now sits on the
       pipelined wrapper in two parts of 64 macros, the write is registered
       in the unit before it fans out to the parts, and the compare of an
       entry's 48-bit first sample with the block end has a register of its
       own after the read data.

       The unit has been synthesized with the flow's synthesis step and timed
       unplaced with OpenSTA, the slow-corner libraries and the unit's
       constraints, with the clock ideal and no wire load. It has not been
       placed. Its cells split as follows (the logic of an array counts the
       cells whose outputs reach only that array).

       .. list-table::
          :header-rows: 1
          :widths: 64 18

          * - Part
            - Cells
          * - gap RAM wrappers, two parts, without their 128 macros
            - 26,932
          * - of these, the 8-way row selects of the read data in each group
            - 18,048
          * - ``mfrb_trial_gap`` logic
            - 47,263
          * - of these, the four 48-bit fields of each beam (newest first
              sample, newest end, recorded sample, previous key), 6,144 flops
              with their enables and write data
            - 20,251
          * - of these, the count and head of each beam
            - 7,080
          * - of these, the registered gap report, with the copies of its
              beam's newest end and first sample and their 32-way selects
            - 6,774
          * - ``mfrb_trial_ctx`` logic
            - 13,027
          * - of these, the four contexts (1,484 flops)
            - 5,929
          * - of these, the bank choice of the 32 samples of a block
            - 3,981
          * - whole unit
            - 87,225

       The RAM and the per-beam fields are the state that the pending-gap
       rule needs at 32 beams. Each field array is below the 4,096 bits at
       which a RAM goes on macros, and the library has no flop with an
       enable, so every bit carries a select of its own. The row selects are
       the cost of tiling 16,384 words onto 128-word macros.

       Every path meets the clock. The worst slack is +63.5 ps, on a path
       from a register (from the flag that tells whether the previous report
       of the same beam took a new entry into a beam's queue head). The worst
       path from an input port has +302.4 ps (a bank's information into the
       bank choice), the gap report ports have +448.9 ps and
       ``ctx_chk_gap_drop`` and ``ctx_chk_gap_restart`` leave from flops with
       +577.6 ps. These figures include no wire delay, and a placed unit can
       lose much of this margin on the per-beam selects, which span the
       6,144 field flops.
   * - gap test ceiling
     - ``search_gap_one`` and ``search_gap_all`` bound the reported S/N of
       the pulse after the gap by 1.25 times its best boxcar plus a noise
       allowance of 5.53, which for a pulse of S/N 20 lies near 1.5 times
       its ideal. A row scale lowered by a quarter reads the pulse about 1.3
       times high and passes this bound, so only the record comparison with
       the model catches it.
   * - loss budget trial stage
     - The trial stage of the loss budget reads up to 2 % above the width
       grid, because it takes the best detection over every trial and width
       near the pulse and measures the noise by the row scale instead of the
       noise stretch. The budget does not separate the two.
   * - dense sky order
     - The survey places each beam's pulses in order of the time at which
       their rows can report, so the dense sky holds its pass-0, pass-1 and
       pass-2 pulses in three stretches, and pass 2 is tested only with
       pulses back to back.
   * - memory manager write-data path
     - ``mfrb_mm_wr`` pulls write beats from the five combiners with a
       registered one-hot pull, selects their data with a registered one-hot
       client and stages the selected beat in a register before the
       write-data queue. Each combiner and each read splitter keeps its two
       oldest bursts in head registers that fill from registered state, so a
       grant changes only their pointer and count. These changes have not
       been placed (``make synth UNIT=mfrb_mm_wr CONFIG=full`` and
       ``UNIT=mfrb_mm_rd``), so which path limits the unit now is not known.
   * - RFI buffer read request
     - The read enable of the zero-DM buffer RAM comes from the room check of
       the output FIFO in the same cycle and reaches the read enables of its
       twelve macros without a register. The placed unit meets timing with
       it (+10.6 ps), and its limiting path runs from a statistics RAM macro
       to the read-data register of its group instead.
   * - harness rebuild during a run
     - Every top-level test rebuilds the shared harness if a source is newer.
       A source edited while ``make test`` runs can make a test start on a
       binary that is being linked, which fails it. Sources never change
       during a CI run.
   * - long groups without coverage
     - 55 top-level groups run on the normal harness in CI to keep its
       time, so their coverage is not counted. For 35 of them
       ``dv/cov/skip.txt`` names counted groups that hit every point they
       hit. This was checked on the coverage data of earlier CI runs and,
       for ``search_gap_one`` and ``seq_wrap_inject``, on one coverage run
       of each. The other 20 (``fe_random_long`` on both seeds,
       ``fe_normal_seed_5``, six ``search_*`` groups and eleven ``uc_*``
       groups) have no such check.
   * - gate-level synthesis time
     - ``read_slang`` writes one module for every instance. The netlist
       script merges identical copies after the read (179 of 429 modules
       remain). The run takes 21 to 41 minutes, depending on the load, most
       of it in mapping the modules one at a time. Some datapath registers in
       blocks with an asynchronous reset have no reset value (in
       ``mfrb_fdmt_on_iter``, ``mfrb_fdmt_on_lanes`` and
       ``mfrb_fdmt_sched``), which Yosys maps as plain enable flops with a
       warning.
   * - gate-level reset checks
     - After a reset from X, ``m_axi_wlast`` of the netlist stays unknown
       while ``m_axi_wvalid`` is 0, because its register has no reset. AXI4
       lets ``WLAST`` take any value while ``WVALID`` is low, and the
       specification's list of outputs held low in reset leaves it out, so
       the reset checks test it only while ``m_axi_wvalid`` is 1. The unit
       reset check finds control bits by name and by struct field. Other
       wide control outputs (counts, beat indices, bank numbers) and struct
       fields other than ``valid``, ``last`` and ``err`` are not checked,
       among them the ``re`` and ``we`` strobes of the on-chip FDMT buffer
       ports (``lan_buf_rd``, ``lan_buf_wr``). A ``last`` or ``err`` field
       of a struct port with no ``valid`` field and no ``valid`` output of
       the same name is not checked either. A
       one-bit data output fails the check while it is unknown unless its
       name ends in ``last`` or it is listed with its strobe in
       ``dv/gate/gate_unit.py`` (``ini_inb_beat`` is the only one listed).
       The random inputs of that check follow no protocol, so they do not
       stand for traffic that the unit accepts.
   * - pipelined read latency copies
     - ``mfrb_mm_rob``, ``mfrb_trial_stats_ram``, ``mfrb_fdmt_off_fifo``,
       ``mfrb_ingest_fifo`` keep their own copy of the wrapper's read
       latency of 4 and do not pass it to the wrapper's ``EXPECTED_LATENCY``,
       so nothing checks at elaboration that the copies agree and only the
       tests would find a mismatch. The decimator and the FDMT buffers pass
       theirs.
   * - ingest FIFO parts
     - The input FIFO is split into parts of 2,048 words because the
       wrapper refuses more than 8 groups. The part size is worked out for
       130-bit words. The wrapper's own check stops another width that would
       need more groups.
   * - ingest beam state selects
     - ``mfrb_ingest_seq`` selects about 98 bits of beam state out of 32
       beams in one cycle from a registered beam index. The unit has not
       been placed, so these selects are untimed.
   * - off-chip output room
     - ``mfrb_fdmt_off`` keeps room in its output queue and in the write unit
       for a fixed number of rows in the lanes (``PIPE_SLACK``), which is not
       derived from the lane stage count. With the request register of the
       iteration buffer up to nine reported operations can be in the lanes
       when one is taken at a queue level of seven, which fills the 16-entry
       output queue exactly.
       Another lane stage would need a larger slack, and only the bound
       checker's queue assertions would catch the overflow.
   * - input FIFO peak
     - In ``fdmt_top_normal`` the input FIFO peaks at 510 of its 512
       entries, with or without the request register of the off-chip
       iteration buffer and the write registers of the on-chip buffers. The
       test feeds 200 periods back to back, far above the real-time rate,
       and passes. The peak has not been compared with the tree before the
       buffers moved to the pipelined wrapper.
   * - absolute build folders
     - ``mfrb_mutants.py`` passes ``BUILD`` on to the mutant copies, so with
       an absolute ``BUILD`` the mutants' shared build lands in the normal
       ``top_verif`` folder and replaces the harness there.
       ``dv/unit/counter/run.sh`` puts the repository root in front of
       ``BUILD`` and fails with an absolute path. CI uses the default
       relative folder.
   * - small elaboration memory
     - ``make elab-small`` peaks at about 3.6 GB, which matters when it runs
       beside other builds.
   * - unread undriven variables
     - ``make elab`` lists the nets that only an x constant drives after
       ``opt_clean`` has removed the unread ones, so a variable that nothing
       drives and nothing reads is found only by lint.
   * - unread context fields of the ring walk
     - In ``mfrb_fdmt_off_ring`` the context register ``ctx_q`` holds the
       whole block descriptor, of which only the pass is read, and slot
       offsets that are never read. These bits are driven, kept out of lint
       only by the module's unused-signal sink, and removed by synthesis.
   * - pulse placement copies
     - ``place_by_pass`` exists twice, in ``dv/tests/top_accept.cpp`` and in
       ``dv/model/mfrb_model_sky.cpp``.
   * - threads and optimization of the full-size builds
     - The full-size scripts build with four Verilator threads and at
       ``-O2``. On the shared machine both were measured against one thread
       at ``-O1``: four threads ran slower than one at loads of 9 to 27, and
       ``-O2`` ran no faster than ``-O1`` while it takes several times longer
       to build. ``TOP_VERIF_THREADS=1`` and ``TOP_VERIF_FAST_OPT=-O1``
       select the faster top-level build there, and ``FDMT_THREADS=1``
       builds the FDMT testbench without threads. ``make test`` sets
       ``FDMT_THREADS=1``, so only ``make fdmt-full`` uses four threads. The
       four-thread build has not been timed on an idle machine.
   * - FDMT ring tiles at the top level
     - ``fdmt_bresp_stall`` and ``fdmt_bresp_stall_random`` compare every
       ring slot with the model at the end of the run, so a tile that was
       wrong and later overwritten is seen only through the rows of the
       blocks that read it, which are all compared.
   * - reach of the write-response stall
     - The stall window of ``fdmt_bresp_stall`` is fixed at cycles 15,500
       to 17,000. It meets all four off-chip contexts in use on seed 5, the
       seed of its group, and fewer blocks in flight on seeds 1 to 4 and 6
       to 8, because the hold of the input depends on ``CNT_BLOCKS`` polls.
       At the top level the engine is therefore shown correct only for the
       stalls that these seeds and the random variant place. The FDMT
       testbench test ``write_hold`` reaches the state with all four
       contexts in use in 28 or 29 of its 29 holds on seeds 1 to 3, but it
       holds only the off-chip engine's responses, because that testbench
       has no other writing client. The ``stress_*`` groups hold
       ``m_axi_bvalid`` low for 300 to 5,000 cycles at random times with
       every pass of four beams running, but the ports do not show how many
       contexts were in use during each hold.
   * - spectrum wait after a gap
     - ``fe_gap_lag_all`` prints the longest wait of a spectrum for its
       ring write but bounds only the input FIFO, because the specification
       gives no cycle figure for that wait in the small configuration.
   * - search off in the gap tests at the real rate
     - ``accept_common_gap_realtime``, ``accept_gap_wait_realtime`` and
       ``fe_gap_wait_beams`` turn every pass off so that they end in
       minutes. The FDMT and trial traffic that would compete with the fills
       for memory is therefore absent.
   * - reach of the pending-gap tests
     - Which beam's fill the ring writer serves first is not specified, so
       ``fe_gap_pending_lengths`` and ``fe_gap_pending_lag`` check only that
       at least one beam reaches its third gap with earlier fills unfinished.
       They print, for every stretch, how many earlier fills of its beam were
       unfinished when it closed. Only ``fe_gap_pending_order``,
       ``fe_gap_pending_memory`` and ``fe_gap_pending_wrap`` force the case
       in every beam.
   * - search chain model between polls
     - ``SearchModel`` copies new ring samples from the front-end model at
       each poll. Samples of an epoch that ends between two polls never
       reach the chain, so the tests poll before every resync. The block may
       run or skip the blocks that such samples complete, so the count of
       blocks is not defined there in any case.
   * - reset-loaded set near the wrap
     - The ``bank_*`` tests show which set a sample took through the static
       mask of pass 0 and the detection threshold. Every set they commit
       enables all three passes, so the pass enable of a block near the wrap
       after a reset is compared with the model only through ``CNT_BLOCKS``
       and the records, never by a set that turns a pass off. The search
       reset of ``bank_wrap_search_reset`` is written with the stream
       stopped and the search idle. ``stress_search_reset`` and
       ``stress_mix`` write a search reset under traffic and restart the
       beams below the wrap, and their commits turn passes off and on near
       it, but they check the sets only through the records, the plane and
       ``CNT_BLOCKS``, as the model predicts them.
