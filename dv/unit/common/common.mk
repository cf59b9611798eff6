# =============================================================================
# common.mk
# Unit tests and lint for the common RTL modules
# =============================================================================

# The package goes first, for the read requester and its testbench
COMMON_RTL       := rtl/pkg/dbs_pkg.sv $(sort $(wildcard rtl/common/*.sv))
COMMON_MODELS    := $(sort $(wildcard rtl/common/asap7/*.sv))
COMMON_TB_DIR    := dv/unit/common
COMMON_OUT       := $(BUILD)/common
COMMON_SEED      ?= 1
COMMON_TESTS     := dbs_ram dbs_fifo dbs_skid dbs_rr_arb dbs_crc32c dbs_crc32c_combine \
                    dbs_beat_unpack dbs_read_requester
COMMON_TOPS      := dbs_ram_1r1w dbs_ram_1rw dbs_fifo dbs_skid dbs_rr_arb dbs_crc32c \
                    dbs_crc32c_combine dbs_beat_unpack dbs_read_requester
# Each model is compiled as one file, without the split files and their
# precompiled headers, which cost more than they save on models this small
COMMON_VERILATE  := $(VERILATOR) --binary --assert -Wall -Wno-fatal -j $(VERILATOR_JOBS) -Irtl/common \
                    -I$(COMMON_TB_DIR) \
                    --output-split 0 $(UNIT_CXX_OPT) $(COVERAGE_VFLAGS)
COMMON_LINT      := verilator --lint-only -Wall -Irtl/common rtl/lint.vlt

.PHONY: test-common lint-common test-common-dbs_ram_asap7 lint-common-asap7

# -----------------------------------------------------------------------------
# Unit tests
# -----------------------------------------------------------------------------

# Each bench ends with "<name>: N passed, N failed". A run passes only with a
# zero exit code and that line showing some passes and no failures.
test-common: $(addprefix test-common-,$(COMMON_TESTS)) test-common-dbs_ram_asap7

test-common-%:
	@mkdir -p $(COMMON_OUT)/$* $(COVERAGE_DAT) $(PASSED)
	@rm -f $(COVERAGE_DAT)/common_$*.dat $(PASSED)/common_$*
	$(COMMON_VERILATE) --top-module tb_$* -Mdir $(COMMON_OUT)/$* -o sim \
	  $(COMMON_RTL) $(COMMON_TB_DIR)/tb_$*.sv > $(COMMON_OUT)/$*/build.log 2>&1 \
	  || (cat $(COMMON_OUT)/$*/build.log; false)
	$(COMMON_OUT)/$*/sim +verilator+seed+$(COMMON_SEED) $(call coverage_file,common_$*) \
	  > $(COMMON_OUT)/$*/run.log 2>&1 \
	  || (cat $(COMMON_OUT)/$*/run.log; false)
	@grep -E '^$*: [1-9][0-9]* passed, 0 failed$$' $(COMMON_OUT)/$*/run.log
	@if [ "$(COMMON_SEED)" = 1 ]; then $(call pass_file,$(PASSED)/common_$*); fi

# The same RAM bench on the ASAP7 macro mapping and its simulation models
test-common-dbs_ram_asap7:
	@mkdir -p $(COMMON_OUT)/dbs_ram_asap7 $(COVERAGE_DAT) $(PASSED)
	@rm -f $(COVERAGE_DAT)/common_dbs_ram_asap7.dat $(PASSED)/common_dbs_ram_asap7
	$(COMMON_VERILATE) -DDBS_ASAP7 --top-module tb_dbs_ram -Mdir $(COMMON_OUT)/dbs_ram_asap7 \
	  -o sim $(COMMON_TB_DIR)/tb_dbs_ram.sv $(COMMON_RTL) $(COMMON_MODELS) \
	  > $(COMMON_OUT)/dbs_ram_asap7/build.log 2>&1 \
	  || (cat $(COMMON_OUT)/dbs_ram_asap7/build.log; false)
	$(COMMON_OUT)/dbs_ram_asap7/sim +verilator+seed+$(COMMON_SEED) \
	  $(call coverage_file,common_dbs_ram_asap7) \
	  > $(COMMON_OUT)/dbs_ram_asap7/run.log 2>&1 \
	  || (cat $(COMMON_OUT)/dbs_ram_asap7/run.log; false)
	@grep -E '^dbs_ram_asap7: [1-9][0-9]* passed, 0 failed$$' $(COMMON_OUT)/dbs_ram_asap7/run.log
	@if [ "$(COMMON_SEED)" = 1 ]; then $(call pass_file,$(PASSED)/common_dbs_ram_asap7); fi

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------

lint-common: $(addprefix lint-common-,$(COMMON_TOPS)) lint-common-asap7

lint-common-%:
	$(COMMON_LINT) --top-module $* $(COMMON_RTL)
	slang -q --top $* $(COMMON_RTL)

# Macro mapping and the RAM-backed FIFO, which default parameters do not reach
lint-common-asap7:
	$(COMMON_LINT) -DDBS_ASAP7 --top-module dbs_ram_1r1w -GWORDS=256 -GWIDTH=1024 -GBYTE_EN=1 \
	  $(COMMON_RTL) $(COMMON_MODELS)
	$(COMMON_LINT) -DDBS_ASAP7 --top-module dbs_ram_1rw -GWORDS=1000 -GWIDTH=70 \
	  $(COMMON_RTL) $(COMMON_MODELS)
	$(COMMON_LINT) --top-module dbs_fifo -GWIDTH=8 -GDEPTH=600 $(COMMON_RTL)
	slang -q -DDBS_ASAP7 --top dbs_ram_1r1w -G WORDS=256 -G WIDTH=1024 -G BYTE_EN=1 \
	  $(COMMON_RTL) $(COMMON_MODELS)
	slang -q -DDBS_ASAP7 --top dbs_ram_1rw -G WORDS=1000 -G WIDTH=70 $(COMMON_RTL) $(COMMON_MODELS)
	slang -q --top dbs_fifo -G WIDTH=8 -G DEPTH=600 $(COMMON_RTL)
