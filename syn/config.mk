# =============================================================================
# config.mk
# OpenROAD flow configuration for ASAP7 at 360 MHz
# =============================================================================

DBS_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# -----------------------------------------------------------------------------
# Design and sources
# -----------------------------------------------------------------------------
# DESIGN_NAME selects the whole engine or a single unit, and DBS_FILE_LIST is
# the command file it is read from (relative to the repository or absolute).
export PLATFORM             = asap7
export DESIGN_NAME         ?= dbs_top
export DBS_FILE_LIST       ?= rtl/dbs_top_asap7.f

# Nested "-f" lines are followed and other options are skipped, as in the
# simulators' own reading of the file.
dbs_expand_f = $(shell cd $(DBS_ROOT) && awk ' \
  function expand(name,  line, count, word) { \
    if ((getline line < name) < 0) { print "MISSING:" name; return } \
    do { \
      sub(/\/\/.*/, "", line); \
      count = split(line, word); \
      if (count == 0) continue; \
      if (word[1] == "-f") expand(word[2]); \
      else if (word[1] !~ /^[-+]/) print word[1] \
    } while ((getline line < name) > 0); \
    close(name) \
  } \
  BEGIN { expand(ARGV[1]) }' $(1))

DBS_SOURCES := $(call dbs_expand_f,$(DBS_FILE_LIST))
ifneq ($(filter MISSING:%,$(DBS_SOURCES)),)
  $(error config.mk: cannot read $(patsubst MISSING:%,%,$(filter MISSING:%,$(DBS_SOURCES))))
endif
ifeq ($(strip $(DBS_SOURCES)),)
  $(error config.mk: $(DBS_FILE_LIST) lists no source file)
endif

export VERILOG_FILES        = $(foreach file,$(DBS_SOURCES),$(if $(filter /%,$(file)),$(file),$(DBS_ROOT)/$(file)))
export VERILOG_DEFINES      = -DDBS_ASAP7
export SDC_FILE             = $(DBS_ROOT)/syn/constraint.sdc

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND   = slang
export SYNTH_ARGS           = -noabc

# Adders are left to ABC, which maps them against the slow corner.
export ADDER_MAP_FILE       =

# -----------------------------------------------------------------------------
# Macros
# -----------------------------------------------------------------------------
# Every RAM macro that the wrappers can pick is listed. They are black boxes
# in synthesis, and an unused one costs nothing.
DBS_MACROS = \
  fakeram7_128x64   fakeram7_2048x39  fakeram7_256x256  fakeram7_256x32 \
  fakeram7_256x34   fakeram7_64x21    fakeram7_64x25    fakeram7_64x256 \
  fakeram7_64x28    fakeram_256x128   fakeram_256x64    fakeram_32x46 \
  fakeram_512x8     fakeram_64x20     fakeram_64x22     fakeregfile_128x64 \
  fakeregfile_32x46 fakeregfile_64x64

export ADDITIONAL_LEFS      = $(foreach macro,$(DBS_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS      = $(foreach macro,$(DBS_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY      = fake.*

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
# Synthesis maps against the slow corner, and layout checks both.
export CORNER               = WC
export CORNERS              = WC BC
export WC_LIB_FILES         = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES         = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
# The hold buffers of the port budgets come after the die is sized, and
# README.md (Physical design) gives how many they add to the cells of
# synthesis. dbs_job_queue grew from 9,908 to 16,343 cells, 59 % of a die sized
# at 40 %, and its global routing overflowed.
export CORE_UTILIZATION    ?= 25
export PLACE_DENSITY       ?= 0.55
export MACRO_PLACE_HALO     = 2 2

# The parts of the memory master have far more port pins than a die sized by
# utilization can take, so their dies are sized for the pins. The IO placer
# puts pins on M4 (left and right edges) and M5 (top and bottom), both on a
# 48 nm track pitch, and by default at least 2 tracks apart. It then packs
# them next to their logic, with a pin on every other track for tens of um.
# The whole memory master at 40% utilization had 8,073 pins on a die edge of
# about 825 um, and global routing overflowed among them. These parts place
# their pins at least 4 tracks (192 nm) apart instead, which leaves three free
# tracks between neighbouring pins. Each square die gives that spacing to
# every pin with slots to spare. The slots and utilization below are those
# that make pnr-pins reported.
#
#   Part                 Pins   Edge needed              Die     Edge given             Utilization
#   dbs_mem_read_core    1,856  1,856 x 192 nm = 356 um  130 um  520 um, 2,680 slots  35%
#   dbs_mem_read_stream    757    757 x 192 nm = 145 um   50 um  200 um, 1,012 slots  32 to 34%
#   dbs_mem_write        3,966  3,966 x 192 nm = 761 um  210 um  840 um, 4,348 slots  9%
#
# The die of the read core is set by its area rather than its pins, because it
# holds the 16 macros of the read buffer (10,458 um2 with their halos).
#
# The core area keeps the 1 um margin of the other units.
ifeq ($(DESIGN_NAME),dbs_mem_read_core)
  export CORE_UTILIZATION   =
  export DIE_AREA           = 0 0 130 130
  export CORE_AREA          = 1.08 1.08 128.92 128.92
  export PLACE_PINS_ARGS    = -min_distance 4 -min_distance_in_tracks
  export MACRO_PLACE_HALO   = 5 1
  export CTS_ARGS           = $(DBS_MACRO_CTS_ARGS)
  export HOLD_SLACK_MARGIN  = 40
endif
ifeq ($(DESIGN_NAME),dbs_mem_read_stream)
  export CORE_UTILIZATION   =
  export DIE_AREA           = 0 0 50 50
  export CORE_AREA          = 1.08 1.08 48.92 48.92
  export PLACE_PINS_ARGS    = -min_distance 4 -min_distance_in_tracks
endif
ifeq ($(DESIGN_NAME),dbs_mem_write)
  export CORE_UTILIZATION   =
  export DIE_AREA           = 0 0 210 210
  export CORE_AREA          = 1.08 1.08 208.92 208.92
  export PLACE_PINS_ARGS    = -min_distance 4 -min_distance_in_tracks
  export HOLD_SLACK_MARGIN  = 80
endif

# The read stream is laid out once for each of its slot counts, at the slot
# base of its first instance of that count (streams 0, 4 and 9). The other
# instances of a count differ only in that constant.
ifeq ($(DESIGN_NICKNAME),dbs_mem_read_stream_slots5)
  export VERILOG_TOP_PARAMS = SLOT_BASE 0 SLOT_COUNT 5
endif
ifeq ($(DESIGN_NICKNAME),dbs_mem_read_stream_slots2)
  export VERILOG_TOP_PARAMS = SLOT_BASE 20 SLOT_COUNT 2
endif
ifeq ($(DESIGN_NICKNAME),dbs_mem_read_stream_slots1)
  export VERILOG_TOP_PARAMS = SLOT_BASE 30 SLOT_COUNT 1
endif

# Rows are cut 2 um around every macro (MACRO_ROWS_HALO_X/Y of the
# platform), so macros placed 4 um apart leave their clock pins up to 34 um
# from the nearest row. The leaf buffers that clock tree synthesis puts next to
# those pins were then legalized up to 36 um away, and at the BC corner, where
# wires do not speed up as cells do, the macros' clocks arrived up to 100 ps
# after the registers' in the read core and 460 ps in the scatter lane. Hold
# repair cannot take that up on the register to macro write data. A halo of
# 5 um left and right keeps a row within 2.1 um of every macro clock pin, and
# macro clustering gives each macro a leaf buffer of its own, where the
# default put two macros up to 67 um apart on one. CTS_ARGS replaces the
# flow's own arguments, so it repeats them.
DBS_MACRO_CTS_ARGS = -sink_clustering_enable -repair_clock_nets \
                     -macro_clustering_size 4 -macro_clustering_max_diameter 5

# The scatter lane's 76 macros (8.4 by 33.6 um) need the same halo, and the
# die is sized at 30% utilization to hold it (49,675 um2 of macros with halos
# in 84,418 um2).
ifeq ($(DESIGN_NAME),dbs_scatter_lane)
  export MACRO_PLACE_HALO    = 5 1
  export CTS_ARGS            = $(DBS_MACRO_CTS_ARGS)
  export CORE_UTILIZATION    = 30
  export HOLD_SLACK_MARGIN   = 40
endif

# Detailed routing holds the DRC data of up to 1,024 finished 4 um windows at
# once, and most of that data is the M1 to M2 rail vias, which the platform
# grid places on every 36 nm of the rail overlap. On a die past about 125 um a
# side the batch is full, and the scatter lane and dbs_mem_write ran out of
# memory at 21.9 and 24.3 GB. The units with such dies use the platform's own
# grid file with those vias placed every 0.54 um, written into the unit's work
# folder each time the flow reads this file. README.md (Physical design) gives
# the peak memory of these units with it.
DBS_SPARSE_RAIL_UNITS := dbs_scatter_lane dbs_mem_write dbs_mem_read_core
DBS_PLATFORM_PDN      := $(FLOW_HOME)/platforms/asap7/openRoad/pdn/grid_strategy-M1-M2-M5-M6.tcl
ifneq ($(filter $(DESIGN_NAME),$(DBS_SPARSE_RAIL_UNITS)),)
  DBS_PDN_TCL := $(WORK_HOME)/pdn_rail_vias.tcl
  $(shell mkdir -p $(WORK_HOME) && sed 's/^add_pdn_connect -grid {top} -layers {M1 M2}$$/& -cut_pitch {0.54}/' \
    $(DBS_PLATFORM_PDN) > $(DBS_PDN_TCL))
  ifneq ($(shell grep -c 'layers {M1 M2} -cut_pitch' $(DBS_PDN_TCL)),1)
    $(error config.mk: the rail via pitch was not set in $(DBS_PDN_TCL))
  endif
  export PDN_TCL = $(DBS_PDN_TCL)
endif

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------
# Hold is repaired at clock tree synthesis and after global routing, on
# estimated parasitics. The routed parasitics move the hold slack of the
# register-to-macro write-data paths by a few ps at the BC corner, so repair
# aims 20 ps above zero at every corner. The read core and the scatter lane
# aim 40 ps above it (set above), because routing took up to 29 ps from those
# paths in the read core and left the lane 0.9 ps below zero. On the
# 210 um die of dbs_mem_write the routed port nets are faster at BC than their
# estimate, and a path from i_wr_cmd_valid to o_wr_cmd_ready lost 56 ps of
# hold slack after routing, so that unit aims 80 ps above zero.
export HOLD_SLACK_MARGIN   ?= 20

# The port budgets of constraint.sdc need hold buffers on most ports, past the
# repair's default limit, which pnr_hold.tcl lifts before the hold repairs of
# clock tree synthesis and global routing.
export PRE_CTS_TCL          = $(DBS_ROOT)/syn/pnr_hold.tcl
export PRE_GLOBAL_ROUTE_TCL = $(DBS_ROOT)/syn/pnr_hold.tcl
