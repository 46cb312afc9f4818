# OpenROAD flow configuration, shared by every unit
#
# Run through make synth, which sets MFRB_ROOT, MFRB_LIST, UNIT and CONFIG. PARAMS sets
# top-level parameters of the unit as name and value pairs, for example
# PARAMS="DEPTH 4096 WIDTH 130".

MFRB_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
UNIT ?= mfrb_top
CONFIG ?= full
PARAMS ?=

# Macros that the RAM wrappers can pick
MFRB_MACROS := fakeram7_2048x39 fakeram7_256x256 fakeram_256x128 fakeram_256x64 \
  fakeram7_256x32 fakeram7_128x64 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
MFRB_LIST ?= $(MFRB_ROOT)/rtl/$(CONFIG).f
MFRB_SOURCES := $(shell grep -E '^[^-+#].*\.s?v$$' $(MFRB_LIST))

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)_$(CONFIG)
export VERILOG_FILES = $(addprefix $(MFRB_ROOT)/,$(MFRB_SOURCES))
export VERILOG_DEFINES = -DMFRB_ASAP7_MACROS
export VERILOG_TOP_PARAMS = $(PARAMS)
export SDC_FILE = $(MFRB_ROOT)/syn/constraint.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# Generate loops over the full tables unroll past the default limit
export SYNTH_SLANG_ARGS = --unroll-limit=1000000
export SYNTH_CANONICALIZE_TCL = $(MFRB_ROOT)/syn/canonicalize.tcl
# Keep submodules above 2,000 NAND2 equivalents as separate blocks
export SYNTH_HIERARCHICAL ?= 1
export SYNTH_MINIMUM_KEEP_SIZE ?= 2000
export ADDER_MAP_FILE :=

# Macro views
export ADDITIONAL_LEFS = $(foreach macro,$(MFRB_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MFRB_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Timing repair
# Hold is repaired after clock tree synthesis and after global routing, on estimated
# parasitics. Repair it to 20 ps rather than 0 so that the extracted parasitics of the
# routed unit do not leave small hold violations at the fast corner.
export HOLD_SLACK_MARGIN = 20
export PRE_CTS_TCL = $(MFRB_ROOT)/syn/repair_hook.tcl
export PRE_GLOBAL_ROUTE_TCL = $(MFRB_ROOT)/syn/repair_hook.tcl

# Floorplan and placement
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2

# Macro-bound units
# The decimators hold 64 register-file macros (32 fakeregfile_128x64 in each of two
# RAMs) and few other cells. With 128 macros and a 2 um halo, the macro placer left
# channels a few sites wide between macro columns, global placement filled them and
# detailed placement could not legalize them (DPL-0036). A 5 um halo blocks every
# channel narrower than 10 um, and the lower density spreads the remaining cells. The
# macros with their halos take about 51,000 um2, nearly all of a core at 40 %
# utilization (about 55,000 um2 with an estimated 4,000 um2 of cells), so the core is
# sized at 25 % (about 88,000 um2), which leaves 42 % of it for cells and channels.
# Detailed routing of the whole unit needs more memory than 23 GB, so each
# decimation stage (32 macros) is laid out on its own with the same settings.
ifneq ($(filter $(UNIT),mfrb_decim mfrb_decim_pass),)
export MACRO_PLACE_HALO = 5 5
export PLACE_DENSITY = 0.50
export CORE_UTILIZATION = 25
endif

# The memory manager (117 macros, laid out whole) and the off-chip iteration
# buffer (many fakeregfile_32x46 columns) stopped at detailed placement with
# DPL-0036 on cells left in the channels between macro columns, as the
# decimators did. The memory manager is now laid out as its read and write
# paths, and the read path, whose reorder buffer holds 72 of the 117 macros,
# takes the decimators' halo, density and utilization, as does the iteration
# buffer. So do the on-chip input buffer, whose 35 banks of 12
# fakeregfile_32x46 take about half of its area, and the on-chip block buffer,
# the off-chip prefetch stage and the off-chip write stage (73 macros), which
# failed detailed placement the same way. The off-chip ring stage (221 macros)
# takes the same settings unrun. The memory manager's write path (45 macros,
# one row of nine for each combiner) keeps the shared settings.
ifneq ($(filter $(UNIT),mfrb_mm_rd mfrb_fdmt_off_buf mfrb_fdmt_off_prefetch mfrb_fdmt_on_inbuf \
  mfrb_fdmt_on_buf mfrb_fdmt_off_write mfrb_fdmt_off_ring),)
export MACRO_PLACE_HALO = 5 5
export PLACE_DENSITY = 0.50
export CORE_UTILIZATION = 25
endif

# The ring code unit registers its 1,024 input word bits directly, and hold is
# repaired on each of them against the unit's own clock tree (about 250 ps at
# the fast corner), because inputs are taken to hold only 20 ps past the clock
# port. With BUFx2 as the hold buffer this took 18,855 buffers, about 18 on
# every input bit, packed into strips along the input pins, and global routing
# overflowed there even at 30 % utilization. The library's hold buffers
# (HB1xp67 to HB4xp67) give about twice the delay of BUFx2 for the same area,
# so they are taken off the platform's list of unused cells for this unit,
# while its other xp cells stay excluded. Hold repair then adds about 4,700
# HB4xp67, and the flow's port buffers become HB3xp67.
ifeq ($(UNIT),mfrb_fdmt_off_code)
override export DONT_USE_CELLS = *x1p*_ASAP7* *xp2_ASAP7* *xp25_ASAP7* *xp33_ASAP7* \
  *xp5_ASAP7* *xp75_ASAP7* AOI31xp67* INVxp67* NAND2xp67* NOR2xp67* OAI31xp67* SDF* ICG*
endif

# The peak finder's die at 40 % utilization has about 3,020 pin sites for its 3,088
# ports, so its core is sized at 30 % instead.
ifeq ($(UNIT),mfrb_trial_peak)
export CORE_UTILIZATION = 30
endif

# Pin-bound units
# A unit listed here has more ports than a die sized for its cells has pin sites, so its
# die is sized from the port count instead. Pins go on M4 to M7 one track apart, which
# gives about 146 pins per um of die side, and the side is taken 1.5 times longer to
# leave room for the corner keep-outs and the power straps.
MFRB_PORT_PINS.mfrb_ctrl.full := 16425
MFRB_PORT_PINS.mfrb_cutout.full := 17463
MFRB_PORT_PINS.mfrb_fdmt_on_init.full := 19768
MFRB_PORT_PINS.mfrb_ring_fill.full := 5936
MFRB_PORT_PINS := $(MFRB_PORT_PINS.$(UNIT).$(CONFIG))
MFRB_PINS_PER_UM := 146
MFRB_CORE_MARGIN := 2.16
ifneq ($(MFRB_PORT_PINS),)
MFRB_DIE_SIDE := $(shell awk 'BEGIN { printf "%.2f", 1.5 * $(MFRB_PORT_PINS) / $(MFRB_PINS_PER_UM) }')
MFRB_CORE_SIDE := $(shell awk 'BEGIN { printf "%.2f", $(MFRB_DIE_SIDE) - $(MFRB_CORE_MARGIN) }')
export CORE_UTILIZATION :=
export DIE_AREA = 0 0 $(MFRB_DIE_SIDE) $(MFRB_DIE_SIDE)
export CORE_AREA = $(MFRB_CORE_MARGIN) $(MFRB_CORE_MARGIN) $(MFRB_CORE_SIDE) $(MFRB_CORE_SIDE)
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# A unit listed here keeps the die of its cells but has more ports than M4 and
# M5 have pin sites around it, so its pins also take M6 and M7
MFRB_WIDE_PINS.mfrb_fdmt_sched.full4 := 1
ifneq ($(MFRB_WIDE_PINS.$(UNIT).$(CONFIG)),)
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif
