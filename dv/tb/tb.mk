# Top-level harness build

TOP_VERIF_DIR ?= build/top_verif
TOP_VERIF_LIST ?= rtl/small.f
TOP_VERIF_CHK ?= rtl/chk.f
TOP_VERIF_BIN := $(TOP_VERIF_DIR)/mfrb_top_test

TOP_VERIF_CPP := $(sort $(wildcard dv/model/*.cpp)) dv/model/fdmt/fdmt_model.cpp dv/model/fdmt/fdmt_tables.cpp \
  dv/tb/axi_mem.cpp dv/tb/tb_top.cpp dv/tb/tb_beamformer.cpp dv/tb/tb_sink.cpp \
  $(sort $(wildcard dv/tests/top_*.cpp))
TOP_VERIF_DEPS := $(TOP_VERIF_CPP) $(wildcard dv/model/*.h dv/tb/*.h dv/tb/*.sv) sw/mfrb_regs.h \
  $(TOP_VERIF_LIST) $(TOP_VERIF_CHK) \
  $(filter %.sv %.svh %.v,$(shell cat $(TOP_VERIF_LIST) $(TOP_VERIF_CHK) 2>/dev/null))

# Never -march=native here
TOP_VERIF_CFLAGS := -O2 -std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/tb

.PHONY: top_verif
top_verif: $(TOP_VERIF_BIN)

$(TOP_VERIF_BIN): $(TOP_VERIF_DEPS)
	mkdir -p $(TOP_VERIF_DIR)
	verilator --cc --exe --build -j 2 --quiet --assert --x-initial unique --x-assign unique \
	  -Wno-fatal -Wno-lint -Wno-style --top-module mfrb_top \
	  --Mdir $(TOP_VERIF_DIR)/obj -o $(CURDIR)/$(TOP_VERIF_BIN) \
	  -CFLAGS "$(TOP_VERIF_CFLAGS)" \
	  -f $(TOP_VERIF_LIST) -f $(TOP_VERIF_CHK) $(wildcard dv/tb/*.sv) \
	  $(addprefix $(CURDIR)/,$(TOP_VERIF_CPP))
