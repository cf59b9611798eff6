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
export CORE_UTILIZATION    ?= 40
export PLACE_DENSITY       ?= 0.55
export MACRO_PLACE_HALO     = 2 2

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------
# Hold is repaired at clock tree synthesis and after global routing, on
# estimated parasitics. The routed parasitics move the hold slack of the
# register-to-macro write-data paths by a few ps at the BC corner, so repair
# aims 20 ps above zero at every corner.
export HOLD_SLACK_MARGIN   ?= 20
