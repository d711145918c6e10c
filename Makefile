# Jinghu-RDC build targets

SHELL := /bin/bash
PYTHON ?= python3
BUILD ?= build
export TMPDIR ?= /tmp

RTL_FILES := $(shell grep -v '^//' rtl/jh_rdc.f)
BUILDS := BUILD_LARGE BUILD_SMALL

.PHONY: all lint test elab formal mutants coverage clean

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

# Yosys reads the whole design and checks its structure
elab:
	@mkdir -p $(BUILD)/elab
	@for build in $(BUILDS); do \
	  echo "[elab] yosys read_slang BUILD=$$build"; \
	  yosys -q -l $(BUILD)/elab/yosys_$$build.log \
	    -p "read_slang -D SYNTHESIS -Irtl $(RTL_FILES) --top jh_rdc -G jh_rdc.BUILD=jh_pkg::$$build; script syn/elab_check.ys" \
	    || exit 1; \
	done
	@echo "[elab] clean"

# Self-checking unit and top-level tests
test:
	JH_BUILD=$(abspath $(BUILD)) $(PYTHON) -m pytest -q -rxXs dv/tests

mutants:
	$(PYTHON) scripts/mutants.py run

clean:
	rm -rf $(BUILD)
