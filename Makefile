# Jinghu-RDC build targets

SHELL := /bin/bash
PYTHON ?= python3
BUILD ?= build
COVERAGE ?= 0
CORES := $(shell nproc)
JOBS ?= $(CORES)
TOP_JOBS ?= 2
# Top-level scenarios of make test, each for both builds or as build-scenario for one. The
# three large-build ones load the loop at full rate, combine reads and split a sector, and
# the last two read past the frequency limit and start reads 1 or 2 clocks after a fall.
TOP_SCENARIOS ?= base,large-fullrate,large-combine,large-split,reset_outputs,gate_error_tuser,lock_range,offset_gap_window
export TMPDIR ?= /tmp

RTL_FILES := $(shell grep -v '^//' rtl/jh_rdc.f)
BUILDS := BUILD_LARGE BUILD_SMALL
INDEX_BUILD_LARGE := 0
INDEX_BUILD_SMALL := 1

VERILATOR_LINT := $(addprefix lint-verilator-,$(BUILDS))
SLANG_LINT := $(addprefix lint-slang-,$(BUILDS))
LINT_TARGETS := $(VERILATOR_LINT) $(SLANG_LINT)
ELAB_TARGETS := $(addprefix elab-,$(BUILDS))

.PHONY: all lint lint-mutants test formal test-top-long elab coverage mutants clean $(LINT_TARGETS) $(ELAB_TARGETS)

all: lint elab test formal

# Verilator -Wall and slang on each shipped build, one target each so that make -j runs them together
lint: $(LINT_TARGETS) lint-mutants
	@echo "[lint] clean"

# Every mutant row must still find its line, or its run would fail late in CI
lint-mutants:
	@$(PYTHON) scripts/mutants.py check

$(VERILATOR_LINT): lint-verilator-%:
	@echo "[lint] verilator -Wall $*"
	@start=$$SECONDS; \
	  verilator --lint-only -Wall -Irtl rtl/lint.vlt $(RTL_FILES) \
	    --top-module jh_rdc -GBUILD=$(INDEX_$*) && \
	  echo "[lint] verilator $* clean in $$((SECONDS - start)) s"

$(SLANG_LINT): lint-slang-%:
	@echo "[lint] slang $*"
	@slang -q -Irtl $(RTL_FILES) --top jh_rdc -G jh_rdc.BUILD=jh_pkg::$*
	@echo "[lint] slang $* clean"

# Yosys keeps the hierarchy and checks every module on its own, then the combinational
# paths between the ports of all modules together (see syn/elab_check.ys). slang rejects an
# instance input left open, which the per-module checks cannot see.
ELAB_READ := read_slang -D SYNTHESIS --no-proc --keep-hierarchy --unroll-limit=1000000 \
  -Werror=unconnected-input-port -Werror=empty-input-connection -Irtl $(RTL_FILES) --top jh_rdc

elab: $(ELAB_TARGETS)
	@echo "[elab] clean"

$(ELAB_TARGETS): elab-%:
	@mkdir -p $(BUILD)/elab
	@echo "[elab] yosys read_slang $*"
	@start=$$SECONDS; \
	  yosys -q -l $(BUILD)/elab/yosys_$*.log \
	    -p "$(ELAB_READ) -G jh_rdc.BUILD=jh_pkg::$*; script syn/elab_check.ys" && \
	  echo "[elab] $* clean in $$((SECONDS - start)) s"

# Self-checking unit and top-level tests, one file a worker, slowest files first (see dv/tests/conftest.py)
test:
	JH_BUILD=$(abspath $(BUILD)) JH_COVERAGE=$(COVERAGE) JH_TOP_SCENARIOS=$(TOP_SCENARIOS) \
	  $(PYTHON) -m pytest -q -rxXs -p no:cacheprovider \
	  --durations=20 -n $(JOBS) --dist loadfile --no-loadscope-reorder --ignore-glob='*_formal.py' dv/tests

# SymbiYosys proofs, each with the Verilator run of the same properties as concurrent SVA
formal:
	JH_BUILD=$(abspath $(BUILD)) JH_COVERAGE=$(COVERAGE) $(PYTHON) -m pytest -q -rxXs -p no:cacheprovider \
	  -n $(JOBS) --dist loadfile dv/tests/test_isched_formal.py dv/tests/test_ldpc_formal.py \
	  dv/tests/test_ldpc_enc_formal.py

# Every top-level scenario, the corner cases included, outside CI
test-top-long:
	JH_BUILD=$(abspath $(BUILD)) JH_TOP_SCENARIOS=all \
	  $(PYTHON) -m pytest -q -rxXs -s -n $(TOP_JOBS) --dist loadgroup dv/tests/test_top.py

# Throughput run outside CI: chunks at full rate at the edge of the load condition, two at a
# time and one build after the other, then the totals over the chunks that passed on the present
# commit. A chunk keeps its model case while dv/model is unchanged, so a rerun only simulates.
THROUGHPUT_CHUNKS ?= 10
THROUGHPUT_FIRST ?= 0
THROUGHPUT_JOBS ?= 2
.PHONY: throughput
throughput:
	@for build in large small; do \
	  echo "[throughput] $$build build, chunks $(THROUGHPUT_FIRST) to $$(($(THROUGHPUT_FIRST) + $(THROUGHPUT_CHUNKS) - 1))"; \
	  JH_BUILD=$(abspath $(BUILD)) JH_THROUGHPUT_CHUNKS=$(THROUGHPUT_CHUNKS) JH_THROUGHPUT_FIRST=$(THROUGHPUT_FIRST) \
	    $(PYTHON) -m pytest -q -rxXs -s -p no:cacheprovider -n $(THROUGHPUT_JOBS) dv/tests/test_top.py \
	    -k "test_throughput and $$build and not total" || exit 1; \
	done
	JH_BUILD=$(abspath $(BUILD)) JH_THROUGHPUT_CHUNKS=$(THROUGHPUT_CHUNKS) \
	  $(PYTHON) -m pytest -q -rxXs -s -p no:cacheprovider dv/tests/test_top.py -k test_throughput_total

# Scheduler timeline alone over edge-of-load streams and the design review's patterns, in seeded
# chunks on THROUGHPUT_JOBS jobs, outside CI. THROUGHPUT_MODEL_ARGS passes --sectors, --seed and
# the other options of the script.
.PHONY: throughput-model
throughput-model:
	mkdir -p $(BUILD)
	$(PYTHON) scripts/throughput_model.py --jobs $(THROUGHPUT_JOBS) \
	  --record $(abspath $(BUILD))/throughput_model.jsonl $(THROUGHPUT_MODEL_ARGS)

# Overload run outside CI: noisy chunks at full rate beyond the load condition, two at a time
# and one build after the other, then the totals over the chunks of the present commit. A failed
# chunk keeps its result for the totals, so both builds run before the target fails.
OVERLOAD_CHUNKS ?= 10
OVERLOAD_FIRST ?= 0
OVERLOAD_JOBS ?= 2
.PHONY: overload
overload:
	@status=0; \
	for build in large small; do \
	  echo "[overload] $$build build, chunks $(OVERLOAD_FIRST) to $$(($(OVERLOAD_FIRST) + $(OVERLOAD_CHUNKS) - 1))"; \
	  JH_BUILD=$(abspath $(BUILD)) JH_OVERLOAD_CHUNKS=$(OVERLOAD_CHUNKS) JH_OVERLOAD_FIRST=$(OVERLOAD_FIRST) \
	    $(PYTHON) -m pytest -q -rxXs -s -p no:cacheprovider -n $(OVERLOAD_JOBS) dv/tests/test_top.py \
	    -k "test_overload and $$build and not total" || status=1; \
	done; \
	JH_BUILD=$(abspath $(BUILD)) JH_OVERLOAD_CHUNKS=$(OVERLOAD_CHUNKS) \
	  $(PYTHON) -m pytest -q -rxXs -s -p no:cacheprovider dv/tests/test_top.py -k test_overload_total \
	  || status=1; \
	exit $$status

# Recovery rate of four-read combining in the read model alone, outside CI. Each chunk is one seed,
# and finished chunks go to the record file, so a run stopped early resumes on the same commit.
MODEL_JOBS ?= 3
.PHONY: recovery-rate
recovery-rate:
	mkdir -p $(BUILD)
	$(PYTHON) scripts/recovery_rate.py --jobs $(MODEL_JOBS) \
	  --record $(abspath $(BUILD))/recovery_rate.jsonl $(RECOVERY_ARGS)

# Loss of timing lock in the read model at two sets of tracking gains, outside CI
.PHONY: lock-loss
lock-loss:
	mkdir -p $(BUILD)
	$(PYTHON) scripts/lock_loss.py --jobs $(MODEL_JOBS) \
	  --record $(abspath $(BUILD))/lock_loss.jsonl $(LOCK_LOSS_ARGS)

# Fixed-point loss of the loop against its floating-point twin in the read model, outside CI
# (3,000 sectors at each SNR take many hours; FIXED_POINT_ARGS can cut them)
.PHONY: fixed-point-loss
fixed-point-loss:
	mkdir -p $(BUILD)
	$(PYTHON) scripts/fixed_point_loss.py --jobs $(MODEL_JOBS) \
	  --record $(abspath $(BUILD))/fixed_point_loss.jsonl $(FIXED_POINT_ARGS)

# Line, branch and cover-point coverage of the RTL from the runs of `make test COVERAGE=1`
coverage:
	JH_BUILD=$(abspath $(BUILD)) $(PYTHON) scripts/coverage.py

# Every mutant row, test or proof. Test rows reuse the testbenches of `make test`, so give
# them the same COVERAGE setting
mutants:
	JH_BUILD=$(abspath $(BUILD)) JH_COVERAGE=$(COVERAGE) $(PYTHON) scripts/mutants.py run

clean:
	rm -rf $(BUILD)

# RAM macros of each unit and their fill, from the slang elaboration with the ASAP7 macros
.PHONY: macros
macros:
	JH_BUILD=$(abspath $(BUILD)) $(PYTHON) scripts/ram_macros.py

# Synthesis and post-synthesis timing on ASAP7, outside CI
SYNTH_HOME ?= $(abspath $(BUILD))/synth
SYNTH_CORES ?= 2
UNIT ?= jh_rdc
# Build of the flow's top (large or small). A unit with no build parameter of its own, a leaf
# or the Viterbi engine, is taken at its default widths, which are the large build's.
FLOW_BUILD ?= large
FLOW_BUILD_PARAM = $(if $(filter small,$(FLOW_BUILD)),jh_pkg::BUILD_SMALL,jh_pkg::BUILD_LARGE)
FLOW_HAS_BUILD = $(shell grep -ls 'jh_build_e BUILD' rtl/$(UNIT).sv)
SYNTH_WORK = $(SYNTH_HOME)/$(UNIT)-$(FLOW_BUILD)
SYNTH_REPORTS = $(SYNTH_WORK)/reports/asap7/$(UNIT)/base
FLOW_MAKE = TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  JH_ROOT=$(CURDIR) JH_TOP=$(UNIT) JH_BUILD_PARAM=$(FLOW_BUILD_PARAM) WORK_HOME=$(SYNTH_WORK) \
  NUM_CORES=$(SYNTH_CORES)

.PHONY: synth synth-unit pnr flow-build-check

flow-build-check:
	@test "$(FLOW_BUILD)" = large -o "$(FLOW_BUILD)" = small || { echo "[flow] FLOW_BUILD is large or small"; exit 1; }
	@test "$(FLOW_BUILD)" = large -o -n "$(FLOW_HAS_BUILD)" || \
	  { echo "[flow] $(UNIT) has no build parameter and is taken in the large build only"; exit 1; }
	@echo "[flow] $(UNIT), $(FLOW_BUILD) build"

synth:
	$(MAKE) synth-unit UNIT=jh_rdc

synth-unit: flow-build-check
	@test -d "$(FLOW_HOME)" || { echo "[synth] FLOW_HOME does not name the OpenROAD flow"; exit 1; }
	@mkdir -p $(SYNTH_WORK)
	@echo "[synth] $(UNIT) in $(SYNTH_WORK)"
	cd $(SYNTH_WORK) && $(FLOW_MAKE) synth
	@echo "[synth] post-synthesis timing of $(UNIT)"
	cd $(SYNTH_WORK) && set -o pipefail && $(FLOW_MAKE) RUN_SCRIPT=$(CURDIR)/syn/synth_timing.tcl \
	  RUN_LOG_NAME_STEM=1_3_synth_timing run
	@for report in synth_stat.txt synth_cells.rpt synth_timing.rpt; do \
	  test -s $(SYNTH_REPORTS)/$$report || { echo "[synth] missing $(SYNTH_REPORTS)/$$report"; exit 1; }; \
	done
	@grep -e '^corner' -e '^macro total' $(SYNTH_REPORTS)/synth_timing.rpt
	@echo "[synth] reports in $(SYNTH_REPORTS)"

# Layout of one unit with the stock flow, from the same config and SDC. A unit over
# 40,000 cells needs more memory and time than this machine gives a layout.
PNR_LOGS = $(SYNTH_WORK)/logs/asap7/$(UNIT)/base
PNR_RESULTS = $(SYNTH_WORK)/results/asap7/$(UNIT)/base
pnr: flow-build-check
	@test -d "$(FLOW_HOME)" || { echo "[pnr] FLOW_HOME does not name the OpenROAD flow"; exit 1; }
	@test "$(UNIT)" != jh_rdc || { echo "[pnr] name a unit with UNIT=<unit>"; exit 1; }
	@mkdir -p $(SYNTH_WORK)
	@echo "[pnr] $(UNIT) in $(SYNTH_WORK): floorplan, place, CTS, route and final report"
	cd $(SYNTH_WORK) && $(FLOW_MAKE) $(PNR_LOGS)/6_report.log $(PNR_RESULTS)/6_final.sdc
	@echo "[pnr] post-route timing of $(UNIT)"
	cd $(SYNTH_WORK) && set -o pipefail && $(FLOW_MAKE) RUN_SCRIPT=$(CURDIR)/syn/pnr_timing.tcl \
	  RUN_LOG_NAME_STEM=6_2_pnr_timing run
	@for report in 6_finish.rpt pnr_timing.rpt; do \
	  test -s $(SYNTH_REPORTS)/$$report || { echo "[pnr] missing $(SYNTH_REPORTS)/$$report"; exit 1; }; \
	done
	@grep -q '^pnr_timing: done' $(PNR_LOGS)/6_2_pnr_timing.log || { echo "[pnr] timing script failed"; exit 1; }
	@for section in 'route drc' 'route nets' 'cells' 'die' 'corner WC' 'corner BC' 'power WC' 'power BC'; do \
	  grep -q "^$$section" $(SYNTH_REPORTS)/pnr_timing.rpt || { echo "[pnr] no '$$section' line in pnr_timing.rpt"; exit 1; }; \
	done
	@grep -e '^route' -e '^cells' -e '^die' -e '^corner' -e '^power' $(SYNTH_REPORTS)/pnr_timing.rpt
	@echo "[pnr] reports in $(SYNTH_REPORTS)"

# Gate-level run of one unit in Icarus, started from X, outside CI. It takes the routed
# netlist of `make pnr UNIT=<unit>` when there is one, and otherwise the synthesized one of
# `make synth-unit UNIT=<unit>` of the large build, which the gate testbenches assume. The whole
# block has no gate testbench, so the default UNIT runs the register unit.
GATE_UNIT = $(if $(filter jh_rdc,$(UNIT)),jh_regs,$(UNIT))
GATE_TB = tb_$(patsubst jh_%,%,$(GATE_UNIT))_gate
GATE_RESULTS = $(SYNTH_HOME)/$(GATE_UNIT)-large/results/asap7/$(GATE_UNIT)/base
GATE_NETLIST = $(firstword $(wildcard $(GATE_RESULTS)/6_final.v) $(GATE_RESULTS)/1_2_yosys.v)
GATE_KIND = $(if $(filter %/6_final.v,$(GATE_NETLIST)),routed,synthesized)
GATE_CELLS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell

.PHONY: gate
gate:
	@test -s dv/tb/gate/$(GATE_TB).sv || { echo "[gate] no gate testbench dv/tb/gate/$(GATE_TB).sv for $(GATE_UNIT)"; exit 1; }
	@test -s $(GATE_NETLIST) || { echo "[gate] no netlist in $(GATE_RESULTS), run make synth-unit UNIT=$(GATE_UNIT)"; exit 1; }
	@test -d "$(GATE_CELLS)" || { echo "[gate] no cell models in $(GATE_CELLS), set FLOW_HOME"; exit 1; }
	@echo "[gate] $(GATE_UNIT), $(GATE_KIND) netlist $(GATE_NETLIST)"
	@mkdir -p $(BUILD)/gate
	iverilog -g2012 -o $(BUILD)/gate/$(GATE_TB).vvp -s $(GATE_TB) dv/tb/gate/$(GATE_TB).sv \
	  $(GATE_NETLIST) $(wildcard $(GATE_CELLS)/*RVT*.v) $(GATE_CELLS)/empty.v
	vvp -n $(BUILD)/gate/$(GATE_TB).vvp
