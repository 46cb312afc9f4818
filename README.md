# Margaretville-FRB

Margaretville-FRB is a single-pulse transient search engine for the beam-search
ASIC of a radio survey. One instance takes 32 beams of 1,024-channel 8-bit
spectra every 64 us, cleans and normalizes them, writes them to rings in HBM,
dedisperses them with a three-pass streaming FDMT and reports candidates and
triggers. It is written in SystemVerilog for one 600 MHz clock in ASAP7.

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
                                                                  |
 m_axis 64b <-- output framing <-- resync records, triggers, candidates
```

## What works

Only the units marked as in the top level are built into `mfrb_top` and run in
its tests.

| Unit | State |
|---|---|
| ingest: header checks, sequence rules with held packets, gap fill, lag fill, packet FIFO | in the top level |
| RFI excision: statistics, masks, clipping, zero-DM, four channels a cycle | in the top level |
| normalization, decimators, ring writer with background gap fill | in the top level |
| memory manager: five clients, 64 outstanding reads, reorder buffer, write combining | in the top level, own testbench, read-tracker proof |
| control: registers, four configuration banks, commits, counters, interrupt, search reset | in the top level |
| FDMT: block scheduler, input reader, on-chip and off-chip engines | in the top level, own testbench, ring proof |
| output framing of resync records | in the top level |
| trial, clustering, candidate queue, triggers, cut-out DMA | own testbench against the back-end model, not in the top level |
| pulse injector | specified, not built |

The top level takes the FDMT rows and drops them until the back end joins, so
today the output stream carries resync records only. The known issues are in
`doc/known_issues.rst`.

The specification is in `doc/`: `interface.rst` (ports, packets, records,
registers, memory map, resets, concurrent requests), `frontend.rst`
(front-end arithmetic), `fdmt.rst` (FDMT formulation, tables, rounding bound,
SRAM budget), `backend.rst` (back-end rules), `memory_manager.rst`,
`fdmt_engines.rst` and `backend_units.rst` (microarchitecture),
`verification.rst` (testbenches and test plan), `design_review.rst` and
`known_issues.rst`. Software sees the registers through `sw/mfrb_regs.h`.

## Configurations

The file list selects the configuration: `rtl/full.f` is the product (32
beams, 1,024 channels, 2,048 delays a pass) and `rtl/small.f` the one the
tests run (4 beams, 64 channels, 128 delays a pass). `rtl/chk.f` adds the
bound checkers.

## Running the checks

Every check runs from the repository root on a machine with Verilator 5,
slang, Yosys with read_slang, SymbiYosys and Python 3 with NumPy and pytest.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, with and without the ASAP7 macro views, and with the checkers bound |
| `make elab` | Yosys reads both builds and fails on latches, loops, undriven or multiply driven nets |
| `make test` | every test group of `dv/tests/tests.list`, a few at a time, ending with `N passed, N failed` |
| `make tables` | regenerates the FDMT table packages |
| `make mutants` | runs the mutant table `dv/mutants/mutants.csv` on copies of the tree |
| `make synth UNIT=mfrb_rfi CONFIG=full` | synthesizes one unit with the OpenROAD flow in `$FLOW_HOME` |

Continuous integration runs `bash .ci/run`, which installs what is missing and
then runs `make lint elab test`.

## Measured results

Figures from the small configuration unless the row says otherwise.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| reads outstanding on the memory port | 64 | 64 | `make test` (`mm_outstanding`) |
| mean read burst, memory manager under random traffic | at least 8 beats | 14.4 beats | `make test` (`mm_bursts`) |
| mean read burst of the FDMT region at the top level | at least 8 beats | 9.73 beats | `make test` (`fdmt_top_normal`) |
| cut-out DMA share while it has work | 0.052 beats a cycle (2 GB/s) | at least 0.061 read and 0.070 write | `make test` (`mm_share`) |
| off-chip FDMT ring beats per pass-0 block | 77 read, 56 written (*FDMT formulation*) | equal on every block | `make test` (`fdmt_stream`) |
| input FIFO high-water mark, 1,000-sample gap in every beam | below 512 entries | 312 | `make test` (`fe_common_gap`) |
| FDMT history SRAM, full configuration | at most 4 MiB | 2.05 MiB | `make test` (`fdmt_ref`) |
| cell area, full configuration, after synthesis | none set | `mfrb_rfi` 46,542 um2, `mfrb_mm` 45,128 um2, `mfrb_ingest` 36,678 um2, `mfrb_ctrl` 3,822 um2, `mfrb_norm` 3,624 um2 | `make synth UNIT=... CONFIG=full` |

The 32-beam acceptance figures (per-period work, memory traffic, detection
fidelity, trigger latency) are not measured yet.
