# Veery-NBLDPC build and test targets
SHELL    := /bin/bash
BUILD    ?= build
FILELIST := rtl/vy_nbldpc.f
TOP      := vy_nbldpc
PYTHON   ?= python3
JOBS     ?= $(shell nproc)

.PHONY: all lint elab test test-model test-cnp test-top formal synth mutants accuracy clean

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

# Every dv/formal/*/*.sby, proofs that fail on a listed known issue named here
FORMAL_KNOWN_FAIL :=

formal:
	$(PYTHON) scripts/run_formal.py --build $(BUILD)/formal --jobs $(JOBS) \
	  $(addprefix --known-fail ,$(FORMAL_KNOWN_FAIL))

# Slow-corner libraries of the standard cells and the memory macros
ASAP7_LIB := $(FLOW_HOME)/platforms/asap7/lib/NLDM
STA_LIBS  := $(wildcard $(ASAP7_LIB)/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*) \
             $(ASAP7_LIB)/fakeregfile_128x64.lib $(ASAP7_LIB)/fakeram_256x64.lib
SYNTH_TOP ?= vy_nbldpc
SYNTH_PARTS := $(if $(filter vy_nbldpc,$(SYNTH_TOP)),vy_cnp_lane vy_vnp_lane) $(SYNTH_TOP)
SYNTH_DIR := $(abspath $(BUILD))/synth_$(SYNTH_TOP)

# The whole design is synthesized as three parts in parallel (each lane once, the
# top with the lanes as black boxes) and timed as one linked netlist
synth:
	$(MAKE) -j3 $(addprefix synth-part-,$(SYNTH_PARTS))
	VY_LIBS="$(STA_LIBS)" VY_TOP=$(SYNTH_TOP) VY_ROOT=$(CURDIR) \
	  VY_NETLIST="$(foreach part,$(SYNTH_PARTS),$(SYNTH_DIR)/$(part)/results/asap7/$(part)/base/1_2_yosys.v)" \
	  sta -no_init -exit syn/sta.tcl > $(SYNTH_DIR)/sta.log
	$(PYTHON) syn/check_synth.py $(SYNTH_DIR) $(SYNTH_PARTS)

synth-part-%:
	mkdir -p $(SYNTH_DIR)/$*
	cd $(SYNTH_DIR)/$* && $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  DESIGN_NAME=$* NUM_CORES=$(JOBS) synth > flow.log 2>&1

# Fixed point against floating-point EMS at step 2, 2,000 codewords per point
accuracy:
	$(PYTHON) dv/model/accuracy.py --snr 10.0 10.2 10.4 10.6
	$(PYTHON) dv/model/accuracy.py --snr 9.6 9.8 --seed 2027

mutants:
	$(PYTHON) scripts/run_mutants.py --jobs $(JOBS) --build $(abspath $(BUILD))/mutants

clean:
	rm -rf $(BUILD)
