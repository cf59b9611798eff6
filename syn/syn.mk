# =============================================================================
# syn.mk
# ASAP7 synthesis, timing report and layout targets
# =============================================================================

.PHONY: synth pnr

BUILD        ?= build
SYNTH_TOP    ?= dbs_top
SYNTH_F      ?= rtl/dbs_top_asap7.f
SYNTH_CORES  ?= 2
STA          ?= sta
SLANG        ?= slang

SYN_DIR      := $(BUILD)/syn/$(SYNTH_TOP)
SYN_RESULTS  := $(SYN_DIR)/results/asap7/$(SYNTH_TOP)/base
SYN_REPORT   := $(SYN_DIR)/report.txt
SYN_SECTIONS := Design Macros Units Paths Reset Area

# The stock flow is run where it lies, with this repository's configuration.
# Its log hides the front end's messages, so slang is run again on a failure,
# with the macro models standing in for the black boxes.
ORFS_MAKE = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) \
  DESIGN_NAME=$(SYNTH_TOP) \
  DBS_FILE_LIST=$(SYNTH_F) \
  WORK_HOME=$(abspath $(SYN_DIR)) \
  NUM_CORES=$(SYNTH_CORES)

# -----------------------------------------------------------------------------
# Synthesis and slow-corner timing
# -----------------------------------------------------------------------------
# A negative slack is printed in the report and does not fail the target. A
# failed run, a crash of the timer, a missing report section or a path that
# check_setup finds unconstrained or looped does.
synth:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "synth: FLOW_HOME does not hold the OpenROAD flow" >&2; exit 1; }
	@mkdir -p $(SYN_DIR)
	@rm -f $(SYN_REPORT) $(SYN_DIR)/paths.txt
	@echo "synth: $(SYNTH_TOP), log in $(SYN_DIR)/flow.log"
	@$(ORFS_MAKE) clean_synth > $(SYN_DIR)/flow.log 2>&1 || { \
	  cat $(SYN_DIR)/flow.log; exit 1; }
	@$(ORFS_MAKE) synth >> $(SYN_DIR)/flow.log 2>&1 || { \
	  tail -n 30 $(SYN_DIR)/flow.log; \
	  $(SLANG) -q --top $(SYNTH_TOP) -DDBS_ASAP7 -DSYNTHESIS -f $(SYNTH_F) $(wildcard rtl/common/asap7/*.sv); \
	  echo "synth: the flow failed on $(SYNTH_TOP)" >&2; exit 1; }
	@DBS_TOP=$(SYNTH_TOP) \
	  DBS_NETLIST=$(SYN_RESULTS)/1_2_yosys.v \
	  DBS_SDC=syn/constraint.sdc \
	  DBS_LIBS="$$($(ORFS_MAKE) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	  DBS_REPORT=$(SYN_REPORT) \
	  DBS_PATHS=$(SYN_DIR)/paths.txt \
	  $(STA) -no_init -no_splash -exit syn/sta.tcl > $(SYN_DIR)/sta.log 2>&1 || { \
	  tail -n 30 $(SYN_DIR)/sta.log; \
	  echo "synth: the timer failed on $(SYNTH_TOP)" >&2; exit 1; }
	@if grep -q "^Error" $(SYN_DIR)/sta.log; then \
	  grep "^Error" $(SYN_DIR)/sta.log; \
	  echo "synth: the timer reported errors, see $(SYN_DIR)/sta.log" >&2; exit 1; fi
	@for section in $(SYN_SECTIONS); do \
	  grep -q "^[0-9]\. $$section" $(SYN_REPORT) 2>/dev/null || { \
	    echo "synth: section $$section is missing from $(SYN_REPORT)" >&2; exit 1; }; \
	done
	@cat $(SYN_REPORT)
	@grep -q "Constraint check *clean" $(SYN_REPORT) || { \
	  echo "synth: check_setup found unconstrained or looped paths, see $(SYN_DIR)/sta.log" >&2; exit 1; }

# -----------------------------------------------------------------------------
# Place and route
# -----------------------------------------------------------------------------
# This target runs outside CI. A design above 40,000 cells must be run unit by
# unit (SYNTH_TOP=<unit>) or at reduced size, because 60,000 cells take about
# 18 GB in layout. Timing at both corners is in the flow's own reports.
pnr:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "pnr: FLOW_HOME does not hold the OpenROAD flow" >&2; exit 1; }
	@mkdir -p $(SYN_DIR)
	@echo "pnr: $(SYNTH_TOP), log in $(SYN_DIR)/pnr.log"
	@$(ORFS_MAKE) route > $(SYN_DIR)/pnr.log 2>&1 || { \
	  tail -n 30 $(SYN_DIR)/pnr.log; \
	  echo "pnr: the flow failed on $(SYNTH_TOP)" >&2; exit 1; }
	@echo "pnr: routed, reports in $(SYN_DIR)/reports/asap7/$(SYNTH_TOP)/base"
