# Top-level harness build

TOP_VERIF_DIR ?= build/top_verif
TOP_VERIF_LIST ?= rtl/small.f
TOP_VERIF_CHK ?= rtl/chk.f
TOP_VERIF_DEFS ?=
TOP_VERIF_JOBS ?= $(shell n=$$(nproc); echo $$(( n > 8 ? 8 : n )))
TOP_VERIF_THREADS ?= 1
TOP_VERIF_BIN := $(TOP_VERIF_DIR)/mfrb_top_test

TOP_VERIF_CPP := $(sort $(wildcard dv/model/*.cpp)) dv/model/fdmt/fdmt_model.cpp dv/model/fdmt/fdmt_tables.cpp \
  dv/model/be/be_model.cpp dv/model/be/be_tables.cpp \
  dv/tb/axi_mem.cpp dv/tb/tb_top.cpp dv/tb/tb_beamformer.cpp dv/tb/tb_sink.cpp \
  $(sort $(wildcard dv/tests/top_*.cpp))
TOP_VERIF_DEPS := $(TOP_VERIF_CPP) $(wildcard dv/model/*.h dv/model/be/*.h dv/model/fdmt/*.h dv/tb/*.h dv/tb/*.sv) \
  sw/mfrb_regs.h \
  $(TOP_VERIF_LIST) $(TOP_VERIF_CHK) \
  $(filter %.sv %.svh %.v,$(shell cat $(TOP_VERIF_LIST) $(TOP_VERIF_CHK) 2>/dev/null))

# Never -march=native here. -O1 with split functions builds the harness in a
# few minutes, where -O2 spends over a quarter of an hour on the largest file.
TOP_VERIF_CFLAGS := -O1 -std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/tb $(TOP_VERIF_DEFS)

.PHONY: top_verif
top_verif: $(TOP_VERIF_BIN)

$(TOP_VERIF_BIN): $(TOP_VERIF_DEPS)
	mkdir -p $(TOP_VERIF_DIR)
	verilator --cc --exe --build -j $(TOP_VERIF_JOBS) $(if $(filter-out 0 1,$(TOP_VERIF_THREADS)),--threads $(TOP_VERIF_THREADS)) --output-split 8000 --output-split-cfuncs 800 --quiet --assert --x-initial unique --x-assign unique \
	  -Wno-fatal -Wno-lint -Wno-style --top-module mfrb_top \
	  --Mdir $(TOP_VERIF_DIR)/obj -o $(abspath $(TOP_VERIF_BIN)) \
	  -CFLAGS "$(TOP_VERIF_CFLAGS)" \
	  -f $(TOP_VERIF_LIST) -f $(TOP_VERIF_CHK) $(wildcard dv/tb/*.sv) \
	  $(addprefix $(CURDIR)/,$(TOP_VERIF_CPP))
