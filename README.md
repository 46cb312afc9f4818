# Margaretville-FRB

Margaretville-FRB is a single-pulse transient search engine for the beam-search
ASIC of a radio survey. One instance takes 32 beams of 1,024-channel 8-bit
spectra every 64 us, cleans and normalizes them, writes them to rings in HBM,
dedisperses them with a three-pass streaming FDMT and reports candidates and
triggers with filterbank cut-outs. It is written in SystemVerilog for one
600 MHz clock in ASAP7.

```
 s_axis 128b --> ingest --> rfi --> norm --> decimators --> ring writer --+
                  |                                                       |
 APB4 ------> ctrl (registers, banks, counters, irq)                     v
                                                        memory manager <--> m_axi 512b (HBM)
                                                           ^      ^
 block scheduler --> input reader --> fdmt on-chip --> fdmt off-chip
                                                            |
                                                            v
                                trial + boxcar --> cluster --> candidate queue
                                                                  |     |
                                                        cut-out DMA <-- triggers
                                                                  |
 m_axis 64b <-- output framing <-- triggers, cut-out completions, resyncs, candidates
```

## What works

Only the units marked as in the top level are built into `mfrb_top` and run in
its tests.

| Unit | State |
|---|---|
| ingest: header checks, sequence rules with held packets, gap fill, lag fill, packet FIFO | in the top level |
| RFI excision: statistics, masks, clipping, zero-DM, four channels a cycle | in the top level |
| normalization, decimators, ring writer with background gap fill | in the top level, ring writer testbench at 1,024 channels |
| memory manager: five clients, 64 outstanding reads, reorder buffer, write combining | in the top level, own testbench, read-tracker proof |
| control: registers, four configuration banks, commits, counters, interrupt, search reset | in the top level |
| FDMT: block scheduler, input reader, on-chip and off-chip engines | in the top level, own testbench, ring proof |
| trial normalization and boxcar bank, clustering, candidate queue, triggers, cut-out DMA | in the top level, own testbench against the back-end model |
| output framing of candidate, trigger, resync and cut-out completion records | in the top level |
| pulse injector: four programs a bank, smeared over each channel's share of the sweep, channel mean removed under zero-DM | in the top level |

The four-beam search runs end to end in the small configuration: the top-level
tests compare every output record, every cut-out byte and the back-end
counters with the model. One top-level group fails (a second one listed as failing passes on the present tree), and the 32-beam acceptance
run has not been run at its specified length (see below). Failing tests,
missed targets and open weaknesses are listed in *Known issues*.

The documents in `doc/` are the specification: *Interface specification*
(ports, packets, records, registers, memory map, resets, concurrent requests),
*Front-end processing* (front-end arithmetic), *FDMT formulation* (tables,
rounding bound, SRAM budget), *Back-end rules*, the microarchitecture in
*Memory manager*, *FDMT engines* and *Back-end units*, *Verification*
(testbenches, test plan, proofs and mutants), *Ring protocol model* (the
Murphi model of the ring protocol), *Unit layout* (port budgets and boundary
timing), *Design review* and *Known issues*. Software sees the registers
through `sw/mfrb_regs.h`.

## Configurations

The file list selects the configuration: `rtl/full.f` is the product (32
beams, 1,024 channels, 2,048 delays a pass) and `rtl/small.f` the one the
tests run (4 beams, 64 channels, 128 delays a pass). `rtl/full4.f` is a test
configuration with the full channel and delay counts and 4 beams. `rtl/chk.f`
adds the bound checkers.

## Running the checks

Every check runs from the repository root on a machine with Verilator 5,
slang, Yosys with read_slang, SymbiYosys, eqy and Python 3 with NumPy and pytest. The
gate-level targets also need Icarus Verilog, `prlimit`, GNU `time` and the
ASAP7 platform of the OpenROAD flow in `$FLOW_HOME`.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, with and without the ASAP7 macro views, and with the checkers bound |
| `make elab` | Yosys reads both builds and fails on latches, loops, and nets that are undriven, multiply driven or driven only by an x constant |
| `make test` | every simulation group of `dv/tests/tests.list` and `dv/unit/mutkill/tests.list`, a few at a time and longest first, ending with `N passed, N failed` |
| `make formal` | every SymbiYosys proof of `dv/formal`, through its test group |
| `make coverage` | runs the simulation groups on coverage builds (`make test COVERAGE=1`), then judges every RTL file against 90 % of its lines and branches and every test plan cover point (`make coverage-report`) |
| `make mutants` | runs the mutant table `dv/mutants/mutants.csv` on copies of the tree (`MUTANT_UNITS=mm,ctrl` limits it) |
| `make fdmt-full` | runs the FDMT engines at full size with every ring wrapped: full-table rows in four beams, then the 32-beam load (33.5 million cycles, which took 2 hours 16 minutes on the shared machine) |
| `make top-full4` | runs the search end to end with four beams at the full channel and delay counts (over an hour) |
| `make accept` | runs the 32-beam acceptance tests of the full configuration (many hours at their defaults) |
| `make accept-part` | runs the 4,096-period throughput acceptance one window of 1,024 periods a call, resuming from a checkpoint (`ACCEPT_TEST=accept_realtime` for the real-rate test) |
| `make model` | checks the Murphi model of the ring protocol with rumur |
| `make tables` | regenerates the FDMT table packages |
| `make fidelity-full` | runs the detection-fidelity surveys of 2,000 pulses of the clear and the dense sky at full size on the model, the model through a 1,024-sample gap in one beam and in every beam, then the RTL over the first 3,600 periods of the dense sky (hours, `FIDELITY_PARTS=N` splits each model survey over N processes) |
| `make synth` | synthesizes the whole top at the full size with the OpenROAD flow in `$FLOW_HOME` and times the netlist at the slow and fast corners, failing on negative slack |
| `make synth UNIT=mfrb_rfi CONFIG=full` | synthesizes, places and times one unit at the slow corner |
| `make pnr` | lays out every unit of the block as `PNR_LAYOUTS` lists it, prints the outcome of each and fails unless every layout passed |
| `make pnr UNIT=mfrb_out CONFIG=full` | routes one unit, times it at the slow and fast corners and fails on negative slack, a router DRC violation or an unrouted net |
| `make top-sta STA_PARENT=mfrb_top CONFIG=full` | maps the own logic of a parent and of every parent below it, and times it at both corners with the routed abstracts of the leaf units |
| `make share-check` | searches every unit, every part of a unit laid out by sub-module and the own logic of every parent (with its units or parts as black boxes) for paths between ports in the small configuration, and fails where the arrival shares of `syn/constraint.sdc` leave less than 10 % of the period across a unit or part, less than 5 % across a parent's logic, a later share at the driving end of a plain wire, or a row that names no port (about a minute) |
| `make gate-netlist` | synthesizes the small-configuration top to ASAP7 cells with Yosys, keeping its hierarchy, its RAM macros and the wrappers' flop arrays as black boxes |
| `make gate-sim` | runs one top-level test (`GATE_TEST`, `fe_normal` by default) on that netlist in the Verilator harness, or on the RTL top with the netlists of the units named in `GATE_UNITS` |
| `make gate-reset` | starts that netlist from X in Icarus Verilog and checks that every control output is known through a reset, traffic and a second reset, or does so for each unit named in `GATE_UNITS` |

Continuous integration runs `bash .ci/run`, which installs what is missing
(ccache among it) and runs `make test COVERAGE=1`, `make lint`, `make share-check`, `make formal`,
`make elab-small`, `make elab-full` and `make mutants` beside each other, with the
job counts sized from `nproc`. Below 8 cores lint, the share check, the small
elaboration and the proofs run one after another. The mutants start when lint
ends, and the full elaboration waits for the proofs, the small elaboration and
the full4 FDMT test so that it never runs beside another large job. Below 4
cores the mutants run one row at a time and the full elaboration also waits
for them. When the tests end, `make coverage-report` judges the coverage that
they left. The script prints each stage as it begins and ends, with its wall
time and CPU seconds, and prints all of them again at the end. `make test`
prints the CPU seconds of every group beside its wall time, with a note on the
group that built a testbench which other groups share. Each build compiles on
as many jobs as the cores left over by the running groups, which is one job
whenever the groups fill the cores. The run has every mutant row of the table.

`make fdmt-full`, `make top-full4`, `make fidelity-full`, `make accept`,
`make accept-part`, `make model`, `make synth`, `make pnr`, `make top-sta` and
the three gate-level targets run outside CI.
`make gate-netlist` keeps every RAM macro and every wrapper's flop array as a
black box. Its last run took 36 minutes at 2.36 GB and kept 14 wrapper arrays
as black boxes, on a tree before the pipelined gap RAM of the trial unit. An
earlier netlist held 1.86 million cells and 486 macros. Neither simulator
holds a netlist of this size within 8 GiB, so `make gate-sim` and
`make gate-reset` run on unit netlists cut from it (`GATE_UNITS=...`, see
*Verification*, section Gate-level checks). On the earlier netlist `fe_normal`
passes with the netlists of 13 of the 15 units in place of their RTL, one
group of units at a time, and with `u_trial` part by part. On the last netlist
it passes with those of the control unit, the front end, the injector, the
decimators, the ring writer and the output framing. Of `u_fdmt` only the
scheduler, the reader and five parts of the on-chip engine (25 % of its cells)
have run in the harness. The reset check, which looks at every bit of the
valid, ready, done and err outputs and at the valid fields of struct ports,
passes on every unit alone and on `u_fdmt` part by part (24 instances) on the
earlier netlist.

### CI run time

The last run of `.ci/run` on a fresh clone of the present RTL passed in
1,942 s (32 minutes) on a machine of 8 cores, with an empty compiler cache,
beside the whole-block synthesis and a layout on two cores. Its 194 test
groups ran in 1,781 s (9,169 CPU seconds), with 193 passed and
`uc_restart_two_beams` failing as listed in *Known issues*. Coverage met its
targets (84 files, 40 of 40 test plan cover points), all 5 proofs and all 36
mutant rows passed (1,848 CPU seconds), and lint, the share check and both
elaborations passed. The closing line read 234 passed and 1 failed. The run
used about 12,000 CPU seconds in all, which on two cores gives about 100
minutes, under the limit of 120 but with little margin. The CPU seconds of a
run depend on the load of the machine: the run before, beside two layouts,
used about 16,000. A run held to two cores (`taskset`, so `nproc` gave 2) of
an earlier tree passed in 6,567 s (109 minutes), and no two-core run of the
present tree has been made.

The changes below keep every group, its stimulus and its checks, every
coverage figure and every mutant verdict. Each was measured on the parts that
it touches, one job at a time on the shared machine (load 9 to 10 on 8 cores):
the harness builds with `make -f dv/tb/tb.mk top_verif TOP_VERIF_JOBS=1`, the
unit testbenches with their `run.sh` and `MFRB_BUILD_JOBS=1`, the groups with
`make test COVERAGE=1 JOBS=1` and the mutant rows with
`dv/mutants/mfrb_mutants.py run --ids M017,M020` and `--units cq`, the
command behind `make mutants`. CPU seconds there vary by about 15 % from run to run, so the
savings are estimates.

| Change | Measured | Saving (CPU s a run) |
|---|---|---|
| Constructors of every Verilator build at `-O0` (they run once) | top-level coverage harness build on one job 285 s before, 216 s after; normal harness 168 s before, 156 s after; back-end testbench build with `be_flood` 227 s before, 202 s after; FDMT testbench build with `fdmt_stream` 222 s before, 192 s after | about 150 for the top-level builds and the mutant copies of the unit testbenches; the coverage builds of the unit testbenches were not measured |
| `checkpoint_accept_throughput` on the normal harness, which is now built with `--savable` | its own savable build took 190 s; the normal build takes 161 s with `--savable` and 156 s without | about 185 |
| An FDMT testbench run ends at its first watchdog | mutant rows M017 and M020 took 194 s and 162 s, now 21 s and 16 s, both killed | about 320 |
| 20 more top-level groups on the normal harness (`dv/cov/skip.txt`) | 1,026 CPU s on the coverage harness in an earlier CI run, 649 s on the normal harness | about 380 |
| Mutant rows of one shared unit testbench build run in one folder per worker, so they do not verilate it again | four back-end rows on one job took 13, 17, 9 and 12 s before, 5, 9, 1 and 5 s after | about 175 on two cores, for 22 rows of unit testbenches; less where two rows run at once |
| Builds on one job when the groups fill the cores, mutants one row at a time below 4 cores | not measured | not measured |
| Evaluation of the normal top-level harness at `-O2` instead of `-O1` | savable build on one job 355 CPU s before, 351 s after; `uc_cutout_stale_16` 41.0 s before, 36.2 s after; `search_gap_one` 255.6 s before, 232.6 s after, both printing the same lines | about 500, from the share of an earlier run that the 50 groups then on that harness took |
| Verilator run-time library of the coverage builds at `-O3` instead of `-O1` | its objects and the link 24.0 CPU s before, 29.2 s after; on the top-level coverage harness `regs_ring_overrun` 204.1 s before, 191.4 s after, and `uc_cutout_stale_two_beams` 63.0 and 60.8 s before, 56.9 and 53.9 s after, with byte-identical coverage data | about 150 on the counted top-level groups, less about 75 for the longer compile of about 15 coverage builds |
| Checkers compare wide words and read their shadow queues in one-bit public signals, which the properties read, and the RAM checker keeps fixed arrays (see *Checker cost in simulation* in the verification document) | run side by side at a load of 10 to 16, `uc_cutout_stale_16` 53.7 s before, 42.6 s after and `search_normal` 160.7 s before, 130.1 s after on the normal harness, `uc_cutout_stale_two_beams` 75.3 s before, 61.1 s after and `uc_bad_input` 197.0 s before, 175.9 s after on the coverage harness, each printing the same lines, with equal coverage data | about 1,600 on the top-level groups (about 20 % of the 5,900 CPU seconds of runs on the normal harness and 15 % of the 2,800 on the coverage harness); the unit testbenches and the mutant rows, which bind the same FIFO and RAM checkers, were not measured |
| The eqy proof of M022 keeps the bits of each ring, durable block table and bank record in one partition, 652 partitions instead of 3,125 | on one job 400 CPU s before, 118 s after, both proved; through `mfrb_mutants.py run --ids M022` 110 CPU s (63 s, against 720 s in the last CI run) | about 300 to 600, depending on the load |

Together the first six rows are about 1,200 CPU seconds. The groups added
with them (the stress groups, the gap walk of the trial context and the lead
test of the ring writer) take about as much again, so that run used about as
many CPU seconds as before those changes.

The two rows on optimization levels were measured on single builds and
groups, two at a time on the shared machine at a load of 2 to 10, and save
about 600 CPU seconds together. The last two rows were estimated at about
1,900 CPU seconds together. The last CI run above includes every row, and its
tests used 9,169 CPU seconds and its mutant rows 1,848 on a lightly loaded
machine, against 12,152 and 2,347 in the run before it beside two layouts. The
evaluation of the coverage builds stays at `-O1`, because at `-O2` the
top-level coverage harness took 582 CPU seconds to build against 405 and
`fe_normal` ran no faster on it (30.4 and 28.6 s against 23.6 and 26.2 s).
`make mutants MUTANT_UNITS=ingest MUTANT_JOBS=1` used 658 CPU seconds, nearly
all in the shared build of the top-level harness and its unmutated run of
`fe_random_long` (603 s). Its two rows were killed in 32 and 22 s, because the
harness ends a stalled run at its watchdog, so ending a killed row at its
first error would save little there.

The 20 groups are those whose points other counted groups also hit, each
taking 30 CPU seconds or more with coverage. `dv/cov/skip.txt` names, for 35
of the 55 top-level groups on the normal harness, counted groups that hit its
points. `make coverage-report` on the data of an earlier CI run, in which the
20 groups were counted, gives without them the same per-file table and hits all 40 test plan cover points
and every checker cover point that the whole run hit, with lower counts. The
normal harness simulates 8,000 to 9,400 cycles a CPU second and the coverage
harness 4,900 to 5,600.

On two cores the full elaboration (11.4 GB) runs beside the two test groups
only, because the side stages and the mutants have ended by then. The largest
build measured, the top-level coverage harness on one job, peaked at 1.85 GB
(the normal harness at 1.24 GB), so the run needs about 11.4 + 2 × 1.85 =
15.1 GB at that point. The peaks of the unit testbench builds were not
measured.

## Measured results

Figures from the small configuration unless the row says otherwise.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| reads outstanding on the memory port | 64 | 64 | `make test` (`mm_outstanding`) |
| mean read burst, memory manager under random traffic | at least 8 beats | 14.39 beats | `make test` (`mm_bursts`) |
| mean read burst of the FDMT region at the top level | at least 8 beats | 9.73 beats | `make test` (`fdmt_top_normal`) |
| cut-out DMA share while it has work | 0.052 beats a cycle (2 GB/s) | at least 0.0603 read and 0.0818 write | `make test` (`mm_share`) |
| cut-out DMA share during a 2,048-sample gap fill | 0.052 beats a cycle | 0.0722 read, 0.0548 write | `make test` (`mm_fill`) |
| off-chip FDMT ring beats per pass-0 block | 77 read, 56 written (*FDMT formulation*) | equal on every block | `make test` (`fdmt_stream`) |
| input FIFO high-water mark, 1,000-sample gap in every beam | below 512 entries | 349 | `make test` (`fe_common_gap`) |
| input FIFO high-water mark, 1,000-sample gap and then two 4-sample gaps in every beam while the fills run, one period every 300 cycles | at most 256 entries, no stall | 15, no stall | `make test` (`fe_gap_wait_beams`) |
| FDMT history SRAM, full configuration | at most 4 MiB | 2.05 MiB of words in 2.25 MiB of macros (all RAMs of the block 4.01 MiB) | `make test` (`fdmt_ref`) |
| FDMT history macro bits used, full configuration | at least 75 % | 90.9 % (288 `fakeram7_256x256`, 804,384 um2) | `make test` (`fdmt_ref`) |
| trigger latency from the pulse tail at the bottom of the band | at most 512 periods | worst 205, mean 144 over 12 pulses | `make test` (`search_trigger_latency`) |
| trigger latency, a broadband pulse in every beam at once | at most 512 periods | worst 201, mean 141 over 16 pulses | `make test` (`uc_cutouts`) |
| pulses reaching 80 % of the ideal S/N | at least 95 % | 100 % (24 of 24) | `make test` (`search_fidelity`) |
| dispersed and single-row pulses reaching 80 % of the ideal, back-end testbench | at least 95 % | 100 % (20 of 20) | `make test` (`be_pulses`) |
| injected pulses reaching 80 % of the ideal S/N, commits mid-pulse | at least 95 % | 100 % (20 of 20) with zero-DM on and with it off | `make test` (`uc_reconfig`, `uc_reconfig_no_zdm`) |
| cut-out DMA share during a 1,024-sample gap in every beam, top level | 0.052 beats a cycle | 0.0918 read, 0.0923 written | `make test` (`regs_cutout_bandwidth`) |
| lines and branches covered, every RTL file | 90 % each | 99.2 % and 98.8 % overall (8,317 of 8,386 lines, 3,724 of 3,771 branches) in the last CI run, every file at 90 % or more, no exclusion of the full-size arms | `make coverage` |
| test plan cover points hit | 40 of 40 | 40 of 40 over the same groups | `make coverage` (in `.ci/run`) |

### Timing

The block is past 40,000 cells, so `make pnr` lays it out unit by unit with
the stock OpenROAD flow, from one shared configuration and constraint file.
Most units are laid out whole at the full size. The FDMT engines, the trial
unit, the boxcar bank, the memory manager and the ring writer are laid out part
by part, and each decimation stage of `mfrb_decim` on its own. The FDMT
scheduler and reader, the on-chip history, the clustering unit, the ring issue
stage and the ring tracker are laid out at the four-beam size (`CONFIG=full4`),
because their size grows with the beams. `PNR_LAYOUTS` in the Makefile lists
every layout (42 entries). Not every entry has passed on the present tree, so
`make pnr` without a unit fails, and `make synth` without a unit, which
synthesizes and times the whole top, has not yet finished (*Known issues*,
sections layout and whole-block synthesis).
*Unit layout* describes the flow, the port budgets and the clock rule. The
target is no negative setup or hold slack at either corner.

Placed figures are setup slack at the slow corner with the clock ideal, and
routed figures are taken at both corners with the clock propagated. Cells
include the RAM macros and leave out well taps and fillers, and routed cells
include the clock tree and the hold buffers. A figure measured under the
earlier port budgets (30 % and 5 % of the period at both ends of every port),
under the earlier clock rule (budgets measured from the clock port, with hold
buffers for the whole clock insertion on every registered input) or before a
change of the unit is kept only where the unit has no newer figure, and its
row says so.

| Unit | Placed as | Cells | Area (um2) | Worst slack | Note | Make target |
|---|---|---|---|---|---|---|
| `mfrb_rfi` | whole, full | 99,334 (140 macros) | 53,149 | +10.6 ps | earlier budgets | `make synth UNIT=mfrb_rfi CONFIG=full` |
| `mfrb_ingest` | whole, full | 104,898 (96 macros) | 41,186 | -28.7 ps, missed | beam view at a share of 25 %, not placed since it moved to 50 % | `make synth UNIT=mfrb_ingest CONFIG=full` |
| `mfrb_inj` | whole, full | 64,369 (4 macros) | 9,727 | +155.0 ps | present budgets | `make synth UNIT=mfrb_inj CONFIG=full` |
| `mfrb_decim` | whole, full | 38,127 (64 macros) | 23,150 | +106.2 ps | earlier budgets, predates the sequence wrap | `make synth UNIT=mfrb_decim CONFIG=full` |
| `mfrb_mm` | whole, full | 174,746 (117 macros) | 56,047 | -49.2 ps, missed | earlier budgets, predates its registered inputs | `make synth UNIT=mfrb_mm CONFIG=full` |
| `mfrb_fdmt_off_code` | sub-module, full | 41,959 | 5,045 | +433.9 ps | predates the shares of the off-chip parts' ports | `make synth UNIT=mfrb_fdmt_off_code CONFIG=full` |
| `mfrb_trial_stats` | sub-module, full | 54,230 (64 macros) | 224,138 | +52.0 ps | earlier budgets | `make synth UNIT=mfrb_trial_stats CONFIG=full` |
| `mfrb_cluster` | whole, full4 | 78,915 (4 macros) | 11,226 | +328.3 ps | present budgets | `make synth UNIT=mfrb_cluster CONFIG=full4` |
| `mfrb_cq` | whole, full | 53,328 (8 macros) | 10,077 | +323.7 ps | earlier budgets | `make synth UNIT=mfrb_cq CONFIG=full` |

| Unit | Routed as | Cells | Area (um2) | Setup slack, slow and fast | Hold slack, slow and fast | DRC violations | Unrouted nets | Make target |
|---|---|---|---|---|---|---|---|---|
| `mfrb_out` | whole, full, present clock rule | 2,125 | 275 | +78.6 ps, +212.2 ps | +25.3 ps, +19.0 ps | 0 | 0 | `make pnr UNIT=mfrb_out CONFIG=full` |
| `mfrb_ring_pack` | sub-module, full, present clock rule | 16,039 (13 macros) | 3,606 | +110.9 ps, +236.1 ps | +32.3 ps, +22.4 ps | 0 | 0 | `make pnr UNIT=mfrb_ring_pack CONFIG=full` |
| `mfrb_ring_fill` | sub-module, full, present clock rule, fill hold taken at 50 % | 20,742 | 1,823 | +95.6 ps, +246.6 ps | +27.8 ps, +28.6 ps | 0 | 0 | `make pnr UNIT=mfrb_ring_fill CONFIG=full` |
| `mfrb_ring_pack` | sub-module, full4, present clock rule | 14,870 (13 macros) | 3,473 | +106.3 ps, +230.2 ps | +31.9 ps, +19.1 ps | 0 | 0 | `make pnr UNIT=mfrb_ring_pack CONFIG=full4` |
| `mfrb_ring_track` | sub-module alone, full4, default parameters (pass 0), present clock rule | 7,941 | 980 | +55.2 ps, +163.5 ps | +21.8 ps, +19.3 ps | 0 | 0 | `make pnr UNIT=mfrb_ring_track CONFIG=full4` |
| `mfrb_ring_fill` | sub-module, full4, present clock rule | 3,443 | 361 | +102.6 ps, +232.9 ps | +17.3 ps, +17.4 ps | 0 | 0 | `make pnr UNIT=mfrb_ring_fill CONFIG=full4` |
| `mfrb_ring_issue` | sub-module, full4, present clock rule | 30,294 (1 macro) | 4,510 | +95.1 ps, +246.6 ps | +37.1 ps, +2.3 ps | 0 | 0 | `make pnr UNIT=mfrb_ring_issue CONFIG=full4` |
| `mfrb_norm` | whole, full, present clock rule | 27,760 | 3,612 | +103.3 ps, +324.4 ps | +44.0 ps, +26.8 ps | 0 | 0 | `make pnr UNIT=mfrb_norm CONFIG=full` |
| `mfrb_fdmt_on_iter` | sub-module, full, present clock rule | 11,820 | 1,470 | +209.5 ps, +369.0 ps | +35.3 ps, +25.2 ps | 0 | 0 | `make pnr UNIT=mfrb_fdmt_on_iter CONFIG=full` |
| `mfrb_fdmt_sched` | whole, full4, present clock rule | 16,688 | 2,106 | +189.3 ps, +390.0 ps | +29.6 ps, +20.7 ps | 0 | 0 | `make pnr UNIT=mfrb_fdmt_sched CONFIG=full4` |
| `mfrb_fdmt_reader` | whole, full4, present clock rule, before the restart flag of its requests | 32,823 (16 macros) | 8,771 | +13.5 ps, +239.7 ps | +34.8 ps, +17.7 ps | 0 | 0 | `make pnr UNIT=mfrb_fdmt_reader CONFIG=full4` |
| `mfrb_trial_fetch` | sub-module, full, present clock rule | 10,924 (16 macros) | 4,914 | +20.5 ps, +331.3 ps | +35.7 ps, +23.6 ps | 0 | 0 | `make pnr UNIT=mfrb_trial_fetch CONFIG=full` |
| `mfrb_fdmt_off_slot` | sub-module, full, present clock rule | 6,740 | 1,015 | +106.9 ps, +385.9 ps | +20.1 ps, +24.0 ps | 0 | 0 | `make pnr UNIT=mfrb_fdmt_off_slot CONFIG=full` |
| `mfrb_trial_wr` | sub-module, full, present clock rule | 13,908 | 2,150 | +113.1 ps, +399.8 ps | +32.3 ps, +25.2 ps | 0 | 0 | `make pnr UNIT=mfrb_trial_wr CONFIG=full` |
| `mfrb_trial_peak` | sub-module, full, present clock rule | 17,138 | 2,042 | +44.5 ps, +397.9 ps | +37.6 ps, +31.3 ps | 0 | 0 | `make pnr UNIT=mfrb_trial_peak CONFIG=full` |
| `mfrb_trial_snr` | sub-module, full, present clock rule | 29,294 | 3,608 | +26.5 ps, +384.6 ps | +52.7 ps, +31.8 ps | 0 | 0 | `make pnr UNIT=mfrb_trial_snr CONFIG=full` |
| `mfrb_fdmt_on_out` | sub-module, full, present clock rule, before its row queue was packed (same logic) | 30,064 | 3,933 | +24.9 ps, +326.1 ps | +41.7 ps, +26.0 ps | 0 | 0 | `make pnr UNIT=mfrb_fdmt_on_out CONFIG=full` |
| `mfrb_trial_box_lane` | part of the boxcar bank, full, present clock rule | 26,363 | 3,191 | +48.5 ps, +595.5 ps | +75.7 ps, +38.3 ps | 0 | 0 | `make pnr UNIT=mfrb_trial_box_lane CONFIG=full` |

The boundaries of one parent have been timed on routed parts.
`make top-sta STA_PARENT=mfrb_ring_writer CONFIG=full4` reads the routed
abstracts of the packers, the fill engine and the issue stage and fails: the
ring trackers, which are mapped unplaced with the ring writer's own logic,
miss setup at the slow corner by 199.2 ps on the oldest position from the
scheduler, and the own flops of the ring writer miss hold at the fast corner
by 5.8 ps on the removal time of `rst_n`. The reports list the ten worst
paths of each corner, all of these two kinds. *Known issues* gives the
details, and no other parent has been timed.

### 32-beam and full-size runs

The work per period and the memory traffic with spectra offered as fast as
taken come from the throughput acceptance run (`make accept-part`), which
stops at a checkpoint after each window of 1,024 periods. Three of its four
windows have run, on the tree before the peak finder's threshold change, the
off-chip engine's halt rule, the injector's input register, the ring writer's
lead rule and the pipelined gap RAM of the trial unit. The first two windows
report the figures below, the third was fed whole but its figures come with
the fourth, and no record had differed from the model when the run stopped at
its checkpoint (317 records taken, 215 of them already produced by the model
and equal). The fourth window and the final checks have not run. The real-rate figures of `accept_realtime` come from a
shortened run on the tree before the injector and the row-statistics rules,
and none of the 32-beam runs is the specified acceptance run. The four-beam full-size search ran to its end
on the tree with the cluster unit's count of blocks in flight, before the
scheduler, reader and fill engine changes that followed, with every record and ring byte
equal to the model. The 2,000-pulse surveys of each sky ran on the model only, the
clear sky in 12 parts merged into one score, on the current row rules (a
quantile scale with disturbed and gapped blocks kept out of its update).
The clear sky ran again with the ring code rounding ties to the even level,
and the dense sky only before that change. The RTL step of
`make fidelity-full` ran before that change, and every record equalled the
model, but its 3,600 periods hold only six pulses, all at low DM. No survey
has run since the plane code took the same tie rule. The FDMT rows come from the FDMT testbench alone, which holds the
engines and the memory manager but no front end and no back end. They ran
on the tree before the off-chip iteration buffer gained its request register
and the on-chip buffers their write registers, which the small-configuration
tests show leave the block rate unchanged.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| work per period, spectra offered as fast as taken, 32 beams | at most 30,720 cycles over any 1,024 periods | 22,403 and 22,592 cycles a period over the first two windows of 1,024 periods | `make accept-part` (`accept_throughput`, three calls) |
| memory traffic and mean read burst over the same windows, as bytes per period at the real rate | under 24 GB/s, at least 8 beats | 16.11 and 17.28 GB/s, 12.14 and 11.79 beats | `make accept-part` (`accept_throughput`, three calls) |
| input FIFO high-water mark at the real rate, 32 beams, 72 periods | no overflow (4,096 entries) | 1,500 | `make accept` (`accept_realtime`) |
| memory traffic and mean read burst at the real rate, 32 beams | under 24 GB/s, at least 8 beats | 6.78 GB/s, 14.96 beats (start-up, before pass 2 reports) | `make accept` (`accept_realtime`) |
| records and memory bytes of an acceptance test stopped at a checkpoint and resumed, small harness | equal to an unbroken run | equal: `accept_throughput` over 3,136 periods (38 records, 2,143,760 bytes of memory image) and `accept_realtime` over 2,112 periods (18 records), each stopped after 1,088 periods | `make test` (`checkpoint_accept_throughput`) |
| input stall and FIFO level after a 1,000-sample gap in every beam, 32 beams, 8 periods at the real rate (search off) | no stall, level at most 512 entries at every period end | no stall, level 0 at every period end, high-water mark 2,628 from the two bursts of 32 packets that open the test | `make accept` (`accept_common_gap_realtime`) |
| input stall and FIFO high-water mark after a 1,000-sample gap and then two 4-sample gaps in every beam while the fills run, 32 beams, 28 periods at the real rate (search off) | no stall, high-water mark at most 3,700 | no stall, high-water mark 2,628 (from the two bursts of 32 packets that open the test), level 0 at every period end | `make accept` (`accept_gap_wait_realtime`) |
| input stall and FIFO after a 1,000-sample outage and then a single lost spectrum in each of the next three periods in every beam, 32 beams, 10 periods at the real rate (search off) | no stall, level 0 at every period end, high-water mark at most 2,144 after the two opening bursts | no stall, level 0 at every period end after the opening, high-water mark 1,517 after the opening bursts (2,628 over them), ring bytes and counters equal to the model | `make accept` (`accept_gap_flap_realtime`) |
| the same with every pass on, as at reset | as above | no stall, level 0 at every period end after the opening, high-water mark 1,517 after the opening bursts, front end idle 592,370 cycles after the last spectrum, search idle 22.9 million cycles after that with 1,792 blocks, ring bytes and counters equal to the model, on the ring writer before its lead rule | `make accept` (`accept_gap_flap_realtime`, `+search=1`) |
| the same with five single losses, 12 periods (search off) | as above | no stall, level 0 at every period end after the opening, high-water mark 1,517 after the opening bursts, ring bytes and counters equal to the model | `make accept` (`accept_gap_flap_five_realtime`) |
| FDMT busy cycles per period at 32 beams with every ring wrapped, each stage (32 pass-0, 16 pass-1, 8 pass-2 blocks per 32 periods) | under 30,720 | off-chip 13,455, on-chip 13,411, reader 7,551, over 128 paced periods | `make fdmt-full` (`load`) |
| FDMT memory traffic at 32 beams with every ring wrapped, and its mean read burst | under 24 GB/s with every client, at least 8 beats | 12.40 GB/s (8.20 read, 4.20 written; by pass 8.38, 2.68 and 1.34), 10.27 beats | `make fdmt-full` (`load`) |
| pulses reaching 80 % of the ideal, four beams at full size, S/N 12 and up, reset front-end setting (zero-DM on), model, current row rules, pulses spaced so that none overlap (clear sky) | at least 95 % of 2,000 | 94.5 % (1,890 of 2,000), by pass 90.4 %, 99.1 % and 98.3 %, 98.5 % at 70 %, missed | `bash dv/fidelity/run_fidelity.sh --config=full4 --pulses=2000 --part=K/12` for K = 0 to 11, then `python3 dv/fidelity/merge_survey.py STEM --parts=12` |
| the same on the dense sky of earlier runs, a robustness figure | at least 95 % of 2,000 | 85.2 % (1,705 of 2,000), by pass 85.0 %, 96.4 % and 72.9 %, 97.2 % at 70 %, missed | `bash dv/fidelity/run_fidelity.sh --config=full4 --sky=dense --pulses=2000` |
| pulses reaching 80 % of the ideal, four beams at full size, RTL, first 3,600 periods of the dense sky (6 pulses, sweeps of 36 to 52 samples), reset front-end setting | at least 95 % | 0 % (0 of 6, ratios 0 to 0.76), missed, with 56 records, 784 blocks and 22,626,304 ring bytes equal to the model | `make fidelity-full FIDELITY_STEPS=rtl` |
| row scale at each pulse's row within 3 % of its value without pulses, dense sky, 2,000 pulses | every pulse | 1,175 of 2,000 (medians per pass 1.000, 1.006 and 1.072), missed | `python3 dv/fidelity/compare_scale.py` on the dense survey and its `--gain=0` run |
| row scale within 10 % of its settled value after a step of the noise, to twice and to half | 96 and 48 blocks (*Back-end rules*) | 71 and 32 blocks | `make test` (`be_model`) |
| noise candidates and detections after a 1,024-sample gap, and the pulse after it, four beams at full size, model, one beam and then every beam gapped | at most the Gaussian count allows (0), pulse at 80 % of the ideal | 0 and 0, pulses at 0.88 to 0.97 of the ideal | `make fidelity-full FIDELITY_STEPS=gap` |
| pulses reaching 80 % of the ideal, four beams at full size, 16 pulses, RTL | at least 95 % | 75 % (12 of 16), missed, on the tree with the block count of the cluster unit, before the scheduler, reader and fill engine changes | `make top-full4` (`full_search`) |
| the same 16 pulses on the model, with its own noise | at least 95 % | 62.5 % (10 of 16), 87.5 % (14 of 16) with 16 sub-bands a channel, missed | `bash dv/fidelity/run_fidelity.sh --config=full4 --plan=full_search` (`--subbands=16`) |
| trigger latency, four beams at full size, input paced at 2,400 cycles a period | at most 512 periods | worst 434, mean 386.7 over 15 pulses, one pulse (S/N 12.1) without a trigger, in the same run as the 12 of 16 above | `make top-full4` (`full_search`) |
