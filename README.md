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
counters with the model. The 32-beam acceptance run has not been run at its
specified length (see below). The known issues are in `doc/known_issues.rst`.

The specification is in `doc/`: `interface.rst` (ports, packets, records,
registers, memory map, resets, concurrent requests), `frontend.rst`
(front-end arithmetic), `fdmt.rst` (FDMT formulation, tables, rounding bound,
SRAM budget), `backend.rst` (back-end rules), `memory_manager.rst`,
`fdmt_engines.rst` and `backend_units.rst` (microarchitecture),
`verification.rst` (testbenches, test plan, proofs and mutants),
`ring_protocol.rst` (the Murphi model of the ring protocol),
`design_review.rst` and `known_issues.rst`. Software sees the registers through `sw/mfrb_regs.h`.

## Configurations

The file list selects the configuration: `rtl/full.f` is the product (32
beams, 1,024 channels, 2,048 delays a pass) and `rtl/small.f` the one the
tests run (4 beams, 64 channels, 128 delays a pass). `rtl/full4.f` is a test
configuration with the full channel and delay counts and 4 beams. `rtl/chk.f`
adds the bound checkers.

## Running the checks

Every check runs from the repository root on a machine with Verilator 5,
slang, Yosys with read_slang, SymbiYosys and Python 3 with NumPy and pytest. The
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
| `make fidelity-full` | runs the detection-fidelity survey of 2,000 pulses at full size on the model, the model through a 1,024-sample gap in one beam and in every beam, then the RTL over the first 3,600 periods of the survey (hours, `FIDELITY_PARTS=N` splits each model survey over N processes) |
| `make synth UNIT=mfrb_rfi CONFIG=full` | synthesizes, places and times one unit at the slow corner with the OpenROAD flow in `$FLOW_HOME` |
| `make pnr UNIT=mfrb_out CONFIG=full` | routes the same unit, times it at the slow and fast corners and fails on negative slack, a router DRC violation or an unrouted net |
| `make top-sta STA_PARENT=mfrb_top CONFIG=full` | maps the own logic of a parent and of every parent below it, and times it at both corners with the routed abstracts of the leaf units |
| `make share-check` | searches every unit, every part of a unit laid out by sub-module and the own logic of every parent (with its units or parts as black boxes) for paths between ports in the small configuration, and fails where the arrival shares of `syn/constraint.sdc` leave less than 10 % of the period across a unit or part, less than 5 % across a parent's logic, a later share at the driving end of a plain wire, or a row that names no port (about a minute) |
| `make gate-netlist` | synthesizes the small-configuration top to ASAP7 cells with Yosys, keeping its hierarchy, its RAM macros and the wrappers' flop arrays as black boxes |
| `make gate-sim` | runs one top-level test (`GATE_TEST`, `fe_normal` by default) on that netlist in the Verilator harness, or on the RTL top with the netlists of the units named in `GATE_UNITS` |
| `make gate-reset` | starts that netlist from X in Icarus Verilog and checks that every control output is known through a reset, traffic and a second reset, or does so for each unit named in `GATE_UNITS` |

Continuous integration runs `bash .ci/run`, which installs what is missing
(ccache among it) and runs `make test COVERAGE=1`, `make lint`, `make share-check`, `make formal`,
`make elab-small`, `make elab-full` and `make mutants` beside each other, with the
job counts sized from `nproc`. Below 8 cores lint, the share check, the small
elaboration and the proofs run one after another. The mutants start when lint ends, and the full
elaboration waits for the proofs, the small elaboration and the full4 FDMT test
so that it never runs beside another large job. When the tests end,
`make coverage-report` judges the coverage that they left. The script prints
each stage's begin, end, wall time and CPU seconds, and `make test` prints
the CPU seconds of every group beside its wall time, with a note on the group
that built a testbench which other groups share. The run has every mutant row
of the table.
`make fdmt-full`, `make top-full4`, `make fidelity-full`, `make accept`,
`make accept-part`, `make model`, `make synth`, `make pnr` and the three gate-level targets run outside CI.
`make gate-netlist` keeps every RAM macro and every wrapper's flop array as a
black box. On the present RTL it took 21 minutes at 2.34 GB, for 1.86 million
cells, 486 macros and 56 arrays. Neither simulator holds a netlist of this size
within 8 GiB, so `make gate-sim` and `make gate-reset` run on unit netlists cut
from it (`GATE_UNITS=...`, see the verification document, section Gate-level
checks). On this netlist `fe_normal` passes with the netlists of 13 of the 15
units in place of their RTL, one group of units at a time, and with `u_trial`
part by part. Of `u_fdmt` only the scheduler, the reader and five parts of the
on-chip engine (25 % of its cells) have run in the harness. The reset check,
which looks at every bit of the valid, ready, done and err outputs and at the
valid fields of struct ports, passes on every unit alone and on `u_fdmt` part
by part (24 instances) on the same netlist. The last run of `.ci/run`, on a fresh clone of the present tree, passed in
2,628 s (44 minutes) on a machine of 8 cores whose CI processes were held to 6
of them (so `nproc` gave 6), beside a layout on two cores. Its 175 test groups
ran in 2,621 s (9,689 CPU seconds) with one failure, the listed
`fe_gap_queue_all`, coverage met its targets (83 files, 40 of 40 test plan
cover points), every proof and all 36 mutant rows passed (1,800 CPU seconds),
and lint, the share check and both elaborations passed. The run used about
12,230 CPU seconds in all. The run before it, held to two cores (`taskset`,
so `nproc` gave 2) on the tree before the last 13 groups moved to the normal
harness, passed in 6,567 s (109 minutes) with 10,454 CPU seconds of tests, so
a two-core run fits within the 120 minutes allowed with little margin (see
the known issues).

Timed one at a time with `make test COVERAGE=1 JOBS=1` on the shared machine
(load 9 to 12 on 8 cores), the coverage build of the top-level harness
simulated 4,900 to 5,600 cycles a CPU second and the normal build 8,000 to
9,400, and the two builds took 242 and about 137 CPU seconds on one job.
`search_gap_one` and `search_gap_all` now feed 2,048 samples after the gap in
place of 4,096, and `search_gap_one` and `seq_wrap_inject`, whose coverage
other counted groups contain, run on the normal harness. That took
`search_gap_one` from 420 to 202 CPU seconds, `search_gap_all` from 357 to 234
and `seq_wrap_inject` from 203 to 114.

The long top-level groups (100 CPU seconds or more with coverage) whose points
other counted groups also hit now run on the normal harness as well:
`bank_wrap_search_reset`, `bank_wrap_commit`, `bank_wrap_no_free`,
`search_gap_all`, `search_gap_queue`, `search_storm_flood`, `search_normal`,
`fe_gaps`, `uc_cutout_slot_wrap`, `uc_gap_passes_off`, `uc_restart_backward`,
`uc_cutout_old_epoch` and `uc_cutout_restart_forward`. `dv/cov/skip.txt` names,
for each, counted groups that hit its points. `make coverage-report` on the
last CI run's data without these 13 groups gives the same table and the same 40
of 40 test plan cover points. In that run they took 2,641 CPU seconds, and one
at a time on the normal harness (`make test JOBS=1`) they passed in 1,578 CPU
seconds plus 208 for the harness build. Taking 40 % of their CPU time as the
saving, a CI run needs about 12,240 CPU seconds, and the last run measured
about 12,230.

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
| lines and branches covered, every RTL file | 90 % each | 99.2 % and 98.9 % overall (8,102 of 8,166 lines, 3,624 of 3,666 branches) over the 153 counted groups of the last CI run and over the 140 of them that stay counted, every file at 90 % or more, no exclusion of the full-size arms | `make coverage` |
| test plan cover points hit | 40 of 40 | 40 of 40 over the same groups | `make coverage` (in `.ci/run`) |

### Timing

Each unit is synthesized and placed alone with the stock OpenROAD flow from one
`syn/config.mk` and `syn/constraint.sdc` and timed at the slow corner after
placement (600 MHz, data pins only, because resets are unbuffered). Cells
include RAM macros and leave out well taps. A unit past 40,000 cells is placed
whole where the flow can place it, at the four-beam size (`CONFIG=full4`)
where its ring-state ports or tables scale with the beams, or sub-module by
sub-module. The target is no negative slack.

Because units are laid out one by one, the port delays of `syn/constraint.sdc`
stand for the paths between units. The period is 1,666.67 ps. Every net
between two units has one arrival share of the period, 40 % unless the file
lists it. The driving unit must deliver the net by that share, and the
receiving unit takes it no earlier, so the two budgets add up to one period.
Nets on a combinational path through a unit (the ready outputs of the output
framing and the decimators, for example) have
an earlier share at that unit's input and a later one at its output. The
units laid out by sub-module (the on-chip and off-chip FDMT engines, the trial
unit, the ring writer and the cut-out unit) have shares on the nets between
their parts as well, and the parent's own logic between two parts counts as
a path through a unit. Most of these are listed by module and port, because
port names such as `busy` recur across modules, and such a row takes
precedence over a row of the port name alone. For hold,
each input is taken to hold for 20 ps after the clock, below the fast-corner
clock-to-output of a flop, and each output is held to the same 20 ps. Before
clock tree synthesis the clock is ideal, so the budgets start at the clock
port. After it they start at the unit's own flops (see `make pnr` below). The
placed rows below were measured with the earlier
budgets (input and output delays of 30 % and 5 % of a 1,667 ps period), unless
a row says otherwise.

| Unit | Placed as | Cells | Area (um2) | Worst slack | Make target |
|---|---|---|---|---|---|
| `mfrb_norm` | whole, full | 27,431 | 3,514 | +114.3 ps | `make synth UNIT=mfrb_norm CONFIG=full` |
| `mfrb_out` | whole, full | 2,095 | 268 | +256.9 ps | `make synth UNIT=mfrb_out CONFIG=full` |
| `mfrb_cq` | whole, full | 53,328 (8 macros) | 10,077 | +323.7 ps (+241.2 ps before the last rate-window change) | `make synth UNIT=mfrb_cq CONFIG=full` |
| `mfrb_rfi` | whole, full, statistics RAM on the pipelined wrapper with read selects per 32-bit slice, registered input ready and buffer word | 99,334 (140 macros) | 53,149 | +10.6 ps (was -386.8 ps, then -99.3 ps, before the changes) | `make synth UNIT=mfrb_rfi CONFIG=full` |
| `mfrb_mm` | whole, full, reorder buffer on the pipelined wrapper, registered write pull | 174,746 (117 macros) | 56,047 | -49.2 ps, missed, measured before its configuration inputs were registered and its burst heads and write data staged (was -261.1 ps before the earlier changes) | `make synth UNIT=mfrb_mm CONFIG=full` |
| `mfrb_fdmt_reader` | whole, full4 | 30,415 | 8,433 | +141.9 ps | `make synth UNIT=mfrb_fdmt_reader CONFIG=full4` |
| `mfrb_fdmt_on_iter` | sub-module, full | 11,523 | 1,412 | +353 ps | `make synth UNIT=mfrb_fdmt_on_iter CONFIG=full` |
| `mfrb_fdmt_off_code` | sub-module, full, library hold buffers, budgets before its parts' ports had shares | 41,959 | 5,045 | +433.9 ps | `make synth UNIT=mfrb_fdmt_off_code CONFIG=full` |
| `mfrb_trial_stats` | sub-module, full, statistics RAM on the pipelined wrapper with a read select per 32-bit slice | 54,230 (64 macros) | 224,138 | +52.0 ps (was -745.1 ps before the change) | `make synth UNIT=mfrb_trial_stats CONFIG=full` |
| `mfrb_trial_snr` | sub-module, full | 28,975 | 3,538 | +28.4 ps (+31.2 ps before the plane code rounded ties to the even level) | `make synth UNIT=mfrb_trial_snr CONFIG=full` |
| `mfrb_decim` | whole, full, partials on the pipelined wrapper, 5 um macro halo, 25 % utilization | 38,127 (64 macros) | 23,150 | +106.2 ps | `make synth UNIT=mfrb_decim CONFIG=full` |
| `mfrb_ingest` | whole, full, input FIFO on the pipelined wrapper in two parts, registered input ready, beam view at a share of 25 %; not placed since it moved to 50 % | 104,898 (96 macros) | 41,186 | -28.7 ps, missed, on `ing_ctrl_beam_exp` (-16.6 ps and -227.6 ps before `s_axis_tready` was registered, +61.4 ps with the earlier budgets) | `make synth UNIT=mfrb_ingest CONFIG=full` |
| `mfrb_inj` | whole, full, before its input beat and bank table were registered; the present unit is not yet placed | 62,916 (4 macros) | 9,466 | -20.5 ps, missed (+109.4 ps, 64,304 cells, with the same registers on an earlier tree) | `make synth UNIT=mfrb_inj CONFIG=full` |
| `mfrb_ring_track` | sub-module alone, full4, default parameters (pass 0), current budgets, placed, not routed | 6,370 | 803 | +121.9 ps (-41.6 ps on `trk_quiet` before its flags were registered) | `make synth UNIT=mfrb_ring_track CONFIG=full4` |
| `mfrb_cluster` | whole, full4, before its friend search and placement were registered and its table moved to the pipelined wrapper; the present unit is not yet placed | 85,520 (86 macros) | 20,132 | -1,646.5 ps, missed | `make synth UNIT=mfrb_cluster CONFIG=full4` |

The rows of `mfrb_norm`, `mfrb_out`, `mfrb_fdmt_reader` and
`mfrb_fdmt_on_iter` were placed before the shared configuration gained the
decimator halo, the pin-sized dies and the hold margin, none of which applies
to them. The `mfrb_fdmt_off_code` row was placed before
the ports between the off-chip engine's parts had shares of their own, and has
not been timed under them. Units and sub-modules without a row have no placed
figure (see the known issues).

`make pnr` runs the same flow steps as `make synth`, continues from its
placement where one exists, goes on through clock tree synthesis, routing and
extraction, and times the unit at the slow (`WC`) and fast
(`BC`) corners with the clock propagated. It repairs hold to a margin of 20 ps
before routing. `syn/pnr_report.py` reads the unit's reports and fails on a
missing report or corner, a line it cannot read, negative setup or hold
slack, a router DRC violation or an unrouted net. It also writes the unit's
timing abstract at both corners and its abstract LEF.

From clock tree synthesis on, every port is timed from a reference flop
instead of the clock port. The reference is the register clock pin whose
slow-corner arrival is nearest the mean over all of the unit's register clock
pins (as `all_registers -clock_pins` gives them). `syn/repair_hook.tcl` picks it before the
timing repair after clock tree synthesis and again after global routing, and
`syn/route_sta.tcl` picks it once more on the extracted parasitics. The port
delays then name that clock pin with `-reference_pin`, so each budget starts
at the pin's own arrival at each corner, early or late as the check needs.
A latency on a virtual clock would instead hold one value for both corners,
and the flow's repair steps fix setup and hold at both corners in one pass,
so the fast-corner hold repair would see the slow-corner insertion or the
reverse. The mean is used because it splits the unit's own skew evenly. A
flop clocked later than the reference loses setup on its outputs and needs
hold buffers on its inputs, and an earlier one needs hold buffers on outputs
driven straight from it. `syn/pnr_report.py` prints the reference arrival at
each corner and fails when it is missing.

`make top-sta STA_PARENT=parent` times the unit boundaries of a parent, setup
at the slow corner and hold at the fast one, with the clock propagated. The
parent's own logic is mapped to cells together with the own logic of every
parent below it, so only the leaf units are black boxes, and each leaf is
read as its routed abstract. A leaf is a unit or part that `make pnr` lays
out. A unit laid out by sub-module is not a leaf and needs no abstract, so a
path that crosses its boundary (for example `dec_rw_valid` from `mfrb_decim`
into the packers of `mfrb_ring_writer`) is timed between the two leaf
abstracts like any other path. You can time a lower parent on its own as
well, with its ports at their shares.

| Parent | Leaves read as abstracts | Mapped with the parent's own logic |
|---|---|---|
| `mfrb_top` | 38: the 11 top-level units laid out whole and the leaves of the parents below | `mfrb_fdmt`, `mfrb_fdmt_on`, `mfrb_fdmt_off`, `mfrb_trial`, `mfrb_ring_writer`, reset synchronizer |
| `mfrb_fdmt` | 17: `_sched`, `_reader` and the parts of `_on` and `_off` | `mfrb_fdmt_on`, `mfrb_fdmt_off` |
| `mfrb_fdmt_on` | `_inbuf`, `_iter`, `_init`, `_lanes`, `_hist`, `_buf`, `_out` | |
| `mfrb_fdmt_off` | `_slot`, `_iter`, `_lanes`, `_buf`, `_code`, `_write`, `_ring`, `_prefetch` | output FIFO |
| `mfrb_trial` | `_ctx`, `_fetch`, `_stats`, `_snr`, `_wr`, `_box`, `_peak` | row FIFO, detection FIFO |
| `mfrb_ring_writer` | `mfrb_ring_pack`, `_fill`, `_issue` | ring trackers (`mfrb_ring_track`) |

The check runs in four steps and prints its progress:

1. It looks up the abstracts of every leaf that `make pnr` leaves in the
   leaf's reports folder (`abstract_WC.lib`, `abstract_BC.lib` and the
   abstract LEF named after the unit). It fails before anything is mapped
   and names every leaf that lacks one of them at either corner, and every
   leaf whose timing abstract has no clock insertion figure (below).
2. Yosys maps the glue (the own logic of the parents) to the typical-corner
   cells.
3. OpenROAD buffers the glue's wide nets at the slow corner without placement
   (`repair_design -pre_placement`). The glue is never laid out, and without
   buffering its synchronized reset and wide selects miss by tens of
   nanoseconds. This step links the leaves through their abstract LEFs.
4. OpenSTA times the buffered glue with the leaf abstracts at each corner and
   fails on negative slack. The worst paths go to
   `build/top_sta/<parent>-<config>/paths_<corner>.rpt`.

A part is laid out with its default parameters, so its one abstract stands
for every instance of it. The three packers differ only in their pass number
and are timed with the abstract of pass 0. The trackers differ in position
width by pass, so they are mapped with the ring writer's logic instead. The
parents' FIFOs tile their RAMs onto the same macros as the unit layouts.

An abstract's arcs are measured from its clock pin and contain the unit's own
routed clock tree. `syn/route_sta.tcl` writes the early and late clock arrival
at the reference flop into the library comment of each corner's abstract (for
`mfrb_out` at the fast corner, `clock insertion early 57.91 late 62.00 ps`).
The check places every leaf's clock pin that much ahead of the parent's clock
port, the late figure for setup and the early one for hold, and clocks the
glue's flops at the port. This models a top-level clock tree that clocks
every leaf's reference flop and every flop of the glue at the same time,
which is how that tree must be balanced. Each leaf's clock pin gets a
generated clock of its own whose source latency is minus the insertion. No
clock uncertainty is added, because no top-level clock tree has been built to
give a figure.

Hold between units rests on the 20 ps on both sides of a net. The receiving
unit takes every input to hold for 20 ps after its reference flop's clock, and
the driving unit's own hold check keeps every output from changing earlier
than 20 ps after its reference flop's clock, at both corners. Both reference
flops are clocked together in the assembled block, so a unit's input minimum
delay never exceeds what the driving unit's fastest flop-to-port path gives.
In the re-timed units below, the fastest output changes 53.0 to 60.8 ps after
the reference flop's clock at the fast corner.

| Unit | Routed as | Cells | Area (um2) | Setup slack, slow and fast | Hold slack, slow and fast | DRC violations | Unrouted nets | Make target |
|---|---|---|---|---|---|---|---|---|
| `mfrb_norm` | whole, full | 30,946 | 3,844 | +64.6 ps, +231.6 ps | +81.3 ps, +35.0 ps | 0 | 0 | `make pnr UNIT=mfrb_norm CONFIG=full` |
| `mfrb_out` | whole, full | 3,610 | 383 | +67.3 ps, +209.9 ps | +35.1 ps, +24.3 ps | 0 | 0 | `make pnr UNIT=mfrb_out CONFIG=full` |
| `mfrb_out` | whole, full, present clock rule | 2,125 | 275 | +78.6 ps, +212.2 ps | +25.3 ps, +19.0 ps | 0 | 0 | `make pnr UNIT=mfrb_out CONFIG=full` |
| `mfrb_fdmt_on_iter` | sub-module, full | 12,262 | 1,501 | +106.9 ps, +278.6 ps | +83.6 ps, +38.4 ps | 0 | 0 | `make pnr UNIT=mfrb_fdmt_on_iter CONFIG=full` |
| `mfrb_ring_pack` | sub-module, full, present clock rule | 16,178 (13 macros) | 3,586 | +96.4 ps, +229.2 ps | +38.5 ps, +23.8 ps | 0 | 0 | `make pnr UNIT=mfrb_ring_pack CONFIG=full` |
| `mfrb_ring_fill` | sub-module, full, present clock rule | 20,164 | 1,746 | +21.6 ps, +249.2 ps | +36.4 ps, +29.9 ps | 0 | 0 | `make pnr UNIT=mfrb_ring_fill CONFIG=full` |
| `mfrb_norm` | whole, full, present clock rule | 27,760 | 3,612 | +103.3 ps, +324.4 ps | +44.0 ps, +26.8 ps | 0 | 0 | `make pnr UNIT=mfrb_norm CONFIG=full` |
| `mfrb_fdmt_on_iter` | sub-module, full, present clock rule | 11,820 | 1,470 | +209.5 ps, +369.0 ps | +35.3 ps, +25.2 ps | 0 | 0 | `make pnr UNIT=mfrb_fdmt_on_iter CONFIG=full` |
| `mfrb_fdmt_reader` | whole, full4 | 45,063 (16 macros) | 9,682 | -45.5 ps, +196.2 ps, missed | +72.6 ps, +17.0 ps | 0 | 0 | `make pnr UNIT=mfrb_fdmt_reader CONFIG=full4` |
| `mfrb_trial_fetch` | sub-module, full, present clock rule | 10,924 (16 macros) | 4,914 | +20.5 ps, +331.3 ps | +35.7 ps, +23.6 ps | 0 | 0 | `make pnr UNIT=mfrb_trial_fetch CONFIG=full` |
| `mfrb_fdmt_off_slot` | sub-module, full, present clock rule | 6,740 | 1,015 | +106.9 ps, +385.9 ps | +20.1 ps, +24.0 ps | 0 | 0 | `make pnr UNIT=mfrb_fdmt_off_slot CONFIG=full` |
| `mfrb_trial_wr` | sub-module, full, present clock rule | 13,908 | 2,150 | +113.1 ps, +399.8 ps | +32.3 ps, +25.2 ps | 0 | 0 | `make pnr UNIT=mfrb_trial_wr CONFIG=full` |
| `mfrb_trial_peak` | sub-module, full, present clock rule | 19,483 | 2,307 | -68.2 ps, +391.9 ps, missed | +28.2 ps, +21.7 ps | 0 | 0 | `make pnr UNIT=mfrb_trial_peak CONFIG=full` |

Routed cells include the clock tree and hold buffers. The rows marked with
the present clock rule were routed from synthesis under it and under the
present budgets, on two cores beside other jobs (`mfrb_norm` in about 2 hours
37 minutes, `mfrb_fdmt_on_iter` in about 80 minutes, `mfrb_trial_fetch` in about 33
minutes, 25 of them in detailed routing at a peak of 5.8 GB). The `mfrb_ring_pack`
row predates the overflow gap queue, which changed the packer's gap handling
and ports, so it does not stand for the present packer. The other rows of
`mfrb_norm` and `mfrb_out` were routed with the earlier budgets except for the halt net,
then at a share of 25 % (now 20 %, which only adds slack to their inputs),
and `mfrb_norm` before the repair allowance of `syn/repair_hook.tcl`, which it
did not need. `mfrb_fdmt_on_iter` was routed while its sequencer's nets had
shares of 25 % and 55 % (now 30 % and 60 %) and before the engine's idle
flags had shares of their own. The other rows were routed with the current
budgets. Every row not marked with the present clock rule was routed under the earlier clock rule, with the port budgets measured from the clock port, so hold repair
padded each registered input for the whole clock insertion (1,485 buffers in
`mfrb_out`, 2,095 cells before). Routing took about 30 minutes for
`mfrb_out`, 50 for `mfrb_norm` and 45 for `mfrb_fdmt_on_iter`. The placed
rows of the first table are not affected, because the clock is ideal until
clock tree synthesis.

The rows from `mfrb_fdmt_off_slot` on were routed one at a time on two cores,
beside simulations of the full-size top. The times below are those of the
row's `make pnr`, and the peak memory is that of its detailed routing.

| Unit | Whole run | Detailed routing | Peak memory |
|---|---|---|---|
| `mfrb_fdmt_off_slot` | 18 min | 13 min | 3.1 GB |
| `mfrb_trial_wr` | 33 min | 23 min | 5.2 GB |
| `mfrb_trial_peak` | 47 min | 28 min | 6.1 GB |

`mfrb_trial_peak` misses by 68.2 ps at the slow corner from the context tag
of `box_peak_info` to the first key register (`key_s1`). The tag arrives at
the default share of 40 %, selects the context's bank table and thresholds,
and the threshold of each sample then goes into the SNR compare and the first
key maximum, 23 cells in all. The box stage drives `box_peak_info` straight
from its last info register, so a share of 25 % at both ends of the net would
give the path about 250 ps. The other mend is to select the thresholds one
cycle earlier and register them beside the SNR, which keeps the port at its
share.

The second `mfrb_out` row is a layout from synthesis under the present rule,
run on one core beside other jobs. Its hold repair inserted one buffer after
clock tree synthesis (on the reset input) and none after global routing, and
the whole run took 11 minutes, 8 of them in detailed routing at 1.2 GB. The
reference flop's clock arrived at 111.4 to 120.5 ps at the slow corner and
57.6 to 61.8 ps at the fast one.

The routed databases were timed again under the present rule without a new
layout (`syn/route_sta.tcl` with the shares of `syn/constraint.sdc` and the
reference flop, against the same shares from the clock port). The columns
from the clock port use the present shares, so they can differ from the routed
table above. The `mfrb_decim` row is its database after clock tree synthesis and repair, from
the run that was stopped, with placement parasitics.

| Unit | Reference clock arrival, slow and fast | Setup slack, slow and fast, from the clock port | Setup slack, slow and fast, from the reference | Hold slack, slow and fast, from the clock port | Hold slack, slow and fast, from the reference | Fastest output after the reference, fast corner |
|---|---|---|---|---|---|---|
| `mfrb_out` | 112.4 to 121.4 ps, 57.9 to 62.0 ps | +67.3 ps, +209.9 ps | +67.3 ps, +209.9 ps | +35.1 ps, +24.3 ps | +103.3 ps, +38.8 ps | 58.8 ps |
| `mfrb_norm` | 177.1 to 190.0 ps, 107.7 to 116.0 ps | +64.6 ps, +231.6 ps | -103.5 ps, +347.7 ps | +81.3 ps, +35.0 ps | +81.3 ps, +33.0 ps | 53.0 ps |
| `mfrb_fdmt_on_iter` | 126.2 to 140.1 ps, 69.8 to 77.2 ps | +97.9 ps, +325.0 ps | +106.9 ps, +325.0 ps | +83.6 ps, +38.4 ps | +83.6 ps, +36.7 ps | 56.7 ps |
| `mfrb_ring_pack` | 208.6 to 222.3 ps, 123.0 to 131.3 ps | -29.1 ps, +70.9 ps | -200.6 ps, +70.9 ps | +97.3 ps, +18.8 ps | +97.1 ps, +18.8 ps | 55.4 ps |
| `mfrb_decim` | 288.1 to 299.5 ps, 158.0 to 164.1 ps | -846.8 ps, +49.9 ps | -1,146.3 ps, +49.9 ps | +76.0 ps, +38.4 ps | +76.0 ps, +38.4 ps | 60.8 ps |

The reference arrival is the early and the late figure at each corner. The
new setup misses of `mfrb_norm`, `mfrb_ring_pack` and `mfrb_decim` lie on
inputs that still carry the hold buffers of the earlier rule (11 buffers and
about 320 ps on `dec_nrm_ready` into the output ring of `mfrb_norm`, 10
buffers and about 280 ps on `iss_pack_pop` into the FIFO stage of
`mfrb_ring_pack`). Timed from the reference, such inputs have hold slack to
spare (at least +201.5 ps at the fast corner on the registered inputs of
`mfrb_decim`), so a new layout will not insert those buffers. The worst output of
`mfrb_ring_pack` (`pack_iss_valid`, -29.1 ps) is fed from an input and does
not move. In `mfrb_decim`, `dec_ctrl_idle` arrives 689.8 ps after the clock
port, -23.1 ps from the clock port and +276.3 ps from the reference.

`mfrb_ring_pack` missed on the path from `wr_pack_drop` to `pack_iss_valid`,
which the share table then gave 10 % of the period, because the ring writer's
chain from the issue stage's busy flag to the trackers crossed four parts in
one cycle. The handshake between the ring writer's parts is now registered,
and the trackers' quiet flag and gap room reach the packers at 15 % and 20 %.
Both parts were then laid out from synthesis under the present rule on two and
three cores beside other jobs and pass (70 minutes for `mfrb_ring_fill`, 53 of
them in detailed routing at 10.6 GB, and 33 minutes for `mfrb_ring_pack`).
`mfrb_ring_issue` has not been laid out. `mfrb_fdmt_reader` (four-beam size) misses by 45.5 ps at the
slow corner on the memory configuration (`ctrl_all_mem_cfg`, then at 55 %)
into the request address register, a path that carries 14 hold buffers of the
earlier rule (about 450 ps). The base addresses that the reader takes leave
the control unit straight from its registers and now have a share of 25 %
(all but the lowest byte of the bus, `cutout_release`, which keeps 55 %). The
reader has not been laid out again with that share. Its detailed routing took 91 minutes on two cores and
14.8 GB. Three more units ran with the current budgets and did not finish.
`mfrb_decim` was
stopped after clock tree synthesis at -442.7 ps of setup slack on
`dec_ctrl_idle` and -346.0 ps of hold slack on the input beat into the
pass-0 FIFO, and an earlier run, with `dec_rw_beat` at a share of 30 %,
stood at -348.8 ps on that output during repair after global routing. It and
the reader ran under the earlier rule, which took their clock insertion (395 ps and
715 ps at the slow corner) off every output share and padded every registered
input for hold by it. `mfrb_fdmt_off_code`, with the
library's hold cells, passed global routing with no overflow but had -23.9 ps
of setup slack on an input word register after it, and `mfrb_ring_fill`, on a
die sized for its 5,936 pins, had -226.1 ps on `fill_iss_valid` (then 45 %
and combinational, now a flop). Both
were stopped for time in detailed routing, `mfrb_fdmt_off_code` with 1,878
violations left after its second iteration. `mfrb_ingest` misses after
placement (table above), so it was not routed. `mfrb_fdmt_off_iter` (22,567
cells after global routing, with no overflow) was stopped for memory in its
first detailed-routing iteration, at 7.1 GB after 41 minutes, with 17,115
violations at 80 % of that iteration. `mfrb_ctrl`, on its die sized for
16,425 pins, was stopped for time during clock tree synthesis after 70 minutes
on two cores, at no more than 1.1 GB. Its global placement took 17 minutes,
the repair after it 23 and detailed placement 18, and its worst setup slack
after detailed placement, with the clock still ideal, was -8.1 ps. No other
unit has been routed with the current budgets.

### 32-beam and full-size runs

The work per period and the memory traffic with spectra offered as fast as
taken come from one window of 1,024 periods after 64 periods of warm-up, on
the tree before the ring writer's handshake was registered and its second
pending gap was added. That run fed 1,088 of the 4,096 periods of the
specified acceptance run, and its 68 records and 62,390,272 ring bytes
equalled the model. The real-rate figures of `accept_realtime` come from a
shortened run on the tree before the injector and the row-statistics rules,
and none of the 32-beam runs is the specified acceptance run. The four-beam full-size search ran with the earlier
reset channel mean weight of 1/64 and before its stimulus waited out the row
warm-up. The 2,000-pulse surveys of each sky ran on the model only, the
clear sky in 12 parts merged into one score, on the current row rules (a
quantile scale with disturbed and gapped blocks kept out of its update).
The clear sky ran again with the ring code rounding ties to the even level,
and the dense sky only before that change. The RTL step of
`make fidelity-full` ran before that change, and every record equalled the
model, but its 3,600 periods hold only six pulses, all at low DM. The FDMT rows come from the FDMT testbench alone, which holds the
engines and the memory manager but no front end and no back end. They ran
on the tree before the off-chip iteration buffer gained its request register
and the on-chip buffers their write registers, which the small-configuration
tests show leave the block rate unchanged.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| work per period, spectra offered as fast as taken, 32 beams | at most 30,720 cycles over 1,024 periods | 22,397 cycles over 1,024 periods after 64 of warm-up | `make accept` (`accept_throughput`, `+warmup=64 +window=1024 +windows=1`) |
| memory traffic and mean read burst over the same 1,024 periods, as bytes per period at the real rate | under 24 GB/s, at least 8 beats | 15.66 GB/s (9,245 read and 6,415 written beats a period), 12.14 beats | `make accept` (`accept_throughput`, `+warmup=64 +window=1024 +windows=1`) |
| input FIFO high-water mark at the real rate, 32 beams, 72 periods | no overflow (4,096 entries) | 1,500 | `make accept` (`accept_realtime`) |
| memory traffic and mean read burst at the real rate, 32 beams | under 24 GB/s, at least 8 beats | 6.78 GB/s, 14.96 beats (start-up, before pass 2 reports) | `make accept` (`accept_realtime`) |
| records and memory bytes of an acceptance test stopped at a checkpoint and resumed, small harness | equal to an unbroken run | equal: `accept_throughput` over 3,136 periods (38 records, 2,143,760 bytes of memory image) and `accept_realtime` over 2,112 periods (18 records), each stopped after 1,088 periods | `make test` (`checkpoint_accept_throughput`) |
| input stall and FIFO level after a 1,000-sample gap in every beam, 32 beams, 8 periods at the real rate (search off) | no stall, level at most 512 entries at every period end | no stall, level 0 at every period end, high-water mark 2,628 from the two bursts of 32 packets that open the test | `make accept` (`accept_common_gap_realtime`) |
| input stall and FIFO high-water mark after a 1,000-sample gap and then two 4-sample gaps in every beam while the fills run, 32 beams, 28 periods at the real rate (search off) | no stall, high-water mark at most 3,700 | no stall, high-water mark 2,628 (from the two bursts of 32 packets that open the test), level 0 at every period end | `make accept` (`accept_gap_wait_realtime`) |
| input stall and FIFO after a 1,000-sample outage and then a single lost spectrum in each of the next three periods in every beam, 32 beams, 10 periods at the real rate (search off) | no stall, level 0 at every period end, high-water mark at most 2,144 after the two opening bursts | no stall, level 0 at every period end after the opening, high-water mark 1,517 after the opening bursts (2,628 over them), ring bytes and counters equal to the model | `make accept` (`accept_gap_flap_realtime`) |
| the same with every pass on, as at reset | as above | no stall, level 0 at every period end after the opening, high-water mark 1,517 after the opening bursts, front end idle 592,370 cycles after the last spectrum, search idle 22.9 million cycles after that with 1,792 blocks, ring bytes and counters equal to the model | `make accept` (`accept_gap_flap_realtime`, `+search=1`) |
| the same with five single losses, 12 periods (search off) | as above | no stall, level 0 at every period end after the opening, high-water mark 1,517 after the opening bursts, ring bytes and counters equal to the model | `make accept` (`accept_gap_flap_five_realtime`) |
| FDMT busy cycles per period at 32 beams with every ring wrapped, each stage (32 pass-0, 16 pass-1, 8 pass-2 blocks per 32 periods) | under 30,720 | off-chip 13,455, on-chip 13,411, reader 7,551, over 128 paced periods | `make fdmt-full` (`load`) |
| FDMT memory traffic at 32 beams with every ring wrapped, and its mean read burst | under 24 GB/s with every client, at least 8 beats | 12.40 GB/s (8.20 read, 4.20 written; by pass 8.38, 2.68 and 1.34), 10.27 beats | `make fdmt-full` (`load`) |
| pulses reaching 80 % of the ideal, four beams at full size, S/N 12 and up, reset front-end setting (zero-DM on), model, current row rules, pulses spaced so that none overlap (clear sky) | at least 95 % of 2,000 | 94.5 % (1,890 of 2,000), by pass 90.4 %, 99.1 % and 98.3 %, 98.5 % at 70 %, missed (90.5 % before the ring code rounded ties to the even level) | `bash dv/fidelity/run_fidelity.sh --config=full4 --pulses=2000 --part=K/12` for K = 0 to 11, then `python3 dv/fidelity/merge_survey.py STEM --parts=12` |
| the same on the dense sky of earlier runs, a robustness figure | at least 95 % of 2,000 | 85.2 % (1,705 of 2,000), by pass 85.0 %, 96.4 % and 72.9 %, 97.2 % at 70 %, missed | `bash dv/fidelity/run_fidelity.sh --config=full4 --sky=dense --pulses=2000` |
| the dense survey with the earlier row rules | at least 95 % | 68.5 % (1,369 of 2,000), 89.0 % at 70 % of the ideal, missed | `make fidelity-full` (model part) |
| pulses reaching 80 % of the ideal, four beams at full size, RTL, first 3,600 periods of the dense sky (6 pulses, sweeps of 36 to 52 samples), reset front-end setting | at least 95 % | 0 % (0 of 6, ratios 0 to 0.76), missed, with 56 records, 784 blocks and 22,626,304 ring bytes equal to the model | `make fidelity-full FIDELITY_STEPS=rtl` |
| row scale at each pulse's row within 3 % of its value without pulses, dense sky, 2,000 pulses | every pulse | 1,175 of 2,000 (medians per pass 1.000, 1.006 and 1.072), missed | `python3 dv/fidelity/compare_scale.py` on the dense survey and its `--gain=0` run |
| row scale within 10 % of its settled value after a step of the noise, to twice and to half | 96 and 48 blocks (*Back-end rules*) | 71 and 32 blocks | `make test` (`be_model`) |
| noise candidates and detections after a 1,024-sample gap, and the pulse after it, four beams at full size, model, one beam and then every beam gapped | at most the Gaussian count allows (0), pulse at 80 % of the ideal | 0 and 0, pulses at 0.88 to 0.97 of the ideal | `make fidelity-full FIDELITY_STEPS=gap` |
| pulses reaching 80 % of the ideal, four beams at full size, 16 pulses, RTL | at least 95 % | 6 % (1 of 16) with the row rules before the last change, 44 % (7 of 16) with the ones before them, missed; no figure on the current tree (a rerun, stopped after 5,568 of 8,600 periods, had its 25 candidate and trigger records equal to the model) | `make top-full4` (`full_search`) |
| the same 16 pulses on the model, with its own noise | at least 95 % | 62.5 % (10 of 16), 87.5 % (14 of 16) with 16 sub-bands a channel, missed | `bash dv/fidelity/run_fidelity.sh --config=full4 --plan=full_search` (`--subbands=16`) |
| trigger latency, four beams at full size, input paced at 2,400 cycles a period | at most 512 periods | worst 421, mean 323 over 15 pulses, one pulse without a trigger, with the row rules before the last change and not measured on the current tree | `make top-full4` (`full_search`) |
