# OpenROAD flow configuration of Veery-NBLDPC on ASAP7. DESIGN_NAME selects the
# block: vy_nbldpc for the whole design, or a lane-level module placed alone.
export PLATFORM      = asap7
export VY_ROOT      := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export DESIGN_NAME  ?= vy_nbldpc
export DESIGN_NICKNAME = $(DESIGN_NAME)

# The tracker and its units read their own file list
VY_FILELIST := $(if $(filter vy_track%,$(DESIGN_NAME)),vy_track.f,vy_nbldpc.f)
export VERILOG_FILES = $(addprefix $(VY_ROOT)/rtl/,$(filter-out +incdir+%,$(shell cat $(VY_ROOT)/rtl/$(VY_FILELIST))))
export VERILOG_INCLUDE_DIRS = $(VY_ROOT)/rtl/common
export VERILOG_DEFINES = -DSYNTHESIS -DVY_ASAP7_MACROS
export SDC_FILE      = $(VY_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export SYNTH_HIERARCHICAL = 1

# The lanes are synthesized once each and linked under the top for timing,
# because the frontend gives every instance a module of its own
ifeq ($(DESIGN_NAME),vy_nbldpc)
export SYNTH_BLACKBOXES = vy_cnp_lane vy_vnp_lane
# Every module is kept, because the size-based choice cannot price a black box
export SYNTH_MINIMUM_KEEP_SIZE =
endif
export ADDER_MAP_FILE    :=

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
                         $(PLATFORM_DIR)/lef/fakeram_256x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram_256x64.lib

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The hold repairs before routing work on estimated wires, and the routed parasitics
# took 8 to 21 ps of hold slack at BC in vy_sched, vy_synd_out, both sequencers,
# vy_cnp_lane_pipe and vy_ecn, so every unit repairs to a margin of 20 ps
export HOLD_SLACK_MARGIN = 20

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*
export CORE_UTILIZATION = 50
export PLACE_DENSITY    = 0.6

# The lane selectors of vy_ingest are laid out alone at the width of the channel LLRs
# (LlrW), and its own logic by its two submodules
ifeq ($(DESIGN_NAME),vy_sel6of16)
export VERILOG_TOP_PARAMS = W 6
endif

# The lane pipe of vy_cnp is mostly its four buffer macros, whose halos would cover
# 56 % of a core at 50 % utilization, so the core is larger as for vy_synd_dec. Its
# 653 ports need no larger die, because at the 0.13 um per pin of vy_mem_pipe they
# take 85 um of the 280 um around this one.
ifeq ($(DESIGN_NAME),vy_cnp_lane_pipe)
export CORE_UTILIZATION = 35
endif

# The sequencer of vy_cnp drives a copy of every lane input per lane, so it has 934
# ports for about 260 um2 of cells. At 0.13 um per pin they take 121 um of edge, and
# a core at 50 % utilization would have a die of about 100 um around, so the die is
# sized for the pins.
ifeq ($(DESIGN_NAME),vy_cnp_seq)
export CORE_UTILIZATION =
export DIE_AREA  = 0 0 32 32
export CORE_AREA = 2 2 30 30
endif

# Padding did not clear the M2 end-of-line keep-out of vy_sched. Its markers sat on
# the inputs of AO221 and AO32 cells all over the core, not at the macros. Both cells
# have five input pins on adjacent M1 tracks, and 15 % of the AO221 instances (5 % of
# the AO32) had a marker after two router passes, against about 1 % of any other
# cell. The x2 sizes have the same pins, so every size is left out of the units that
# show that keep-out. The platform sets DONT_USE_CELLS with a plain assignment after
# this file is read, so those units override it and repeat the platform's entries.
VY_PIN_ACCESS_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG* AO221x*_ASAP7* AO32x*_ASAP7*

# The ECN routed with 3,570 M2 end-of-line keep-out violations in its first pass,
# and its selector has about 950 AO32 cells
ifeq ($(DESIGN_NAME),vy_ecn)
override export DONT_USE_CELLS = $(VY_PIN_ACCESS_DONT_USE)
endif

# Units of vy_mem and vy_sched laid out on their own

# The units of vy_mem feed macro data pins (vy_mem_bank) or flops (vy_mem_pipe and the
# rotators) straight from their inputs on up to several thousand bits, so their hold
# repairs may insert more buffers than the stock limit (syn/hold_buffers.tcl)
VY_HOLD_BUFFERS := $(VY_ROOT)/syn/hold_buffers.tcl

# A memory bank is almost all macro area, so its core leaves room for the channels
# between its eleven macros and their halos
ifeq ($(DESIGN_NAME),vy_mem_bank)
export CORE_UTILIZATION = 35
export PRE_CTS_TCL          = $(VY_HOLD_BUFFERS)
export PRE_GLOBAL_ROUTE_TCL = $(VY_HOLD_BUFFERS)
endif

# vy_sched at the 50 % default placed its cells at about 55 % density all over the
# band between its two rows of macros, and detailed routing stopped on M2 end-of-line
# keep-out at their pins, so it is given the room and padding of vy_rrc below.
ifeq ($(DESIGN_NAME),vy_sched)
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.65
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 2
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
export GPL_ROUTABILITY_DRIVEN = 1

override export DONT_USE_CELLS = $(VY_PIN_ACCESS_DONT_USE)
endif

# The read rotator (lane words of the posterior and channel list) has more ports
# than a die at 50 % utilization can hold, so its die is sized for the pins
ifeq ($(DESIGN_NICKNAME),vy_rotate)
export VERILOG_TOP_PARAMS = Width 166 Reverse 0
export CORE_UTILIZATION =
export DIE_AREA  = 0 0 160 160
export CORE_AREA = 5 5 155 155
export PRE_CTS_TCL          = $(VY_HOLD_BUFFERS)
export PRE_GLOBAL_ROUTE_TCL = $(VY_HOLD_BUFFERS)
endif

# The strobe side of vy_ingest is mostly its six strobe-count macros, which the macro
# placer cannot tile at 50 % utilization
ifeq ($(DESIGN_NAME),vy_ingest_strobe)
export CORE_UTILIZATION = 30
endif

# vy_rrc is laid out alone with room around its cells. At the 50 % default its
# detailed routing ran into M2 end-of-line and spacing violations at the pins of
# dense clusters of small cells, so each cell gets two free sites on both sides in
# global placement and one in detailed placement
ifeq ($(DESIGN_NAME),vy_rrc)
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.65
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 2
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
export GPL_ROUTABILITY_DRIVEN = 1
endif

# Further units of vy_mem

# The write rotator is vy_rotate at the posterior width, and its die is sized for
# its pins as the read rotator's is
ifeq ($(DESIGN_NICKNAME),vy_rotate_write)
export VERILOG_TOP_PARAMS = Width 112 Reverse 1
export CORE_UTILIZATION =
export DIE_AREA  = 0 0 120 120
export CORE_AREA = 5 5 115 115
export PRE_CTS_TCL          = $(VY_HOLD_BUFFERS)
export PRE_GLOBAL_ROUTE_TCL = $(VY_HOLD_BUFFERS)
endif

# vy_mem_pipe has about 4,000 ports, mostly the C2V lists in and out of its delay
# line, so its die is sized for the pins as well
ifeq ($(DESIGN_NICKNAME),vy_mem_pipe)
export CORE_UTILIZATION =
export DIE_AREA  = 0 0 130 130
export CORE_AREA = 5 5 125 125
export PRE_CTS_TCL          = $(VY_HOLD_BUFFERS)
export PRE_GLOBAL_ROUTE_TCL = $(VY_HOLD_BUFFERS)
endif

# Submodules of vy_synd laid out on their own

# With the margin of 20 ps vy_synd_prod, vy_regs and vy_ingest_llr still missed hold at
# BC after routing, by 2.1, 0.4 and 2.3 ps between two flops or at a macro pin, so they
# repair to twice that.
# The outputs of vy_cnp_lane_pipe and vy_ingest_strobe leave flops on short trees and
# are held against the fixed latency of clk_ports. The routed clock tree at BC comes
# about 25 ps earlier than the placement estimate the repair worked on, and the
# internal paths lose nothing by it, but each such output does, so those two units
# take the larger margin as well.
ifneq ($(filter vy_synd_prod vy_regs vy_ingest_llr vy_cnp_lane_pipe vy_ingest_strobe,$(DESIGN_NAME)),)
export HOLD_SLACK_MARGIN = 40
endif

# At that margin every output of those two needs a buffer or two, more than the stock
# fifth of the instances (vy_cnp_lane_pipe reached the limit with 909 buffers)
ifneq ($(filter vy_cnp_lane_pipe vy_ingest_strobe,$(DESIGN_NAME)),)
export PRE_CTS_TCL          = $(VY_HOLD_BUFFERS)
export PRE_GLOBAL_ROUTE_TCL = $(VY_HOLD_BUFFERS)
endif

# vy_synd_out has 454 ports for about 150 um2 of cells, so its die is sized for the pins
ifeq ($(DESIGN_NAME),vy_synd_out)
export CORE_UTILIZATION =
export DIE_AREA  = 0 0 32 32
export CORE_AREA = 2 2 30 30
endif

# With their halos the eight register-file macros of vy_synd_dec would cover 60 %
# of a core at 50 % utilization, so the core is larger to leave the macro placer room
ifeq ($(DESIGN_NAME),vy_synd_dec)
export CORE_UTILIZATION = 35
endif

# The tracker laid out whole. Its ports meet the board, and the SDC already gives
# vy_track the constraints of a whole block.
# Its 50 register-file macros take about 14,000 um2 of its 17,400. With halos of 2 um
# the macro placer tiled them edge to edge, so the buffers of their clock pins sat
# behind up to 180 ps of wire at BC and global routing kept an overflow near the pins.
# At 30 % utilization with halos of 4 um the die was 245 um across, global routing
# came to 980 mm of wire, and detailed routing ran out of the 24 GiB of this machine
# in its first pass. At 40 % with halos of 3 um the macros and their halos cover about
# 65 % of the core, a channel of rows is left between neighbours, and the wire is
# 580 mm.
#
# The board holds the inputs for 5 % of the period against a clock tree of about
# 330 ps at BC, and the tree reaches the macros' clock pins (25 fF each) up to 170 ps
# after the flops that write them. The repair after CTS needs over 6,000 hold buffers,
# more than the stock fifth of the instances, so the tracker takes the hook of the
# vy_mem units.
ifeq ($(DESIGN_NAME),vy_track)
export CORE_UTILIZATION = 40
export MACRO_PLACE_HALO = 3 3
export PRE_CTS_TCL          = $(VY_HOLD_BUFFERS)
export PRE_GLOBAL_ROUTE_TCL = $(VY_HOLD_BUFFERS)
endif
