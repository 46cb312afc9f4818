# Margaretville-FRB build entry

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help

PYTHON ?= python3
BUILD ?= build
CONFIGS := small full
TOP ?= mfrb_top
LIST_DIR ?= rtl
TESTS ?=
UNIT ?= mfrb_top
CONFIG ?= full
JOBS ?= $(shell n=$$(nproc); echo $$(( n > 3 ? n / 2 : 1 )))

export TMPDIR := /tmp

LINT_WAIVERS := rtl/lint/verilator.vlt
MACRO_MODELS := $(sort $(wildcard rtl/macro/*.sv))
VERIBLE_FLAGS := --indentation_spaces=2 --port_declarations_indentation=indent \
  --formal_parameters_indentation=indent --named_port_indentation=indent \
  --named_parameter_indentation=indent

# Stop with a message when a tool or a file is missing
require = command -v $(1) >/dev/null || { echo "make: $(1) is not on PATH" >&2; exit 1; }
require_file = test -f $(1) || { echo "make: $(1) is missing" >&2; exit 1; }

.PHONY: help all lint elab test formal coverage coverage-report fdmt-full top-full4 fidelity-full accept accept-part tables mutants model \
  synth gate-netlist gate-sim gate-reset pnr top-sta share-check format clean

help:
	@echo "targets: lint elab test formal coverage coverage-report fdmt-full top-full4 fidelity-full accept accept-part tables"
	@echo "  mutants model synth gate-netlist gate-sim gate-reset pnr top-sta share-check format clean"
	@echo "  make test TESTS=name,name runs some test groups, COVERAGE=1 on coverage builds"
	@echo "  make synth UNIT=module CONFIG=small|full|full4 PARAMS=\"NAME VALUE ...\" synthesizes, places and times one unit"
	@echo "  make pnr UNIT=module CONFIG=... routes the same unit and times it at both corners"

all: lint elab test formal

# Lint each shipped build, its macro view and the checkers
lint: $(foreach config,$(CONFIGS),lint-$(config) lint-macro-$(config)) lint-chk

lint-%:
	@$(call require,verilator)
	@$(call require,slang)
	@$(call require_file,$(LIST_DIR)/$*.f)
	@echo "lint: verilator, $* build"
	verilator --lint-only --quiet -Wall $(LINT_WAIVERS) -f $(LIST_DIR)/$*.f --top-module $(TOP)
	@echo "lint: slang, $* build"
	slang -q -Werror -f $(LIST_DIR)/$*.f --top $(TOP)

lint-macro-%:
	@$(call require,verilator)
	@$(call require,slang)
	@$(call require_file,$(LIST_DIR)/$*.f)
	@echo "lint: verilator, $* build with ASAP7 macros"
	verilator --lint-only --quiet -Wall +define+MFRB_ASAP7_MACROS $(LINT_WAIVERS) -f $(LIST_DIR)/$*.f \
	  $(MACRO_MODELS) --top-module $(TOP)
	@echo "lint: slang, $* build with ASAP7 macros"
	slang -q -Werror -DMFRB_ASAP7_MACROS -f $(LIST_DIR)/$*.f $(MACRO_MODELS) --top $(TOP)

# Checkers are bound into the top, as the testbenches bind them
lint-chk:
	@$(call require,verilator)
	@$(call require,slang)
	@$(call require_file,$(LIST_DIR)/small.f)
	@$(call require_file,$(LIST_DIR)/chk.f)
	@echo "lint: verilator, checkers"
	verilator --lint-only --quiet -Wall $(LINT_WAIVERS) -f $(LIST_DIR)/small.f -f $(LIST_DIR)/chk.f \
	  --top-module $(TOP)
	@echo "lint: slang, checkers"
	slang -q -Werror -f $(LIST_DIR)/small.f -f $(LIST_DIR)/chk.f --top $(TOP)

# Elaborate each shipped build in Yosys
elab: $(foreach config,$(CONFIGS),elab-$(config))

# Yosys runs its cleanup on one thread here, because its threaded opt_clean
# once overflowed a worker's stack and crashed the small elaboration
elab-%:
	@$(call require,yosys)
	@$(call require_file,$(LIST_DIR)/$*.f)
	MFRB_FILE_LIST=$(LIST_DIR)/$*.f MFRB_TOP=$(TOP) MFRB_ELAB_DIR=$(BUILD)/elab/$* YOSYS_MAX_THREADS=1 \
	  yosys -q -l $(BUILD)/elab/$*.log -c syn/yosys_elab.tcl

$(BUILD)/elab:
	mkdir -p $@

elab-small elab-full: | $(BUILD)/elab

# Run every simulation group, or the named groups, with COVERAGE=1 on coverage builds
COVERAGE ?=
COVERAGE_DIR ?= $(BUILD)/cov

test:
	@$(call require,$(PYTHON))
	@$(call require,verilator)
	$(if $(COVERAGE),@$(call require,verilator_coverage))
	$(PYTHON) dv/tests/run_tests.py --jobs $(JOBS) --select simulation $(if $(TESTS),--only $(TESTS)) \
	  $(if $(COVERAGE),--coverage $(COVERAGE_DIR))

# Run every proof of dv/formal, each through its test group
FORMAL_JOBS ?= 2

formal:
	@$(call require,$(PYTHON))
	@$(call require,sby)
	$(PYTHON) dv/tests/run_tests.py --jobs $(FORMAL_JOBS) --select formal

# Run the simulation groups on coverage builds, then judge lines, branches and cover points
coverage:
	@$(call require,$(PYTHON))
	@$(call require,verilator)
	@$(call require,verilator_coverage)
	status=0; $(MAKE) --no-print-directory test COVERAGE=1 || status=$$?; \
	  $(MAKE) --no-print-directory coverage-report || status=1; exit $$status

# Judge the data of the last coverage run
coverage-report:
	@$(call require,$(PYTHON))
	@$(call require,verilator_coverage)
	$(PYTHON) dv/cov/run_cov.py --build $(COVERAGE_DIR)

# Run the FDMT engines at full size: 32-beam load and full-table rows
fdmt-full:
	@$(call require,verilator)
	bash dv/unit/fdmt/run_full.sh

# Four beams at full size, pulses in every pass
FULL4_DIR = $(BUILD)/top_full4$(if $(filter-out 0 1,$(TOP_VERIF_THREADS)),_t$(TOP_VERIF_THREADS))

top-full4:
	@$(call require,verilator)
	TOP_VERIF_DIR=$(FULL4_DIR) bash dv/tests/run_full_top.sh full4 full_search 1

# Full-size fidelity: the model over 2,000 pulses of the clear and the dense sky,
# the model through a 1,024-sample gap in one beam and in every beam, then the
# RTL over the first periods of the dense sky, where pulses come early.
# Every step runs even when an earlier one misses its target, and the target
# fails if any of them did.
FIDELITY_STEPS ?= clear dense gap rtl
FIDELITY_PARTS ?= 1
FIDELITY_TIMEOUT ?= 14400

fidelity-full:
	@$(call require,verilator)
	status=0; \
	for step in $(FIDELITY_STEPS); do \
	  echo "fidelity-full: step $$step"; \
	  case $$step in \
	    clear) FIDELITY_DIR=$(BUILD)/fidelity bash dv/fidelity/run_fidelity.sh --config=full4 \
	             --pulses=2000 --parts=$(FIDELITY_PARTS) || status=1 ;; \
	    dense) FIDELITY_DIR=$(BUILD)/fidelity bash dv/fidelity/run_fidelity.sh --config=full4 \
	             --pulses=2000 --sky=dense --parts=$(FIDELITY_PARTS) || status=1 ;; \
	    gap) for beams in one all; do \
	           FIDELITY_DIR=$(BUILD)/fidelity bash dv/fidelity/run_fidelity.sh --config=full4 \
	             --plan=gap --gap-beams=$$beams --noise-from=16384 || status=1; \
	         done ;; \
	    rtl) FULL_TIMEOUT=$(FIDELITY_TIMEOUT) TOP_VERIF_DIR=$(FULL4_DIR) \
	           bash dv/tests/run_full_top.sh full4 fidelity_full 1 +periods=3600 +dense=1 || status=1 ;; \
	    *) echo "fidelity-full: unknown step '$$step'"; status=1 ;; \
	  esac; \
	done; \
	exit $$status

# 32-beam acceptance: work per period, the real-rate load, a gap in every beam,
# then gaps that wait at the ring writer beam after beam, then an outage
# followed by three or five single losses in every beam
accept:
	@$(call require,verilator)
	bash dv/tests/run_full_top.sh full accept_throughput 1
	bash dv/tests/run_full_top.sh full accept_realtime 1
	bash dv/tests/run_full_top.sh full accept_common_gap_realtime 1
	bash dv/tests/run_full_top.sh full accept_gap_wait_realtime 1
	bash dv/tests/run_full_top.sh full accept_gap_flap_realtime 1
	bash dv/tests/run_full_top.sh full accept_gap_flap_five_realtime 1

# One part of a long acceptance run. Each call resumes from the checkpoint when
# it exists, runs ACCEPT_PART_WINDOWS windows of 1,024 periods and writes the
# checkpoint again, and the call that reaches the end runs the final checks.
# A part that stops at its checkpoint exits 0, and the test prints INCOMPLETE.
ACCEPT_TEST ?= accept_throughput
ACCEPT_OPTIONS ?= $(if $(filter accept_throughput,$(ACCEPT_TEST)),+warmup=64 +window=1024 +windows=4)
ACCEPT_CHECKPOINT ?= $(BUILD)/accept/$(ACCEPT_TEST).ckpt
ACCEPT_PART_WINDOWS ?= 1
accept-part:
	@$(call require,verilator)
	mkdir -p $(dir $(ACCEPT_CHECKPOINT))
	status=0; bash dv/tests/run_full_top.sh full $(ACCEPT_TEST) 1 $(ACCEPT_OPTIONS) \
	  +checkpoint=$(ACCEPT_CHECKPOINT) +stop_after=$(ACCEPT_PART_WINDOWS) \
	  $(if $(wildcard $(ACCEPT_CHECKPOINT)),+resume=$(ACCEPT_CHECKPOINT)) || status=$$?; \
	if [ $$status -eq 3 ]; then \
	  echo "accept-part: stopped at $(ACCEPT_CHECKPOINT), run make accept-part again to go on"; \
	  exit 0; \
	fi; \
	exit $$status

# Regenerate the FDMT constant tables
tables:
	@$(call require_file,rtl/gen/mfrb_fdmt_gen.py)
	$(foreach config,$(CONFIGS),$(PYTHON) rtl/gen/mfrb_fdmt_gen.py --config $(config) \
	  --out rtl/cfg/$(config)/mfrb_fdmt_tab_pkg.sv;)

# Apply and run the mutants of the table, each on its own copy of the tree
MUTANT_JOBS ?= 2
MUTANT_UNITS ?=
MUTANT_TIMEOUT ?= 1200

mutants:
	@$(call require,shuf)
	@$(call require,verilator)
	$(PYTHON) dv/mutants/mfrb_mutants.py check $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS))
	$(PYTHON) dv/mutants/mfrb_mutants.py run --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) \
	  $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS))

# Check the Murphi models
MURPHI_MODELS := $(sort $(wildcard dv/model/murphi/*.m))
RUMUR_TIMEOUT := 300

model:
	@command -v rumur >/dev/null || { echo "model: installing rumur"; apt-get install -y -q rumur; }
	@$(call require,rumur)
	@$(call require,cc)
	@test -n "$(MURPHI_MODELS)" || { echo "make: no Murphi models in dv/model/murphi" >&2; exit 1; }
	mkdir -p $(BUILD)/model
	@for model in $(MURPHI_MODELS); do \
	  name=$$(basename $$model .m); \
	  echo "model: $$name"; \
	  rumur --deadlock-detection stuck --output $(BUILD)/model/$$name.c $$model; \
	  cc -std=c11 -O2 -mcx16 -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c -lpthread; \
	  timeout $(RUMUR_TIMEOUT) $(BUILD)/model/$$name; \
	done

# Synthesize and place one unit, then time it at the slow corner
empty :=
space := $(empty) $(empty)
comma := ,
SYN_TAG = $(UNIT)-$(CONFIG)$(if $(strip $(PARAMS)),-$(subst $(space),_,$(strip $(PARAMS))))
SYN_DIR = $(BUILD)/syn/$(SYN_TAG)
SYN_SUMMARY = $(SYN_DIR)/reports/asap7/$(UNIT)_$(CONFIG)/base/sta_summary.txt
SYN_FLOW = $(MAKE) -C $(SYN_DIR) -f $${FLOW_HOME}/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  MFRB_ROOT=$(CURDIR) MFRB_LIST=$(CURDIR)/$(LIST_DIR)/$(CONFIG).f UNIT=$(UNIT) CONFIG=$(CONFIG) \
  PARAMS="$(PARAMS)" WORK_HOME=$(abspath $(SYN_DIR))

# The top is synthesized whole and timed at both corners without placement.
# Every other unit is synthesized, placed and timed at the slow corner.
synth:
	@$(call require,yosys)
	@test -n "$${FLOW_HOME:-}" || { echo "make: FLOW_HOME is not set" >&2; exit 1; }
	@$(call require_file,$(LIST_DIR)/$(CONFIG).f)
	mkdir -p $(SYN_DIR)
	rm -f $(SYN_SUMMARY)
ifeq ($(UNIT),mfrb_top)
	$(SYN_FLOW) synth
	$(SYN_FLOW) RUN_SCRIPT=$(CURDIR)/syn/synth_sta.tcl RUN_LOG_NAME_STEM=1_sta run
else
	$(SYN_FLOW) place
	$(SYN_FLOW) RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=4_sta run
endif
	@test -s $(SYN_SUMMARY) || { echo "make synth: no timing summary for $(UNIT)" >&2; exit 1; }
	@cat $(SYN_SUMMARY)

# Gate-level netlist of the small top, then one top-level test and the reset check on it
GATE_DIR = $(BUILD)/gate
GATE_TEST ?= fe_normal
GATE_CELLS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELL_MODELS = $(wildcard $(GATE_CELLS)/*RVT*.v) $(wildcard $(GATE_CELLS)/empty.v)
GATE_PKGS := rtl/cfg/small/mfrb_cfg_pkg.sv rtl/mfrb_pkg.sv rtl/mfrb_reg_pkg.sv
GATE_SOURCES := $(filter %.sv,$(shell cat $(LIST_DIR)/small.f 2>/dev/null)) $(MACRO_MODELS)

# Yosys runs with its address space capped and on few threads, so that a run
# cannot take the shared machine. Run time and peak memory go to synth_time.txt.
GATE_MEM_LIMIT ?= 8589934592
GATE_THREADS ?= 2

GATE_STORE_MODEL := dv/gate/mfrb_ram_store.sv

$(GATE_DIR)/mfrb_top_cells.v: $(GATE_SOURCES) $(GATE_STORE_MODEL) syn/gate_netlist.tcl syn/gate_dedup.py
	@$(call require,yosys)
	@$(call require,prlimit)
	@$(call require_file,/usr/bin/time)
	@test -n "$${FLOW_HOME:-}" || { echo "make: FLOW_HOME is not set" >&2; exit 1; }
	mkdir -p $(GATE_DIR)
	rm -f $@ $(GATE_DIR)/asap7_cell_functions.v
	MFRB_FILE_LIST=$(LIST_DIR)/small.f MFRB_GATE_DIR=$(GATE_DIR) MFRB_GATE_THREADS=$(GATE_THREADS) \
	  YOSYS_MAX_THREADS=$(GATE_THREADS) TMPDIR=/tmp prlimit --as=$(GATE_MEM_LIMIT) /usr/bin/time -v -o $(GATE_DIR)/synth_time.txt \
	  yosys -q -l $(GATE_DIR)/synth.log -c syn/gate_netlist.tcl
	@grep -E 'Elapsed|Maximum resident' $(GATE_DIR)/synth_time.txt
	@test -s $(GATE_DIR)/asap7_cell_functions.v || { echo "make: no cell functions" >&2; exit 1; }

gate-netlist: $(GATE_DIR)/mfrb_top_cells.v

# GATE_UNITS names instances below the top (u_ingest, u_fdmt.u_off). The
# harness then runs with their netlists in the RTL top, and the reset check
# runs on each of them alone. Without it both run on the whole top.
GATE_UNITS ?=
GATE_SIM_DIR ?= $(GATE_DIR)/sim_units
GATE_JOBS ?= 2
# Build a netlist harness at -O1, because -O2 was timed only on the RTL harness
GATE_MAKEFLAGS ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

gate-sim: $(GATE_DIR)/mfrb_top_cells.v
	@$(call require,verilator)
ifneq ($(strip $(GATE_UNITS)),)
	mkdir -p $(GATE_SIM_DIR)
	$(PYTHON) dv/gate/gate_unit.py $(GATE_DIR)/mfrb_top_cells.v sim \
	  --units $(subst $(space),$(comma),$(strip $(GATE_UNITS))) --out $(GATE_SIM_DIR)/units_cells.v \
	  --rtl-list $(LIST_DIR)/small.f --list $(GATE_SIM_DIR)/gate.f
	printf '%s\n' $(MACRO_MODELS) $(GATE_STORE_MODEL) $(GATE_DIR)/asap7_cell_functions.v \
	  $(GATE_SIM_DIR)/units_cells.v >> $(GATE_SIM_DIR)/gate.f
	: > $(GATE_DIR)/no_checkers.f
	TOP_VERIF_DIR=$(GATE_SIM_DIR)/top_verif TOP_VERIF_LIST=$(GATE_SIM_DIR)/gate.f \
	  TOP_VERIF_CHK=$(GATE_DIR)/no_checkers.f TOP_VERIF_JOBS=$(GATE_JOBS) TOP_VERIF_SAVABLE=0 TOP_VERIF_MAKEFLAGS="$(GATE_MAKEFLAGS)" prlimit --as=$(GATE_MEM_LIMIT) \
	  /usr/bin/time -v -o $(GATE_SIM_DIR)/sim_time.txt bash dv/tests/run_top.sh $(GATE_TEST) 1
	@grep -E 'Elapsed|Maximum resident' $(GATE_SIM_DIR)/sim_time.txt
else
	printf '%s\n' $(GATE_PKGS) $(MACRO_MODELS) $(GATE_STORE_MODEL) $(GATE_DIR)/asap7_cell_functions.v \
	  $(GATE_DIR)/mfrb_top_cells.v > $(GATE_DIR)/gate.f
	: > $(GATE_DIR)/no_checkers.f
	TOP_VERIF_DIR=$(GATE_DIR)/top_verif TOP_VERIF_LIST=$(GATE_DIR)/gate.f \
	  TOP_VERIF_CHK=$(GATE_DIR)/no_checkers.f TOP_VERIF_JOBS=$(GATE_JOBS) TOP_VERIF_SAVABLE=0 TOP_VERIF_MAKEFLAGS="$(GATE_MAKEFLAGS)" prlimit --as=$(GATE_MEM_LIMIT) \
	  /usr/bin/time -v -o $(GATE_DIR)/sim_time.txt bash dv/tests/run_top.sh $(GATE_TEST) 1
	@grep -E 'Elapsed|Maximum resident' $(GATE_DIR)/sim_time.txt
endif

gate-reset: $(GATE_DIR)/mfrb_top_cells.v
	@$(call require,iverilog)
	@$(call require,vvp)
	@$(call require,slang)
	@test -n "$(GATE_CELL_MODELS)" || { echo "make: no ASAP7 cell models under FLOW_HOME" >&2; exit 1; }
ifneq ($(strip $(GATE_UNITS)),)
	mkdir -p $(GATE_DIR)/unit
	status=0; \
	for unit in $(GATE_UNITS); do \
	  name=$$(echo "$$unit" | tr -c 'A-Za-z0-9_\n' '_'); \
	  echo "gate-reset: $$unit"; \
	  $(PYTHON) dv/gate/gate_unit.py $(GATE_DIR)/mfrb_top_cells.v reset --module "$$unit" \
	    --rtl-list $(LIST_DIR)/small.f --out $(GATE_DIR)/unit/$$name.v --tb $(GATE_DIR)/unit/tb_$$name.sv \
	    || { status=1; continue; }; \
	  prlimit --as=$(GATE_MEM_LIMIT) /usr/bin/time -v -o $(GATE_DIR)/unit/$$name.time \
	    iverilog -g2012 -I dv/gate -o $(GATE_DIR)/unit/$$name.vvp -s tb_gate_unit \
	    $(GATE_DIR)/unit/tb_$$name.sv $(GATE_DIR)/unit/$$name.v $(MACRO_MODELS) $(GATE_STORE_MODEL) \
	    $(GATE_CELL_MODELS) 2> $(GATE_DIR)/unit/$$name.build.log || { tail -3 $(GATE_DIR)/unit/$$name.build.log; \
	    grep -E 'Elapsed|Maximum resident' $(GATE_DIR)/unit/$$name.time; echo "FAIL $$unit (no build)"; status=1; continue; }; \
	  if prlimit --as=$(GATE_MEM_LIMIT) /usr/bin/time -v -o $(GATE_DIR)/unit/$$name.run.time \
	    vvp -n $(GATE_DIR)/unit/$$name.vvp; then echo "PASS $$unit"; else echo "FAIL $$unit"; status=1; fi; \
	  grep -E 'Elapsed|Maximum resident' $(GATE_DIR)/unit/$$name.time $(GATE_DIR)/unit/$$name.run.time; \
	done; \
	exit $$status
else
	prlimit --as=$(GATE_MEM_LIMIT) /usr/bin/time -v -o $(GATE_DIR)/reset_build_time.txt \
	  iverilog -g2012 -o $(GATE_DIR)/gate_reset.vvp -s tb_gate_reset $(GATE_PKGS) $(MACRO_MODELS) \
	  $(GATE_STORE_MODEL) $(GATE_DIR)/mfrb_top_cells.v $(GATE_CELL_MODELS) \
	  dv/gate/tb_gate_reset.sv
	@grep -E 'Elapsed|Maximum resident' $(GATE_DIR)/reset_build_time.txt
	prlimit --as=$(GATE_MEM_LIMIT) /usr/bin/time -v -o $(GATE_DIR)/reset_time.txt \
	  vvp -n $(GATE_DIR)/gate_reset.vvp
	@grep -E 'Elapsed|Maximum resident' $(GATE_DIR)/reset_time.txt
endif

# Route one unit from its placement, then time it at both corners
PNR_CORNERS := WC BC
SYN_STAGE = $(UNIT)_$(CONFIG)/base
PNR_REPORTS = $(SYN_DIR)/reports/asap7/$(SYN_STAGE)
PNR_FINAL = $(abspath $(SYN_DIR))/logs/asap7/$(SYN_STAGE)/6_report.log \
  $(abspath $(SYN_DIR))/results/asap7/$(SYN_STAGE)/6_final.sdc

# Layouts of the whole block, as unit:config or unit:config:NAME=VALUE,...
# Units past 40,000 cells at the full size are laid out at the four-beam size
# where their per-beam state sets the size, and the parents part by part.
PNR_LAYOUTS ?= mfrb_ctrl:full mfrb_ingest:full mfrb_rfi:full mfrb_norm:full mfrb_inj:full \
  mfrb_decim_pass:full:OUT_PASS=1 mfrb_decim_pass:full:OUT_PASS=2 mfrb_cluster:full4 mfrb_cq:full \
  mfrb_cutout:full mfrb_out:full mfrb_mm_rd:full mfrb_mm_wr:full \
  mfrb_ring_pack:full mfrb_ring_fill:full mfrb_ring_issue:full4 mfrb_ring_track:full4 \
  mfrb_fdmt_sched:full4 mfrb_fdmt_reader:full4 \
  mfrb_fdmt_on_inbuf:full mfrb_fdmt_on_iter:full mfrb_fdmt_on_init:full mfrb_fdmt_on_lanes:full \
  mfrb_fdmt_on_hist:full4 mfrb_fdmt_on_buf:full mfrb_fdmt_on_out:full \
  mfrb_fdmt_off_slot:full mfrb_fdmt_off_iter:full mfrb_fdmt_off_lanes:full mfrb_fdmt_off_buf:full \
  mfrb_fdmt_off_code:full mfrb_fdmt_off_write:full mfrb_fdmt_off_ring:full mfrb_fdmt_off_prefetch:full \
  mfrb_trial_ctx:full mfrb_trial_fetch:full mfrb_trial_stats:full mfrb_trial_snr:full mfrb_trial_wr:full \
  mfrb_trial_box_sum:full mfrb_trial_box_lane:full mfrb_trial_peak:full
PNR_JOBS ?= 1
PNR_ALL_DIR = $(BUILD)/pnr

# Lay out every unit of PNR_LAYOUTS, or the one unit given by UNIT
pnr:
	@$(call require,yosys)
	@$(call require,$(PYTHON))
	@test -n "$${FLOW_HOME:-}" || { echo "make: FLOW_HOME is not set" >&2; exit 1; }
	@$(call require_file,$(LIST_DIR)/$(CONFIG).f)
ifeq ($(UNIT),mfrb_top)
	bash syn/pnr_all.sh $(PNR_ALL_DIR) $(PNR_JOBS) $(PNR_LAYOUTS)
else
	mkdir -p $(SYN_DIR)
	rm -f $(PNR_REPORTS)/route_figures.txt
	$(SYN_FLOW) $(PNR_FINAL)
	$(SYN_FLOW) RUN_SCRIPT=$(CURDIR)/syn/route_sta.tcl RUN_LOG_NAME_STEM=6_route_sta run
	$(PYTHON) syn/pnr_report.py $(PNR_REPORTS) --corners $(PNR_CORNERS) --unit $(SYN_TAG)
endif

# Time a parent's unit boundaries with its leaf units as abstracts
# A unit laid out by sub-module is a parent of its parts. Its own logic is
# mapped with the logic of the parent above, so only the leaves need abstracts.
STA_PARENT ?= mfrb_top
STA_UNITS.mfrb_top := mfrb_ctrl mfrb_ingest mfrb_rfi mfrb_norm mfrb_inj mfrb_decim mfrb_ring_writer \
  mfrb_fdmt mfrb_trial mfrb_cluster mfrb_cq mfrb_cutout mfrb_out mfrb_mm
STA_UNITS.mfrb_fdmt := mfrb_fdmt_sched mfrb_fdmt_reader mfrb_fdmt_on mfrb_fdmt_off
STA_UNITS.mfrb_fdmt_on := mfrb_fdmt_on_inbuf mfrb_fdmt_on_iter mfrb_fdmt_on_init mfrb_fdmt_on_lanes \
  mfrb_fdmt_on_hist mfrb_fdmt_on_buf mfrb_fdmt_on_out
STA_UNITS.mfrb_fdmt_off := mfrb_fdmt_off_slot mfrb_fdmt_off_iter mfrb_fdmt_off_lanes mfrb_fdmt_off_buf \
  mfrb_fdmt_off_code mfrb_fdmt_off_write mfrb_fdmt_off_ring mfrb_fdmt_off_prefetch
STA_UNITS.mfrb_trial := mfrb_trial_ctx mfrb_trial_fetch mfrb_trial_stats mfrb_trial_snr mfrb_trial_wr \
  mfrb_trial_box mfrb_trial_peak
STA_UNITS.mfrb_trial_box := mfrb_trial_box_sum mfrb_trial_box_lane
STA_UNITS.mfrb_ring_writer := mfrb_ring_pack mfrb_ring_fill mfrb_ring_issue
STA_UNITS.mfrb_mm := mfrb_mm_rd mfrb_mm_wr
sta_leaves = $(foreach unit,$(STA_UNITS.$(1)),$(if $(STA_UNITS.$(unit)),$(call sta_leaves,$(unit)),$(unit)))
STA_LEAVES = $(call sta_leaves,$(STA_PARENT))
STA_DIR = $(BUILD)/top_sta/$(STA_PARENT)-$(CONFIG)
STA_ABSTRACT = $(abspath $(BUILD))/syn/UNIT-$(CONFIG)/reports/asap7/UNIT_$(CONFIG)/base/abstract_CORNER.lib
STA_ABSTRACT_LEF = $(abspath $(BUILD))/syn/UNIT-$(CONFIG)/reports/asap7/UNIT_$(CONFIG)/base/UNIT.lef
STA_MEM_LIMIT ?= 6442450944
STA_THREADS ?= 2
STA_ENV = MFRB_PARENT=$(STA_PARENT) MFRB_UNITS="$(STA_LEAVES)" MFRB_STA_DIR=$(STA_DIR) \
  MFRB_ABSTRACT=$(STA_ABSTRACT) MFRB_ABSTRACT_LEF=$(STA_ABSTRACT_LEF) MFRB_SDC=$(CURDIR)/syn/constraint.sdc

top-sta:
	@$(call require,yosys)
	@$(call require,openroad)
	@$(call require,sta)
	@test -n "$${FLOW_HOME:-}" || { echo "make: FLOW_HOME is not set" >&2; exit 1; }
	@test -n "$(STA_UNITS.$(STA_PARENT))" || { echo "make: no unit list for $(STA_PARENT)" >&2; exit 1; }
	@$(call require_file,$(LIST_DIR)/$(CONFIG).f)
	mkdir -p $(STA_DIR)
	@echo "top-sta: $(STA_PARENT) over $(words $(STA_LEAVES)) leaf units"
	$(STA_ENV) MFRB_FILE_LIST=$(LIST_DIR)/$(CONFIG).f MFRB_CORNERS="$(PNR_CORNERS)" prlimit --as=$(STA_MEM_LIMIT) \
	  yosys -q -l $(STA_DIR)/glue.log -c syn/top_glue.tcl
	@! grep "Resizing cell port" $(STA_DIR)/glue.log || \
	  { echo "top-sta: FAIL, the unit instances above differ in port widths from their abstracts" >&2; exit 1; }
	$(STA_ENV) prlimit --as=$(STA_MEM_LIMIT) openroad -no_init -no_splash -threads $(STA_THREADS) \
	  -log $(STA_DIR)/buffer.log -exit syn/top_buffer.tcl
	status=0; \
	for corner in $(PNR_CORNERS); do \
	  $(STA_ENV) MFRB_CORNER=$$corner sta -no_init -no_splash -exit syn/top_sta.tcl || status=1; \
	done; \
	exit $$status

# Search every unit, part and parent for paths between ports, then check the
# arrival shares of syn/constraint.sdc against them
SHARE_UNITS := mfrb_ctrl mfrb_ingest mfrb_rfi mfrb_norm mfrb_inj mfrb_decim mfrb_ring_writer mfrb_trial \
  mfrb_cluster mfrb_cq mfrb_cutout mfrb_out mfrb_mm mfrb_fdmt_sched mfrb_fdmt_reader mfrb_fdmt_on mfrb_fdmt_off \
  mfrb_mm_rd mfrb_mm_wr \
  mfrb_fdmt_on_inbuf mfrb_fdmt_on_iter mfrb_fdmt_on_init mfrb_fdmt_on_lanes mfrb_fdmt_on_hist mfrb_fdmt_on_buf \
  mfrb_fdmt_on_out mfrb_fdmt_on_subq mfrb_fdmt_on_hist_col mfrb_fdmt_off_slot mfrb_fdmt_off_iter \
  mfrb_fdmt_off_lanes mfrb_fdmt_off_buf mfrb_fdmt_off_code mfrb_fdmt_off_write mfrb_fdmt_off_ring \
  mfrb_fdmt_off_prefetch mfrb_fdmt_off_fifo \
  mfrb_trial_ctx mfrb_trial_gap mfrb_trial_fetch mfrb_trial_box mfrb_trial_box_sum mfrb_trial_box_lane \
  mfrb_trial_peak mfrb_trial_snr mfrb_trial_stats mfrb_trial_wr mfrb_fifo mfrb_fifo_ram mfrb_ring_pack \
  mfrb_ring_fill mfrb_ring_issue mfrb_ring_track mfrb_ring_gapq mfrb_cutout_adm mfrb_cutout_copy mfrb_cq_fifo
SHARE_PARENTS := mfrb_top mfrb_fdmt mfrb_fdmt_on mfrb_fdmt_off mfrb_trial mfrb_trial_box mfrb_ring_writer \
  mfrb_cutout mfrb_mm
SHARE_DIR = $(BUILD)/share
SHARE_MEM_LIMIT ?= 3500000000

share-check:
	@$(call require,yosys)
	@$(call require,$(PYTHON))
	@$(call require_file,$(LIST_DIR)/small.f)
	mkdir -p $(SHARE_DIR)
	rm -f $(SHARE_DIR)/*.paths
	for entry in $(addsuffix :unit,$(SHARE_UNITS)) $(addsuffix :parent,$(SHARE_PARENTS)); do \
	  name=$${entry%:*}; mode=$${entry#*:}; \
	  echo "share-check: searching $$name ($$mode)"; \
	  MFRB_UNIT=$$name MFRB_MODE=$$mode MFRB_FILE_LIST=$(LIST_DIR)/small.f MFRB_OUT=$(SHARE_DIR)/$$name-$$mode.json \
	    prlimit --as=$(SHARE_MEM_LIMIT) yosys -q -l $(SHARE_DIR)/$$name-$$mode.log -c syn/port_paths.tcl || exit 1; \
	  $(PYTHON) syn/port_paths.py paths $(SHARE_DIR)/$$name-$$mode.json $$name $$mode \
	    --out $(SHARE_DIR)/$$name-$$mode.paths || exit 1; \
	  rm -f $(SHARE_DIR)/$$name-$$mode.json; \
	done
	$(PYTHON) syn/port_paths.py check syn/constraint.sdc $(SHARE_DIR)/*.paths

# Format the given files in the house style
format:
	@$(call require,verible-verilog-format)
	@test -n "$(FILES)" || { echo "make: name the files with FILES=..." >&2; exit 1; }
	verible-verilog-format --inplace $(VERIBLE_FLAGS) $(FILES)

clean:
	rm -rf $(BUILD)
