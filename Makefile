# Veery-NBLDPC build and test targets
SHELL    := /bin/bash
BUILD    ?= build
FILELIST := rtl/vy_nbldpc.f
TOP      := vy_nbldpc
PYTHON   ?= python3
JOBS     ?= $(shell nproc)

.PHONY: all lint elab test test-model test-cnp test-top test-track coverage formal soak synth synth-block gate gate-netlist gate-models \
        gate-smoke gate-soft gate-reset gate-reset-top gate-reset-cnp gate-reset-vnp gate-track gate-track-netlist \
        gate-track-models gate-track-reset gate-track-smoke pnr budget-check mutants accuracy track-quality clean

all: lint elab test

# Both blocks of the repository: the decoder and the read-reference tracker
BLOCK_TOPS := $(TOP) vy_track

# UNUSEDPARAM is waived because the packages define constants that not every build uses
lint:
	for top in $(BLOCK_TOPS); do \
	  verilator --lint-only -Wall -Wno-UNUSEDPARAM -F rtl/$$top.f --top-module $$top || exit 1; \
	  slang --quiet -F rtl/$$top.f --top $$top || exit 1; done

elab:
	for top in $(BLOCK_TOPS); do \
	  mkdir -p $(BUILD)/elab/$$top; \
	  sed "s#build/elab#$(BUILD)/elab/$$top#g; s#vy_nbldpc#$$top#g" syn/elab.ys > $(BUILD)/elab/$$top/elab.ys; \
	  yosys -q -l $(BUILD)/elab/$$top/yosys.log -s $(BUILD)/elab/$$top/elab.ys || exit 1; \
	  $(PYTHON) syn/check_elab.py $(BUILD)/elab/$$top/yosys.log $$top || exit 1; done

# The runners take one job per core within the free memory, unless JOBS is given
RUN_JOBS = $(if $(filter command line environment,$(origin JOBS)),--jobs $(JOBS))

# The suites of dv/run_tests.py run side by side, and the cases of each share one build
# With COVERAGE=1 the suites of make test run on coverage builds, and make coverage
# reports on their data instead of running them a second time
test:
	mkdir -p $(BUILD)
	$(PYTHON) dv/run_tests.py --build $(BUILD) $(RUN_JOBS) $(if $(COVERAGE),--coverage)

# Fails on a figure under 90 % as well as on a missed cover point
coverage:
	mkdir -p $(BUILD)
	$(PYTHON) scripts/coverage.py --build $(BUILD)/coverage $(RUN_JOBS) \
	  $(if $(COVERAGE),--report-only)

test-model:
	$(PYTHON) -m pytest -q dv/model/tests

test-cnp:
	$(PYTHON) dv/cnp_tb/run_cnp.py

test-top:
	$(PYTHON) dv/tb/run_top.py

test-track:
	$(PYTHON) dv/track_tb/run_track.py --build $(BUILD)/track

# Job-flow cases on more seeds than make test runs
SOAK_CASES := $(basename $(notdir $(wildcard dv/tests/cases/soak/*.json)))

soak:
	$(PYTHON) dv/tb/run_top.py --build $(BUILD) $(addprefix soak/,$(SOAK_CASES))

# Every dv/formal/*/*.sby. The proofs named here fail or do not finish on a listed
# known issue and are left out, scripts/run_formal.py --run-known runs them too
FORMAL_KNOWN_FAIL := sel/sel6of16_full

formal:
	$(PYTHON) scripts/run_formal.py --build $(BUILD)/formal $(RUN_JOBS) \
	  $(addprefix --known-fail ,$(FORMAL_KNOWN_FAIL))

# Slow- and fast-corner libraries of the standard cells and the memory macros. The fast
# ones are the layout flow's BC set, which leaves out the platform's second SIMPLE file.
ASAP7_LIB := $(FLOW_HOME)/platforms/asap7/lib/NLDM
STA_MACRO_LIBS := $(ASAP7_LIB)/fakeregfile_128x64.lib $(ASAP7_LIB)/fakeram_256x64.lib
STA_LIBS  := $(wildcard $(ASAP7_LIB)/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*) $(STA_MACRO_LIBS)
STA_LIBS_FAST := $(addprefix $(ASAP7_LIB)/asap7sc7p5t_,AO_RVT_FF_nldm_211120.lib.gz \
                   INVBUF_RVT_FF_nldm_220122.lib.gz OA_RVT_FF_nldm_211120.lib.gz \
                   SIMPLE_RVT_FF_nldm_211120.lib.gz SEQ_RVT_FF_nldm_220123.lib) $(STA_MACRO_LIBS)
SYNTH_TOP ?= vy_nbldpc
SYNTH_PARTS := $(if $(filter vy_nbldpc,$(SYNTH_TOP)),vy_cnp_lane vy_vnp_lane) $(SYNTH_TOP)
SYNTH_DIR := $(abspath $(BUILD))/synth_$(SYNTH_TOP)

# Plain make synth runs every block, one at a time whatever -j says, because the
# decoder alone takes 5.3 GiB. With SYNTH_TOP it runs that block or module alone.
SYNTH_BLOCKS ?= $(if $(filter command line environment,$(origin SYNTH_TOP)),$(SYNTH_TOP),$(BLOCK_TOPS))

synth:
	for top in $(SYNTH_BLOCKS); do $(MAKE) synth-block SYNTH_TOP=$$top || exit 1; done

# The whole design is synthesized as three parts in parallel (each lane once, the
# top with the lanes as black boxes) and timed as one linked netlist, for setup at
# the slow corner and hold at the fast corner
synth-block:
	$(MAKE) -j3 $(addprefix synth-part-,$(SYNTH_PARTS))
	VY_LIBS="$(STA_LIBS)" VY_LIBS_FAST="$(STA_LIBS_FAST)" VY_TOP=$(SYNTH_TOP) VY_ROOT=$(CURDIR) VY_DATA_ONLY=1 \
	  VY_NETLIST="$(foreach part,$(SYNTH_PARTS),$(SYNTH_DIR)/$(part)/netlist.v)" \
	  sta -no_init -exit syn/sta.tcl > $(SYNTH_DIR)/sta.log
	$(PYTHON) syn/check_synth.py $(SYNTH_DIR) $(SYNTH_PARTS)

# The frontend leaves parameters on black-box instances, which the timer cannot read
synth-part-%:
	mkdir -p $(SYNTH_DIR)/$*
	cd $(SYNTH_DIR)/$* && $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  DESIGN_NAME=$* NUM_CORES=$(JOBS) results/asap7/$*/base/1_2_yosys.v > flow.log 2>&1
	perl -0pe 's/\b(vy_\w+_lane) #\(.*?\n  \)/$$1/gs' \
	  $(SYNTH_DIR)/$*/results/asap7/$*/base/1_2_yosys.v > $(SYNTH_DIR)/$*/netlist.v

# Gate-level checks on the netlist that make synth leaves (GATE_NETLIST can point at
# another synth folder). A PASS line with zero latency deviation is required, because
# the testbench skips the latency check under back-pressure.
GATE_NETLIST ?= $(SYNTH_DIR)
GATE_DIR     := $(abspath $(BUILD))/gate
GATE_PARTS   := vy_cnp_lane vy_vnp_lane vy_nbldpc
GATE_CELLS   := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)
GATE_MACROS  := syn/models/fakeram_256x64.v syn/models/fakeregfile_128x64.v
GATE_LIBERTY := $(foreach group,AO INVBUF OA SEQ SIMPLE,$(wildcard $(ASAP7_LIB)/asap7sc7p5t_$(group)_RVT_TT_nldm_*.lib*))
GATE_BUILD_TIMEOUT ?= 10800

gate: gate-reset gate-smoke gate-soft

gate-netlist:
	mkdir -p $(GATE_DIR)
	@test $(words $(GATE_CELLS)) -eq 5 || { echo "gate: no ASAP7 cell models under FLOW_HOME"; exit 1; }
	@for part in $(GATE_PARTS); do test -s $(GATE_NETLIST)/$$part/netlist.v || \
	  { echo "gate: no netlist $(GATE_NETLIST)/$$part/netlist.v (run make synth)"; exit 1; }; done

# The smoke case runs on plain cell models written from the Liberty functions, with
# every combinational cell instance rewritten as an assign, because the whole netlist
# could not be verilated with the TT models
GATE_MODELS := $(GATE_DIR)/models

gate-models: gate-netlist
	@test $(words $(GATE_LIBERTY)) -eq 5 || { echo "gate: no ASAP7 Liberty files under FLOW_HOME"; exit 1; }
	$(PYTHON) dv/gate/cell_models.py $(addprefix --liberty ,$(GATE_LIBERTY)) --out $(GATE_MODELS)/asap7_cells.v \
	  $(foreach part,$(GATE_PARTS),$(GATE_NETLIST)/$(part)/netlist.v)
	for part in $(GATE_PARTS); do \
	  $(PYTHON) dv/gate/inline_cells.py --models $(GATE_MODELS)/asap7_cells.v \
	    --out $(GATE_MODELS)/$$part/netlist.v $(GATE_NETLIST)/$$part/netlist.v || exit 1; done

gate-smoke: gate-models
	$(PYTHON) dv/tb/run_top.py --build $(GATE_DIR) --jobs $(JOBS) --netlist $(GATE_MODELS) \
	  --cell-models $(GATE_MODELS)/asap7_cells.v --build-timeout $(GATE_BUILD_TIMEOUT) smoke | tee $(GATE_DIR)/smoke.log
	grep -Eq '^PASS smoke: .* packets=([0-9]+)/\1 .* latency=[1-9][0-9]* checked 0 off' $(GATE_DIR)/smoke.log

# A step-2 read on the default profile and soft steps on the worn profile, on the same
# netlist, because the smoke case never runs the soft paths of vy_ingest or the worn
# schedule. Both cases share one build with the smoke case, so under make -j they wait
# for it rather than build the same folder at the same time.
GATE_SOFT_CASES := gate/gate_soft_default gate/gate_soft_worn

gate-soft: gate-models | $(if $(filter gate-smoke gate,$(MAKECMDGOALS)),gate-smoke)
	$(PYTHON) dv/tb/run_top.py --build $(GATE_DIR) --jobs $(JOBS) --netlist $(GATE_MODELS) \
	  --cell-models $(GATE_MODELS)/asap7_cells.v --build-timeout $(GATE_BUILD_TIMEOUT) $(GATE_SOFT_CASES) \
	  | tee $(GATE_DIR)/soft.log
	test $$(grep -Ec '^PASS gate/.* packets=([0-9]+)/\1 .* latency=[1-9][0-9]* checked 0 off' $(GATE_DIR)/soft.log) -eq 2

# Reset from X in Icarus. The top runs with the lanes as X stand-ins, once with idle
# inputs (part top) and once with X on the data inputs a valid leaves unused (part
# top_x_data), and each lane netlist runs alone. A part listed here may print its
# FAIL line without failing the target.
GATE_RESET_KNOWN_FAIL :=
GATE_RESET_CHECK = $(PYTHON) dv/gate/check_reset.py $(addprefix --known-fail ,$(GATE_RESET_KNOWN_FAIL))

gate-reset: gate-reset-top gate-reset-cnp gate-reset-vnp

gate-reset-top: gate-netlist
	$(PYTHON) dv/gate/x_lanes.py --out $(GATE_DIR)/x_lanes.v \
	  $(foreach part,vy_cnp_lane vy_vnp_lane,$(part)=$(GATE_NETLIST)/$(part)/netlist.v)
	iverilog -o $(GATE_DIR)/reset_top.vvp -s tb_gate_reset dv/gate/tb_gate_reset.v $(GATE_CELLS) \
	  $(GATE_MACROS) $(GATE_DIR)/x_lanes.v $(GATE_NETLIST)/vy_nbldpc/netlist.v \
	  > $(GATE_DIR)/reset_top_build.log 2>&1 || { tail -20 $(GATE_DIR)/reset_top_build.log; exit 1; }
	set -o pipefail; vvp -n $(GATE_DIR)/reset_top.vvp | tee $(GATE_DIR)/reset_top.log
	$(GATE_RESET_CHECK) $(GATE_DIR)/reset_top.log top top_x_data

gate-reset-cnp gate-reset-vnp: gate-reset-%: gate-netlist
	iverilog -o $(GATE_DIR)/reset_$*.vvp -s tb_gate_reset_$* dv/gate/tb_gate_reset_$*.v \
	  $(GATE_CELLS) $(GATE_MACROS) $(GATE_NETLIST)/vy_$*_lane/netlist.v \
	  > $(GATE_DIR)/reset_$*_build.log 2>&1 || { tail -20 $(GATE_DIR)/reset_$*_build.log; exit 1; }
	set -o pipefail; vvp -n $(GATE_DIR)/reset_$*.vvp | tee $(GATE_DIR)/reset_$*.log
	$(GATE_RESET_CHECK) $(GATE_DIR)/reset_$*.log $*_lane

# Gate-level checks of the tracker on the netlist that make synth leaves in synth_vy_track.
# The reset check runs from X through the 2,052-cycle reset sweep and the first
# accesses after it. The smoke case reaches every port and must match the model.
GATE_TRACK_NETLIST ?= $(abspath $(BUILD))/synth_vy_track
GATE_TRACK_DIR     := $(abspath $(BUILD))/gate_track
GATE_TRACK_MODELS  := $(GATE_TRACK_DIR)/models
GATE_TRACK_CASE    := full_load_lookups

gate-track: gate-track-reset gate-track-smoke

gate-track-netlist:
	mkdir -p $(GATE_TRACK_DIR)
	@test $(words $(GATE_CELLS)) -eq 5 || { echo "gate: no ASAP7 cell models under FLOW_HOME"; exit 1; }
	@test -s $(GATE_TRACK_NETLIST)/vy_track/netlist.v || \
	  { echo "gate: no netlist $(GATE_TRACK_NETLIST)/vy_track/netlist.v (run make synth, or make synth SYNTH_TOP=vy_track for the tracker alone)"; exit 1; }

gate-track-reset: gate-track-netlist
	iverilog -o $(GATE_TRACK_DIR)/reset.vvp -s tb_gate_reset_track dv/gate/tb_gate_reset_track.v $(GATE_CELLS) \
	  syn/models/fakeregfile_128x64.v $(GATE_TRACK_NETLIST)/vy_track/netlist.v \
	  > $(GATE_TRACK_DIR)/reset_build.log 2>&1 || { tail -20 $(GATE_TRACK_DIR)/reset_build.log; exit 1; }
	set -o pipefail; vvp -n $(GATE_TRACK_DIR)/reset.vvp | tee $(GATE_TRACK_DIR)/reset.log
	$(GATE_RESET_CHECK) $(GATE_TRACK_DIR)/reset.log track_sweep track_access

gate-track-models: gate-track-netlist
	@test $(words $(GATE_LIBERTY)) -eq 5 || { echo "gate: no ASAP7 Liberty files under FLOW_HOME"; exit 1; }
	$(PYTHON) dv/gate/cell_models.py $(addprefix --liberty ,$(GATE_LIBERTY)) --out $(GATE_TRACK_MODELS)/asap7_cells.v \
	  $(GATE_TRACK_NETLIST)/vy_track/netlist.v
	$(PYTHON) dv/gate/inline_cells.py --models $(GATE_TRACK_MODELS)/asap7_cells.v \
	  --out $(GATE_TRACK_MODELS)/vy_track/netlist.v $(GATE_TRACK_NETLIST)/vy_track/netlist.v

gate-track-smoke: gate-track-models
	set -o pipefail; $(PYTHON) dv/track_tb/run_track.py --build $(GATE_TRACK_DIR) --jobs $(JOBS) \
	  --netlist $(GATE_TRACK_MODELS) --cell-models $(GATE_TRACK_MODELS)/asap7_cells.v \
	  --build-timeout $(GATE_BUILD_TIMEOUT) $(GATE_TRACK_CASE) | tee $(GATE_TRACK_DIR)/smoke.log
	grep -q '^PASS $(GATE_TRACK_CASE): ' $(GATE_TRACK_DIR)/smoke.log
	grep -q '^1 passed, 0 failed$$' $(GATE_TRACK_DIR)/smoke.log

# Place and route of every block from the same configuration and SDC. The decoder
# is past 40,000 cells, so it is laid out unit by unit. The variable-node unit is laid
# out by its lane and vy_vnp_seq, the check-node unit by vy_ecn, vy_cnp_lane_pipe and
# vy_cnp_seq, vy_ingest by its lane selector and its two submodules, vy_mem by its
# memory bank, its two rotators and vy_mem_pipe, vy_synd by its four submodules, and
# vy_rrc, vy_regs and vy_sched whole. The tracker is laid out whole. A layout can take
# up to 20 GB, so the units run one at a time.
PNR_UNITS ?= vy_vnp_lane vy_vnp_seq vy_ecn vy_cnp_lane_pipe vy_cnp_seq vy_sel6of16 vy_ingest_strobe \
             vy_ingest_llr vy_rrc vy_regs vy_mem_bank vy_mem_pipe vy_rotate vy_rotate_write vy_sched \
             vy_synd_prod vy_synd_acc vy_synd_dec vy_synd_out vy_track

# Detailed routing of vy_rotate took 19.7 GiB on 6 threads, and each thread adds its
# own working set, so on a machine of 24 GiB it never runs on more than 6
PNR_MAX_CORES_vy_rotate := 6
pnr_cores = $(shell echo $$(( $(JOBS) < $(or $(PNR_MAX_CORES_$(1)),$(JOBS)) ? $(JOBS) : $(or $(PNR_MAX_CORES_$(1)),$(JOBS)) )))

# A unit that lays out a module at parameters of its own is named here as unit:module.
# The unit name is the flow's nickname, which names the result folders and selects
# the unit's block in syn/config.mk.
PNR_MODULES := vy_rotate_write:vy_rotate
pnr_module   = $(or $(patsubst $(1):%,%,$(filter $(1):%,$(PNR_MODULES))),$(1))
PNR_FLOW     = $(MAKE) -j1 -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
               DESIGN_NAME=$(call pnr_module,$*) DESIGN_NICKNAME=$*

pnr: $(addprefix pnr-,$(PNR_UNITS))

# The flow makefile runs with -j1 whatever make was given, because under a job
# server it reaches 2_floorplan.sdc before the floorplan step has written the file
# it is copied from, and that file has no rule of its own
pnr-%:
	mkdir -p $(abspath $(BUILD))/pnr_$*
	cd $(abspath $(BUILD))/pnr_$* && $(PNR_FLOW) NUM_CORES=$(call pnr_cores,$*) finish > flow.log 2>&1
	cd $(abspath $(BUILD))/pnr_$* && $(PNR_FLOW) RUN_SCRIPT=$(CURDIR)/syn/pnr_sta.tcl run > pnr_sta.log 2>&1
	$(PYTHON) syn/check_pnr.py $(abspath $(BUILD))/pnr_$* $*

# The port budgets of syn/constraint.sdc against the combinational paths through the
# decoder's units in PNR_UNITS, traced from the RTL and joined at the top. It needs every
# unit. The tracker's ports meet only the board.
budget-check:
	mkdir -p $(BUILD)/budget
	set -o pipefail; $(PYTHON) syn/check_budgets.py --build $(BUILD)/budget --units "$(filter-out vy_track,$(PNR_UNITS))" \
	  --modules "$(PNR_MODULES)" $(RUN_JOBS) | tee $(BUILD)/budget/report.txt

# Fixed point against floating-point EMS at its own best offsets, step 2, 2,000
# codewords per point, on ACCURACY_CORES worker processes
ACCURACY_CORES ?= 4
accuracy:
	mkdir -p $(BUILD)/accuracy
	$(PYTHON) dv/model/accuracy.py --cores $(ACCURACY_CORES) --out $(BUILD)/accuracy/accuracy.json

# Tracking quality of the tracker on the drifting channel, at both noise levels of the
# Tracker specification; TRACK_QUALITY_FLAGS takes e.g. --strict
TRACK_QUALITY_FLAGS ?=
track-quality:
	$(PYTHON) dv/model/track_quality.py --jobs $(JOBS) $(TRACK_QUALITY_FLAGS)

# Every mutant of each table in dv/mutants is built on its own copy of the tree, a few
# builds at once within the free memory, and the probes of probes.csv follow.
# MUTANT_FLAGS takes e.g. --only m02 m08, --table FILE or --build-prefix CMD
MUTANT_FLAGS ?=

mutants:
	$(PYTHON) scripts/run_mutants.py $(RUN_JOBS) --build $(abspath $(BUILD))/mutants $(MUTANT_FLAGS)

clean:
	rm -rf $(BUILD)
