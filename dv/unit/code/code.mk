# =============================================================================
# code.mk
# Coding lane unit tests
# =============================================================================

CODE_BUILD    := $(BUILD)/code
CODE_UNPACK   ?= rtl/common/dbs_beat_unpack.sv
CODE_RTL      := rtl/pkg/dbs_pkg.sv rtl/common/dbs_ram_1r1w.sv rtl/common/dbs_fifo.sv rtl/common/dbs_skid.sv \
                 $(CODE_UNPACK) rtl/code/dbs_mtf_rle.sv rtl/code/dbs_range_encoder.sv \
                 rtl/code/dbs_range_coder.sv rtl/code/dbs_code_packer.sv \
                 rtl/code/dbs_code_lane.sv
CODE_OBJ      := $(MODEL_BUILD_DIR)/dbs_model.o $(MODEL_BUILD_DIR)/dbs_gen.o \
                 $(CODE_BUILD)/tb_code_dpi.o
CODE_VFLAGS   := --binary --timing --assert -Wall -Wno-fatal -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL \
                 -Wno-BLKSEQ -Wno-INITIALDLY -Wno-UNUSEDPARAM \
                 -Wno-WIDTHEXPAND -O2 -j $(VERILATOR_JOBS) rtl/lint.vlt $(COVERAGE_VFLAGS)
CODE_TESTS    := range_coder code_lane
# Plusargs of the benches, for example +job=NAME to run one command of code_lane
CODE_ARGS     ?=

.PHONY: test-code lint-code

# The model's objects come from model.mk and are linked into each testbench
$(CODE_BUILD)/tb_code_dpi.o: dv/unit/code/tb_code_dpi.c $(MODEL_HEADERS)
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -I$(MODEL_SRC_DIR) -c -o $@ $<

$(CODE_BUILD)/range_coder/Vtb_dbs_range_coder: $(CODE_RTL) dv/unit/code/tb_dbs_range_coder.sv $(CODE_OBJ) \
                                                 $(COVERAGE_FLAG)
	$(VERILATOR) $(CODE_VFLAGS) $(UNIT_CXX_NOOPT) --top-module tb_dbs_range_coder -Mdir $(CODE_BUILD)/range_coder \
	  $(CODE_RTL) dv/unit/code/tb_dbs_range_coder.sv $(abspath $(CODE_OBJ)) >$(CODE_BUILD)/range_coder.build.log 2>&1 \
	  || (tail -40 $(CODE_BUILD)/range_coder.build.log; exit 1)

$(CODE_BUILD)/code_lane/Vtb_dbs_code_lane: $(CODE_RTL) dv/unit/code/tb_dbs_code_lane.sv $(CODE_OBJ) \
                                             $(COVERAGE_FLAG)
	$(VERILATOR) $(CODE_VFLAGS) $(UNIT_CXX_OPT) --top-module tb_dbs_code_lane -Mdir $(CODE_BUILD)/code_lane \
	  $(CODE_RTL) dv/unit/code/tb_dbs_code_lane.sv $(abspath $(CODE_OBJ)) >$(CODE_BUILD)/code_lane.build.log 2>&1 \
	  || (tail -40 $(CODE_BUILD)/code_lane.build.log; exit 1)

# Each testbench ends with "<name>: N passed, N failed"; a missing line is a failure
test-code: $(foreach t,$(CODE_TESTS),$(CODE_BUILD)/$(t)/Vtb_dbs_$(t))
	@mkdir -p $(COVERAGE_DAT) $(PASSED); pass=0; fail=0; \
	for t in $(CODE_TESTS); do \
	  log=$(CODE_BUILD)/$$t.log; \
	  rm -f $(COVERAGE_DAT)/code_$$t.dat $(PASSED)/code_$$t; \
	  $(CODE_BUILD)/$$t/Vtb_dbs_$$t $(CODE_ARGS) $(call coverage_file,code_$$t) >$$log 2>&1 || true; \
	  grep -E "^(pass|FAIL|ERROR|     )|%Error|Assertion failed" $$log || true; \
	  line=$$(grep -E "^$$t: [0-9]+ passed, [0-9]+ failed$$" $$log | tail -1); \
	  if [ -z "$$line" ] || grep -qE "%Error|Assertion failed" $$log; then \
	    echo "$$t: no clean summary line, counted as one failure"; fail=$$((fail + 1)); \
	  fi; \
	  if [ -n "$$line" ]; then \
	    echo "$$line"; \
	    pass=$$((pass + $$(echo "$$line" | sed -E 's/.*: ([0-9]+) passed.*/\1/'))); \
	    fail=$$((fail + $$(echo "$$line" | sed -E 's/.* ([0-9]+) failed/\1/'))); \
	  fi; \
	  if [ -z "$(CODE_ARGS)" ] && [ $$fail -eq 0 ]; then $(call pass_file,$(PASSED)/code_$$t); fi; \
	done; \
	echo "code: $$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

lint-code:
	$(VERILATOR) --lint-only -Wall --top-module dbs_code_lane rtl/lint.vlt $(CODE_RTL)
	$(SLANG) --top dbs_code_lane $(CODE_RTL)
