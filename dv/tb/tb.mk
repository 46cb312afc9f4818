# Top-level harness build

TOP_VERIF_DIR ?= build/top_verif
TOP_VERIF_LIST ?= rtl/small.f
TOP_VERIF_CHK ?= rtl/chk.f
TOP_VERIF_DEFS ?=
TOP_VERIF_JOBS ?= $(shell n=$$(nproc); echo $$(( n > 8 ? 8 : n )))
TOP_VERIF_THREADS ?= 1
# Extra Verilator options, and variables for the generated makefile. The
# constructors and the settle code run once, so they compile at -O0, which
# takes about a quarter of the time of -O1 and does not slow the run. The
# evaluation at -O2 builds in the same CPU time as at -O1 and runs about a
# tenth faster.
TOP_VERIF_VFLAGS ?=
TOP_VERIF_OPT ?=
TOP_VERIF_MAKEFLAGS ?= OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2
# Set to 1 for a model that can write and read checkpoints (not with --coverage)
TOP_VERIF_SAVABLE ?= 0
TOP_VERIF_BIN := $(TOP_VERIF_DIR)/mfrb_top_test

TOP_VERIF_CPP := $(sort $(wildcard dv/model/*.cpp)) dv/model/fdmt/fdmt_model.cpp dv/model/fdmt/fdmt_tables.cpp \
  dv/model/be/be_model.cpp dv/model/be/be_tables.cpp \
  dv/tb/axi_mem.cpp dv/tb/tb_top.cpp dv/tb/tb_beamformer.cpp dv/tb/tb_sink.cpp \
  $(sort $(wildcard dv/tests/top_*.cpp))
TOP_VERIF_DEPS := $(TOP_VERIF_CPP) $(wildcard dv/model/*.h dv/model/be/*.h dv/model/fdmt/*.h dv/tb/*.h dv/tb/*.sv) \
  dv/tb/tb_public.vlt \
  sw/mfrb_regs.h \
  $(TOP_VERIF_LIST) $(TOP_VERIF_CHK) \
  $(filter %.sv %.svh %.v,$(shell cat $(TOP_VERIF_LIST) $(TOP_VERIF_CHK) 2>/dev/null))

# Never -march=native here. TOP_VERIF_OPT comes after the OPT_FAST, OPT_SLOW and
# OPT_GLOBAL of the generated makefile and overrides them all.
TOP_VERIF_CFLAGS := $(TOP_VERIF_OPT) -std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/tb $(TOP_VERIF_DEFS) \
  $(if $(filter 1,$(TOP_VERIF_SAVABLE)),-DMFRB_TB_SAVABLE)
TOP_VERIF_SAVE_FLAG := $(if $(filter 1,$(TOP_VERIF_SAVABLE)),--savable --compiler-include $(CURDIR)/dv/tb/tb_savable.h)

# With --compiler-include the testbench sources also use the precompiled
# header, but with -CFLAGS ahead of OPT_FAST, so an -O level in -CFLAGS makes
# the header invalid and the compile stops.
ifeq ($(TOP_VERIF_SAVABLE),1)
ifneq ($(strip $(TOP_VERIF_OPT)),)
$(error a savable build takes its -O levels from TOP_VERIF_MAKEFLAGS, so set TOP_VERIF_OPT empty)
endif
endif

# Rebuild when the build options change, not only the sources. The stamp leaves
# out this tree's own path, because the mutant runs share one build from trees
# of links at other paths, and a rebuild from each of them at once would clash.
TOP_VERIF_OPTIONS := $(strip $(TOP_VERIF_THREADS) $(TOP_VERIF_VFLAGS) $(subst $(CURDIR)/,,$(TOP_VERIF_SAVE_FLAG)) \
  $(subst $(CURDIR)/,,$(TOP_VERIF_CFLAGS)) $(TOP_VERIF_MAKEFLAGS))
TOP_VERIF_STAMP := $(TOP_VERIF_DIR)/options.txt
# Remove the objects and precompiled headers too, because the generated makefile
# rebuilds them only when their sources change.
ifneq ($(TOP_VERIF_OPTIONS),$(strip $(file < $(TOP_VERIF_STAMP))))
$(shell mkdir -p $(TOP_VERIF_DIR))
$(shell rm -f $(TOP_VERIF_DIR)/obj/*.o $(TOP_VERIF_DIR)/obj/*.gch)
$(file > $(TOP_VERIF_STAMP),$(TOP_VERIF_OPTIONS))
endif

.PHONY: top_verif
top_verif: $(TOP_VERIF_BIN)

$(TOP_VERIF_BIN): $(TOP_VERIF_DEPS) $(TOP_VERIF_STAMP)
	mkdir -p $(TOP_VERIF_DIR)
	verilator --cc --exe --build -j $(TOP_VERIF_JOBS) $(if $(filter-out 0 1,$(TOP_VERIF_THREADS)),--threads $(TOP_VERIF_THREADS)) --output-split 8000 --output-split-cfuncs 800 --quiet --assert --x-initial unique --x-assign unique \
	  -Wno-fatal -Wno-lint -Wno-style --top-module mfrb_top $(TOP_VERIF_SAVE_FLAG) $(TOP_VERIF_VFLAGS) \
	  --Mdir $(TOP_VERIF_DIR)/obj -o $(abspath $(TOP_VERIF_BIN)) \
	  -CFLAGS "$(TOP_VERIF_CFLAGS)" $(addprefix -MAKEFLAGS ,$(TOP_VERIF_MAKEFLAGS)) \
	  dv/tb/tb_public.vlt -f $(TOP_VERIF_LIST) -f $(TOP_VERIF_CHK) $(wildcard dv/tb/*.sv) \
	  $(addprefix $(CURDIR)/,$(TOP_VERIF_CPP))
