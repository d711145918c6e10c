# Jinghu-RDC build targets

SHELL := /bin/bash
PYTHON ?= python3
BUILD ?= build
JOBS ?= auto
export TMPDIR ?= /tmp

RTL_FILES := $(shell grep -v '^//' rtl/jh_rdc.f)
BUILDS := BUILD_LARGE BUILD_SMALL

.PHONY: all lint test test-top-long elab formal mutants coverage clean $(ELAB_TARGETS)

all: lint elab test

# Verilator -Wall and slang on each shipped build
lint:
	@for build in $(BUILDS); do \
	  echo "[lint] verilator -Wall BUILD=$$build"; \
	  index=$$([ $$build = BUILD_LARGE ] && echo 0 || echo 1); \
	  verilator --lint-only -Wall -Irtl rtl/lint.vlt $(RTL_FILES) \
	    --top-module jh_rdc -GBUILD=$$index || exit 1; \
	  echo "[lint] slang BUILD=$$build"; \
	  slang -q -Irtl $(RTL_FILES) --top jh_rdc -G jh_rdc.BUILD=jh_pkg::$$build || exit 1; \
	done
	@echo "[lint] clean"

# Yosys reads the whole design and checks its structure, one build a job
ELAB_TARGETS := $(addprefix elab-,$(BUILDS))

elab: $(ELAB_TARGETS)
	@echo "[elab] clean"

elab-%:
	@mkdir -p $(BUILD)/elab
	@echo "[elab] yosys read_slang $*"
	@yosys -q -l $(BUILD)/elab/yosys_$*.log \
	  -p "read_slang -D SYNTHESIS --no-proc --unroll-limit=1000000 -Irtl $(RTL_FILES) --top jh_rdc -G jh_rdc.BUILD=jh_pkg::$*; script syn/elab_check.ys"
	@echo "[elab] $* clean"

# Self-checking unit and top-level tests
test:
	JH_BUILD=$(abspath $(BUILD)) $(PYTHON) -m pytest -q -rxXs -n $(JOBS) --dist loadfile dv/tests

# Every top-level scenario (noisy, full rate, back-pressure, recovery, overload, latency), outside CI
test-top-long:
	JH_BUILD=$(abspath $(BUILD)) JH_TOP_SCENARIOS=base,noisy,fullrate,backpressure,recovery,overload,latency \
	  $(PYTHON) -m pytest -q -rxXs -s dv/tests/test_top.py

mutants:
	$(PYTHON) scripts/mutants.py run

clean:
	rm -rf $(BUILD)

# Synthesis and post-synthesis timing on ASAP7, outside CI
SYNTH_HOME ?= $(abspath $(BUILD))/synth
SYNTH_CORES ?= 2
UNIT ?= jh_rdc
SYNTH_WORK = $(SYNTH_HOME)/$(UNIT)
SYNTH_REPORTS = $(SYNTH_WORK)/reports/asap7/$(UNIT)/base
FLOW_MAKE = TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  JH_ROOT=$(CURDIR) JH_TOP=$(UNIT) WORK_HOME=$(SYNTH_WORK) NUM_CORES=$(SYNTH_CORES)

.PHONY: synth synth-unit

synth:
	$(MAKE) synth-unit UNIT=jh_rdc

synth-unit:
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
	@grep '^corner' $(SYNTH_REPORTS)/synth_timing.rpt
	@echo "[synth] reports in $(SYNTH_REPORTS)"
