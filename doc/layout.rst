Unit layout
===========

The block is laid out unit by unit with the stock OpenROAD flow on the ASAP7
platform, at one clock of 600 MHz (1,666.67 ps). Every unit is synthesized,
placed and routed from the same flow configuration (``syn/config.mk``) and the
same constraints (``syn/constraint.sdc``). The port delays of the constraints
stand for the paths between units, and ``make top-sta`` times the assembled
boundaries against the routed units. The measured figures are in the README,
section Timing, and what misses or has not been run is in *Known issues*,
section Timing and area.

Layout units
------------

Most units are laid out whole at the full size. A unit past 40,000 cells is
laid out whole where the flow can place and route it, at the four-beam size
(``CONFIG=full4``) where its ring state or tables grow with the beams, or part
by part. The README, section Timing, says which units are laid out in which
way. The parents below are laid out part by part, and their own logic (the
glue) is never laid out.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Parent
     - Parts laid out
     - Glue
   * - ``mfrb_top``
     - ``mfrb_ctrl``, ``mfrb_ingest``, ``mfrb_rfi``, ``mfrb_norm``,
       ``mfrb_inj``, ``mfrb_decim``, ``mfrb_cluster``, ``mfrb_cq``,
       ``mfrb_cutout``, ``mfrb_out``, and the parts of the parents below
     - reset synchronizer, per-beam bookkeeping, idle and oldest-sequence
       joins
   * - ``mfrb_fdmt``
     - ``mfrb_fdmt_sched``, ``mfrb_fdmt_reader``
     -
   * - ``mfrb_fdmt_on``
     - ``_inbuf``, ``_iter``, ``_init``, ``_lanes``, ``_hist``, ``_buf``,
       ``_out``
     -
   * - ``mfrb_fdmt_off``
     - ``_slot``, ``_iter``, ``_lanes``, ``_buf``, ``_code``, ``_write``,
       ``_ring``, ``_prefetch``
     - output FIFO
   * - ``mfrb_trial``
     - ``_ctx``, ``_fetch``, ``_stats``, ``_snr``, ``_wr``, ``_peak``
     - row FIFO, detection FIFO
   * - ``mfrb_trial_box``
     - ``mfrb_trial_box_sum``, ``mfrb_trial_box_lane`` (eight instances)
     -
   * - ``mfrb_ring_writer``
     - ``mfrb_ring_pack`` (one a pass), ``mfrb_ring_fill``,
       ``mfrb_ring_issue``
     - 96 ring trackers (``mfrb_ring_track``), three overflow gap queues
   * - ``mfrb_mm``
     - ``mfrb_mm_rd``, ``mfrb_mm_wr``
     - registered weights and halt, idle flag

The decimators are a special case. Detailed routing of the whole of
``mfrb_decim`` needs more than the 23 GB of the layout machine, so each
decimation stage (``mfrb_decim_pass``, 32 macros) is laid out on its own with
the settings of the decimators::

   make pnr UNIT=mfrb_decim_pass CONFIG=full PARAMS="OUT_PASS 2"

Running a layout
----------------

You need Yosys, Python 3 and the OpenROAD flow, with ``FLOW_HOME`` set to the
flow folder that holds its ``Makefile`` and ``platforms``. Each unit has its
own work folder, ``build/syn/<unit>-<config>``, with the parameters appended
when ``PARAMS`` is given.

``make synth UNIT=<unit> CONFIG=<config>`` synthesizes and places the unit,
then ``syn/sta.tcl`` times the placed unit at the slow corner with placement
parasitics and the clock ideal. It prints one line with the cells, macros,
area, worst setup slack and total negative slack, and writes that line and the
worst paths into the unit's reports folder
(``reports/asap7/<unit>_<config>/base``). A placed figure covers setup only.

``make pnr`` with the same arguments continues in the same work folder, from
the placement of ``make synth`` where one exists, through clock tree synthesis,
global and detailed routing and extraction. ``syn/route_sta.tcl`` then loads
the routed unit with its extracted parasitics and times it at the slow
(``WC``) and fast (``BC``) corners with the clock propagated.
``syn/pnr_report.py`` prints the figures and fails on a missing report, figure
or corner, a line it cannot read, negative setup or hold slack at either
corner, a router DRC violation or an unrouted net. The reports folder then
contains:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``route_figures.txt``
     - cells, macros, area and unrouted nets, and at each corner the worst
       setup and hold slack and the early and late clock arrival at the
       reference flop
   * - ``route_paths.rpt``
     - the worst setup and hold paths of each path group at each corner
   * - ``5_route_drc.rpt``
     - the router's DRC violations
   * - ``abstract_WC.lib``, ``abstract_BC.lib``
     - the unit's timing abstract at each corner, with the clock arrival at
       the reference flop in its library comment
   * - ``<unit>.lef``
     - the unit's abstract LEF

``make pnr`` without ``UNIT`` lays out every entry of ``PNR_LAYOUTS`` in the
Makefile, one after another (``PNR_JOBS`` runs more at once), each as its own
``make pnr UNIT=<unit> CONFIG=<config>`` with its log in ``build/pnr``. Every
entry runs whatever the others give, and the target then prints the outcome
of each and fails unless all of them passed. You can set ``PNR_LAYOUTS`` on
the command line to lay out a few entries the same way. An entry with
parameters is written ``unit:config:NAME=VALUE``.

``make synth`` without ``UNIT`` synthesizes the whole top at the full size
with the flow's synthesis step, and ``syn/synth_sta.tcl`` times the netlist at
both corners with the clock ideal and the wires taken as zero length, after
buffering its wide nets (``repair_design -pre_placement``) and repairing hold
on its directly registered inputs (``repair_timing -hold``), as the layout of
each unit does. It prints one line
with the cells, macros and buffers and each corner's worst setup and hold
slack, and fails on negative slack.

Port budgets
------------

Every net between two units has one arrival share of the period, 40 % unless
``syn/constraint.sdc`` lists it. The driving unit's output delay is the rest
of the period after the share, and the receiving unit's input delay is the
share, so the two budgets of a net add up to one period.

A net on a combinational path through a unit has an earlier share at that
unit's input and a later one at its output, and the unit has the difference
for the path. The ready outputs of the output framing (60 %) and the
decimators (55 %) are of this kind. The injector's ready leaves a flop, and
its net keeps the share of 55 %. The nets between the parts of a parent have
shares as well, and a parent's glue between two parts counts as a path
through a unit. A net that a part drives from its flops through a few
gates has 30 % (25 % for a bare flop where the next stage is long), and a net
that a part or the glue gates from such inputs in the same cycle has 60 %.

Most part ports are listed by module and port
(``mfrb_ring_pack/iss_pack_pop``), because names such as ``busy`` recur across
modules, and such an entry takes precedence over one of the port name alone.
Bits 8 and up of ``ctrl_all_mem_cfg`` hold base addresses that leave the
control unit straight from its registers, so they have 25 %, while the lowest
byte (``cutout_release``) keeps 55 %.

For hold, every input is taken to hold for 20 ps after the clock, less than
the fast-corner clock-to-output of the smallest flop (about 27 ps), and every
output is held to the same 20 ps by a negative minimum output delay.

``make share-check`` searches every unit, part and parent of the small
configuration for paths between ports and checks the shares against them.
Run it whenever you change a share or a port.

Reference flop
--------------

Until clock tree synthesis the clock is ideal and the port budgets start at
the clock port. From then on they start at a reference flop of the unit, so
the unit's own clock insertion neither comes off its output shares nor adds to
its input hold. The reference is the register clock pin (as
``all_registers -clock_pins`` gives them) whose slow-corner arrival is nearest
the mean over all of them. The mean splits the unit's own skew evenly. A flop
clocked later than the reference loses setup on its outputs and needs hold
buffers on its inputs, and one clocked earlier needs hold buffers on outputs
that it drives directly.

``syn/clock_reference.tcl`` picks the pin, removes every port delay and reads
the constraints again, which then give every delay with ``-reference_pin``.
Each budget then starts at the pin's own arrival at each corner, early or late
as the check needs. A latency on a virtual clock is not used, because it holds
one value for both corners, and the flow repairs setup and hold at both
corners in one pass, so the fast-corner hold repair would see the slow-corner
insertion. The pick is made before the timing repair after clock tree
synthesis and before the one after global routing (``syn/repair_hook.tcl``),
and once more on the extracted parasitics by ``syn/route_sta.tcl``.

Note that the constraints are read again after clock tree synthesis, so
``syn/constraint.sdc`` must create its clock only when none exists, to avoid
losing the propagated clock.

Hold between units rests on the 20 ps at both ends of a net. The receiving
unit takes every input to hold for 20 ps after its reference flop's clock, and
the driving unit's own hold check keeps every output from changing earlier
than 20 ps after its reference flop's clock, at both corners. This holds in
the assembled block only if the top-level clock tree clocks the reference
flops of all units at the same time.

Assembled boundary timing
-------------------------

``make top-sta STA_PARENT=<parent> CONFIG=<config>`` times the unit boundaries
of a parent, setup at the slow corner and hold at the fast one, with the clock
propagated. The glue of the parent and of every parent below it is mapped to
cells, and every part that ``make pnr`` lays out (a leaf) is read as its
routed abstract. A path that crosses the boundary of a lower parent (for
example ``dec_rw_valid`` from ``mfrb_decim`` into the packers of
``mfrb_ring_writer``) is timed between two leaf abstracts like any other
path. For ``mfrb_top`` there are 39 leaves. You can also time a lower parent
on its own, with its ports at their shares.

The check runs in four steps and prints its progress:

1. It looks up the timing abstract of every leaf at both corners and its
   abstract LEF, in the reports folder of the leaf's ``make pnr`` at the
   configuration given and without parameters. It fails before anything is
   mapped, and names every leaf that lacks one of them and every leaf whose
   timing abstract has no clock insertion figure.
2. Yosys maps the glue to the typical-corner cells, with the RAM macros and
   the leaves as black boxes. An instance whose port widths differ from its
   leaf's default makes the check fail.
3. OpenROAD buffers the glue's wide nets at the slow corner without placement
   (``repair_design -pre_placement``), linking the leaves through their
   abstract LEFs. Unbuffered, the glue's synchronized reset and wide selects
   drive thousands of pins and miss by tens of nanoseconds.
4. OpenSTA times the buffered glue with the leaf abstracts at each corner and
   fails on negative slack. The worst paths go to
   ``build/top_sta/<parent>-<config>/paths_<corner>.rpt``.

Yosys and OpenROAD run with their address space capped at 6 GiB
(``STA_MEM_LIMIT``), and OpenROAD on two threads (``STA_THREADS``).

An abstract's arcs are measured from its clock pin and contain the leaf's own
routed clock tree. ``syn/route_sta.tcl`` writes the early and late clock
arrival at the reference flop into the library comment of each corner's
abstract (``clock insertion early <ps> late <ps> ps``). The check gives every
leaf's clock pin a generated clock whose source latency is minus that
insertion, the late figure for setup and the early one for hold, and clocks
the glue's flops at the clock port. This models a top-level clock tree that
clocks every leaf's reference flop and every glue flop at the same time, which
is how that tree must be balanced. No clock uncertainty is added, because no
top-level clock tree has been built to give a figure.

A part is laid out with its default parameters, and its one abstract stands
for every instance of it (the eight boxcar lanes). The three packers differ
only in their pass number and are timed with the abstract of pass 0. The ring
trackers differ in position width by pass, so they are mapped with the ring
writer's glue instead. The parents' FIFOs and gap queues tile their RAMs onto
the same macros as the unit layouts.

Shared configuration
--------------------

The flow reads the RTL through slang with the ASAP7 macro views of the RAM
wrappers, and keeps every sub-module above 2,000 NAND2 equivalents as a block
of its own during synthesis. The core is sized at 40 % utilization, with a
placement density of 0.60 and a macro halo of 2 um. Hold is repaired after
clock tree synthesis and again after global routing, on estimated parasitics,
to a margin of 20 ps. The margin keeps the extracted parasitics of the routed
unit from leaving small hold violations at the fast corner.
``syn/repair_hook.tcl`` lets the repair add buffers up to the unit's own
instance count, because a unit with many registered inputs and few cells (the
output framing) can need more hold buffers than the flow's default allowance
of 20 %.

A few units need settings of their own, all in ``syn/config.mk``:

.. list-table::
   :header-rows: 1
   :widths: 25 30 45

   * - Unit
     - Setting
     - Reason
   * - ``mfrb_decim``, ``mfrb_decim_pass``
     - macro halo 5 um, density 0.50, utilization 25 %
     - With a 2 um halo the macro placer left channels a few sites wide
       between the register-file macros, and detailed placement could not
       legalize the cells in them (DPL-0036).
   * - ``mfrb_mm_rd``, ``mfrb_fdmt_off_buf``, ``mfrb_fdmt_off_prefetch``,
       ``mfrb_fdmt_on_buf``, ``mfrb_fdmt_on_inbuf``
     - the same as the decimators
     - The whole memory manager and the three FDMT units after it stopped
       at detailed placement with DPL-0036 on cells between macro columns.
       The memory manager's read path holds 72 of its 117 macros (the
       reorder buffer), and its write path (45 macros) keeps the shared
       settings. The input buffer holds 35 banks of 12
       ``fakeregfile_32x46``, about half of its area.
   * - ``mfrb_fdmt_off_code``
     - the library's hold buffers (``HB1xp67`` to ``HB4xp67``) allowed
     - Hold repair on its 1,024 registered input bits with ``BUFx2`` packed
       strips of buffers along the input pins, and global routing overflowed
       there. The hold buffers give about twice the delay for the same area.
   * - ``mfrb_trial_peak``
     - utilization 30 %
     - At 40 % its die has about 3,020 pin sites for 3,088 ports, and at
       35 % pin placement still lacked 8 sites.
   * - ``mfrb_ctrl``, ``mfrb_cutout``, ``mfrb_fdmt_on_init``,
       ``mfrb_ring_fill`` (full size)
     - die sized from the port count, pins on M4 to M7
     - They have more ports than a die sized for their cells has pin sites.
       The side is 1.5 times the port count over 146 pins per um
       (168.75 um for ``mfrb_ctrl``).

Run time and memory
-------------------

Detailed routing takes most of the memory of a layout. These are the runs of
the routed rows in the README, each on one to three cores of a machine of
8 cores and 23 GB beside other jobs. A time not recorded is left empty.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Unit
     - Whole run
     - Detailed routing
     - Peak memory of detailed routing
   * - ``mfrb_out``
     - 11 min
     - 8 min
     - 1.2 GB
   * - ``mfrb_norm``
     - 2 h 37 min
     -
     -
   * - ``mfrb_fdmt_on_iter``
     - about 80 min
     -
     -
   * - ``mfrb_ring_pack``
     - 33 min
     -
     -
   * - ``mfrb_ring_fill``
     - 70 min
     - 53 min
     - 10.6 GB
   * - ``mfrb_fdmt_reader`` (four beams)
     -
     - 91 min
     - 14.8 GB
   * - ``mfrb_trial_fetch``
     - about 33 min
     - 25 min
     - 5.8 GB
   * - ``mfrb_fdmt_off_slot``
     - 18 min
     - 13 min
     - 3.1 GB
   * - ``mfrb_trial_wr``
     - 33 min
     - 23 min
     - 5.2 GB
   * - ``mfrb_trial_peak``
     - 70 min
     - 34 min
     - 6.0 GB
   * - ``mfrb_trial_snr``
     - 55 min
     - 38 min
     - 8.6 GB
   * - ``mfrb_fdmt_on_out``
     - 61 min
     - 42 min
     - 9.1 GB
   * - ``mfrb_trial_box_lane``
     - 76 min
     - 60 min
     - 7.4 GB
