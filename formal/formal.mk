# =============================================================================
# formal.mk
# Formal proofs and merged code coverage
# =============================================================================

FORMAL_BUILD    ?= build/formal
FORMAL_JOBS     ?= dbs_fifo dbs_skid dbs_rr_arb dbs_mem_write dbs_mem_write_full dbs_mem_read \
                   dbs_range_encoder dbs_flush_fifo dbs_scatter_lane dbs_job_queue dbs_block_sched
FORMAL_TIMEOUT  ?= 900
FORMAL_PKG      := $(FORMAL_BUILD)/pkg/dbs_pkg.sv
FORMAL_PKG_SORT := $(FORMAL_BUILD)/pkg_sort/dbs_pkg.sv
FORMAL_PKG_RING := $(FORMAL_BUILD)/pkg_ring/dbs_pkg.sv

COVERAGE_BUILD  ?= build/coverage
COVERAGE_DAT    := $(COVERAGE_BUILD)/dat
COVERAGE_MIN    ?= 90
COVERAGE_TOP    ?= 1
COVERAGE_TESTS  ?=
COVERAGE_REAL   := $(shell command -v verilator)
COVERAGE_ENV    := PATH=$(abspath $(COVERAGE_BUILD)/bin):$$PATH \
                   DBS_REAL_VERILATOR=$(COVERAGE_REAL)
COVERAGE_SORT   := 0 1 2 3 4 5 6 7 8 9 10
COVERAGE_CODE   := range_coder code_lane

.PHONY: formal coverage formal-force

# -----------------------------------------------------------------------------
# Formal
# -----------------------------------------------------------------------------

# The memory master jobs use the package with smaller read windows, fewer
# read slots and lower outstanding limits. Every substitution must take, so
# a change of the package layout stops the build instead of proving the
# full-size constants by accident.
$(FORMAL_PKG): rtl/pkg/dbs_pkg.sv
	@mkdir -p $(@D)
	sed -e 's/\(RD_BURST_BYTES *= \)[0-9]*;/\164;/' \
	    -e 's/\(RD_SLOTS *= \)[0-9]*;/\114;/' \
	    -e 's/\(MAX_RD_OUT *= \)[0-9]*;/\14;/' \
	    -e 's/\(MAX_WR_OUT *= \)[0-9]*;/\18;/' \
	    -e 's/\(RD_QUOTA_SORT *= \)[0-9]*;/\12;/' \
	    -e 's/\(RD_QUOTA_CODE *= \)[0-9]*;/\11;/' \
	    -e 's/\(RD_QUOTA_COPY *= \)[0-9]*;/\11;/' \
	    -e 's/\(RD_QUOTA_DESC *= \)[0-9]*;/\11;/' $< > $@.tmp
	@test "$$(grep -cE '(RD_BURST_BYTES *= 64|RD_SLOTS *= 14|MAX_RD_OUT *= 4|MAX_WR_OUT *= 8|RD_QUOTA_SORT *= 2|RD_QUOTA_(CODE|COPY|DESC) *= 1);' $@.tmp)" -eq 8 \
	  || { echo "formal: reduced package does not match dbs_pkg.sv"; rm -f $@.tmp; exit 1; }
	mv $@.tmp $@

# The scatter lane job uses four buckets, 8-line flush FIFOs and 6-bit
# slot numbers, with the pointer entry narrowed to match.
$(FORMAL_PKG_SORT): rtl/pkg/dbs_pkg.sv
	@mkdir -p $(@D)
	sed -e 's/\(BUCKETS *= \)[0-9]*;/\14;/' \
	    -e 's/\(FLUSH_LINES *= \)[0-9]*;/\18;/' \
	    -e 's/\(BLK_W *= \)[0-9]*;/\16;/' \
	    -e 's/\(PTR_W *= \)[0-9]*;/\113;/' $< > $@.tmp
	@test "$$(grep -cE '(BUCKETS *= 4|FLUSH_LINES *= 8|BLK_W *= 6|PTR_W *= 13);' $@.tmp)" -eq 4 \
	  || { echo "formal: reduced sort package does not match dbs_pkg.sv"; rm -f $@.tmp; exit 1; }
	mv $@.tmp $@

# The job queue's cover run uses rings of eight entries
$(FORMAL_PKG_RING): rtl/pkg/dbs_pkg.sv
	@mkdir -p $(@D)
	sed -e 's/\(RING_ENTRIES *= \)[0-9]*;/\18;/' \
	    -e 's/\(RING_W *= \)[0-9]*;/\13;/' $< > $@.tmp
	@test "$$(grep -cE '(RING_ENTRIES *= 8|RING_W *= 3);' $@.tmp)" -eq 2 \
	  || { echo "formal: reduced ring package does not match dbs_pkg.sv"; rm -f $@.tmp; exit 1; }
	mv $@.tmp $@

# One line per task: the status that sby wrote, the mode and the depth. A
# task without a status file, or with anything but PASS, is a failure.
$(FORMAL_BUILD)/%.result: formal/%.sby formal-force $(FORMAL_PKG) $(FORMAL_PKG_SORT) $(FORMAL_PKG_RING)
	@mkdir -p $(@D)
	@TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) sby -f --prefix $(FORMAL_BUILD)/$* $< \
	  > $(FORMAL_BUILD)/$*.log 2>&1 || true; \
	tasks=$$(awk '/^\[tasks\]/ {t = 1; next} /^\[/ {t = 0} t && NF {print $$1}' $<); \
	rm -f $@; \
	for task in $${tasks:-.}; do \
	  if [ "$$task" = . ]; then name=$*; else name=$*_$$task; fi; \
	  dir=$(FORMAL_BUILD)/$$name; \
	  status=$$(cut -d ' ' -f 1 $$dir/status 2>/dev/null || true); \
	  mode=$$(awk '$$1 == "mode" {print $$2}' $$dir/config.sby 2>/dev/null || true); \
	  depth=$$(awk '$$1 == "depth" {print $$2}' $$dir/config.sby 2>/dev/null || true); \
	  engine=$$(awk '/^\[engines\]/ {e = 1; next} e && NF {print $$1, $$2; exit}' $$dir/config.sby 2>/dev/null || true); \
	  case "$$mode $$engine" in \
	    "prove abc pdr") kind="full proof, pdr" ;; \
	    prove*) kind="full proof, k-induction depth $${depth:-20}" ;; \
	    bmc*) kind="bounded, depth $${depth:-20}" ;; \
	    cover*) kind="cover, depth $${depth:-20}" ;; \
	    *) kind="mode unknown" ;; \
	  esac; \
	  if [ "$$status" = PASS ]; then \
	    echo "PASS $$name ($$kind)" >> $@; \
	  else \
	    echo "FAIL $$name ($$kind): $${status:-no status, see $(FORMAL_BUILD)/$*.log}" >> $@; \
	  fi; \
	done; \
	cat $@

formal: $(addprefix $(FORMAL_BUILD)/,$(addsuffix .result,$(FORMAL_JOBS)))
	@pass=$$(cat $^ | grep -c '^PASS' || true); fail=$$(cat $^ | grep -vc '^PASS' || true); \
	echo "formal: $$pass passed, $$fail failed"; test "$$fail" -eq 0

formal-force:

# -----------------------------------------------------------------------------
# Coverage
# -----------------------------------------------------------------------------

# The testbench rules are run as they are, with their build folders moved
# under build/coverage and Verilator replaced on PATH by a wrapper that adds
# line, branch and cover point counting. Each run names its own data file.
$(COVERAGE_BUILD)/bin/verilator: formal/coverage_verilator.sh
	@mkdir -p $(@D) $(COVERAGE_DAT)
	cp $< $@
	chmod +x $@

COVERAGE_UNITS := $(addprefix $(COVERAGE_DAT)/common_,$(addsuffix .done,$(COMMON_TESTS) dbs_ram_asap7)) \
                  $(COVERAGE_DAT)/mem.done $(COVERAGE_DAT)/sched.done \
                  $(addprefix $(COVERAGE_DAT)/code_,$(addsuffix .done,$(COVERAGE_CODE))) \
                  $(addprefix $(COVERAGE_DAT)/sort_,$(addsuffix .done,$(COVERAGE_SORT)))

# A failing test still leaves its data, so the test result is written down
# and the run goes on. A build that fails leaves no data and fails later.
$(COVERAGE_DAT)/common_%.done: $(COVERAGE_BUILD)/bin/verilator formal-force
	@rm -f $(COVERAGE_DAT)/common_$*.dat
	@$(COVERAGE_ENV) $(MAKE) --no-print-directory test-common-$* \
	  COMMON_OUT=$(COVERAGE_BUILD)/common \
	  'COMMON_SEED=$(COMMON_SEED) +verilator+coverage+file+$(COVERAGE_DAT)/common_$*.dat' \
	  > $(COVERAGE_DAT)/common_$*.log 2>&1 && rc=0 || rc=$$?; echo "common_$*: exit $$rc" > $@

$(COVERAGE_DAT)/mem.done: $(COVERAGE_BUILD)/bin/verilator formal-force
	@rm -f $(COVERAGE_DAT)/mem.dat
	@$(COVERAGE_ENV) $(MAKE) --no-print-directory test-mem MEM_BUILD=$(COVERAGE_BUILD)/mem \
	  'MEM_SEED=$(MEM_SEED) +verilator+coverage+file+$(COVERAGE_DAT)/mem.dat' \
	  > $(COVERAGE_DAT)/mem.log 2>&1 && rc=0 || rc=$$?; echo "mem: exit $$rc" > $@

$(COVERAGE_DAT)/sched.done: $(COVERAGE_BUILD)/bin/verilator formal-force
	@rm -f $(COVERAGE_DAT)/sched.dat
	@$(COVERAGE_ENV) $(MAKE) --no-print-directory test-sched SCHED_BUILD=$(COVERAGE_BUILD)/sched \
	  'SCHED_ARGS=$(SCHED_ARGS) +verilator+coverage+file+$(COVERAGE_DAT)/sched.dat' \
	  > $(COVERAGE_DAT)/sched.log 2>&1 && rc=0 || rc=$$?; echo "sched: exit $$rc" > $@

# The code and sort rules run their simulations without an arguments
# variable, so their binaries are built by their own rules and run here with
# the same arguments. The builds go one at a time, because they share object
# folders.
$(COVERAGE_DAT)/code_build.done: $(COVERAGE_BUILD)/bin/verilator formal-force
	-$(foreach test,$(COVERAGE_CODE),$(COVERAGE_ENV) $(MAKE) --no-print-directory \
	  $(COVERAGE_BUILD)/code/$(test)/Vtb_dbs_$(test) BUILD=$(COVERAGE_BUILD) &&) true
	@touch $@

$(COVERAGE_DAT)/code_%.done: $(COVERAGE_DAT)/code_build.done
	@rm -f $(COVERAGE_DAT)/code_$*.dat
	@$(COVERAGE_BUILD)/code/$*/Vtb_dbs_$* +verilator+coverage+file+$(COVERAGE_DAT)/code_$*.dat \
	  > $(COVERAGE_DAT)/code_$*.log 2>&1 && rc=0 || rc=$$?; echo "code_$*: exit $$rc" > $@

$(COVERAGE_DAT)/sort_build.done: $(COVERAGE_BUILD)/bin/verilator formal-force
	-$(COVERAGE_ENV) $(MAKE) --no-print-directory $(COVERAGE_BUILD)/sort/obj/Vtb_sort \
	  BUILD=$(COVERAGE_BUILD)
	@touch $@

$(COVERAGE_DAT)/sort_%.done: $(COVERAGE_DAT)/sort_build.done
	@rm -f $(COVERAGE_DAT)/sort_$*.dat
	@$(COVERAGE_BUILD)/sort/obj/Vtb_sort +group=$* +verilator+rand+reset+2 \
	  +verilator+seed+$$(( $* + 1 )) +verilator+coverage+file+$(COVERAGE_DAT)/sort_$*.dat \
	  > $(COVERAGE_DAT)/sort_$*.log 2>&1 && rc=0 || rc=$$?; echo "sort_$*: exit $$rc" > $@

# The top-level testbench gets the cover points of the test plan bound in.
# COVERAGE_TESTS can name a subset of its tests.
$(COVERAGE_DAT)/top.done: $(COVERAGE_BUILD)/bin/verilator formal/dbs_cover_bind.sv formal-force
	@rm -f $(COVERAGE_DAT)/top_*.dat
	@$(COVERAGE_ENV) DBS_COVER_FILES=$(abspath formal/dbs_cover_bind.sv) \
	  $(MAKE) --no-print-directory -k test-top TB_BUILD=$(COVERAGE_BUILD)/tb \
	  $(if $(COVERAGE_TESTS),'TB_TESTS=$(COVERAGE_TESTS)') \
	  'TB_ARGS=$(TB_ARGS) +verilator+coverage+file+$(COVERAGE_DAT)/top_$$*.dat' \
	  > $(COVERAGE_DAT)/top.log 2>&1 && rc=0 || rc=$$?; echo "top: exit $$rc" > $@

ifeq ($(COVERAGE_TOP),1)
COVERAGE_RUNS := $(COVERAGE_UNITS) $(COVERAGE_DAT)/top.done
else
COVERAGE_RUNS := $(COVERAGE_UNITS)
endif

coverage: $(COVERAGE_RUNS)
	python3 formal/coverage_report.py --build $(COVERAGE_BUILD) --waivers formal/coverage_waivers.txt \
	  --minimum $(COVERAGE_MIN) --top $(COVERAGE_TOP) $(COVERAGE_RUNS)
