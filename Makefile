# Veery-NBLDPC build and test targets
SHELL    := /bin/bash
BUILD    ?= build
FILELIST := rtl/vy_nbldpc.f
TOP      := vy_nbldpc
PYTHON   ?= python3
JOBS     ?= $(shell nproc)

.PHONY: all lint elab test test-model test-cnp test-top synth clean

all: lint elab test

# UNUSEDPARAM is waived because vy_pkg defines constants that not every build uses
lint:
	verilator --lint-only -Wall -Wno-UNUSEDPARAM -F $(FILELIST) --top-module $(TOP)
	slang --quiet -F $(FILELIST) --top $(TOP)

elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys
	$(PYTHON) syn/check_elab.py $(BUILD)/elab/yosys.log

test:
	mkdir -p $(BUILD)
	$(PYTHON) dv/run_tests.py --build $(BUILD) --jobs $(JOBS)

test-model:
	$(PYTHON) -m pytest -q dv/model/tests

test-cnp:
	$(PYTHON) dv/cnp_tb/run_cnp.py

test-top:
	$(PYTHON) dv/tb/run_top.py

clean:
	rm -rf $(BUILD)
