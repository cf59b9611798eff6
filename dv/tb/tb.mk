# =============================================================================
# tb.mk
# Top-level testbench build and test rules
# =============================================================================

TB_BUILD      ?= build/tb
TB_SEED       ?= 1
TB_TIMEOUT    ?= 1800
TB_ARGS       ?=
TB_RTL_F      ?= rtl/dbs_top.f

TB_TESTS      ?= smoke reviewer \
                 short_k1 short_k2 short_k3 short_k4 short_k5 short_k6 short_k7 short_k8 \
                 multi_block back_to_back zero_length unaligned patterns random_jobs \
                 slverr decerr fatal abort halt invalid overflow regs reset_first reset_traffic \
                 slot_reuse invariants transform_time coder_rate \
                 many_small_after_large mixed_block_sizes completion_ring_full scratch_exact \
                 ring_races abort_states timing_spread \
                 reg_same_cycle stats_reset short_blocks throughput
TB_TESTS_TWO  ?= two_inst throughput_two

TB_DUT        := -f $(TB_RTL_F)

TB_SV         := dv/bfm/dbs_axi_mem.sv dv/bfm/dbs_axi_checker.sv dv/bfm/dbs_axil_checker.sv \
                 dv/bfm/dbs_axil_master.sv dv/tb/tb_top.sv formal/dbs_scatter_lane_sva.sv
TB_C          := dv/bfm/dbs_axi_mem.c dv/tb/tb_util.c dv/model/dbs_model.c dv/model/dbs_gen.c \
                 dv/model/dbs_model_dpi.c
TB_DEPS       := $(TB_SV) $(TB_C) dv/tb/tests/tb_tests.svh dv/tb/tests/tb_review_tests.svh dv/model/dbs_model_dpi.svh \
                 dv/tb/tests/tb_closure_tests.svh dv/tb/tests/tb_perf_tests.svh \
                 dv/bfm/dbs_axi_mem.h dv/model/dbs_model.h $(wildcard rtl/*/*.sv rtl/*/*/*.sv) \
                 $(wildcard $(TB_RTL_F))

# X and initial values are random, and RAM models start random too
TB_VFLAGS     := --binary --timing --assert -O2 -Wno-fatal -Wno-lint -Wno-style \
                 --x-assign unique --x-initial unique --timescale 1ns/1ps \
                 --top-module tb_top -Idv/model -Idv/tb/tests -j 8 \
                 -CFLAGS "-O2 -I$(abspath dv/bfm) -I$(abspath dv/model)"
TB_RUNFLAGS   = +seed=$(TB_SEED) +verilator+seed+$(TB_SEED) +verilator+rand+reset+2 $(TB_ARGS)
TB_FAILED     = echo "top: 0 passed, $(words $(TB_TESTS) $(TB_TESTS_TWO)) failed"; exit 1

.PHONY: tb-build test-top tb-force

# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------
tb-build: $(TB_BUILD)/one/Vtb_top $(TB_BUILD)/two/Vtb_top

$(TB_BUILD)/one/Vtb_top: $(TB_DEPS)
	@mkdir -p $(@D)
	verilator $(TB_VFLAGS) -Mdir $(@D) -o Vtb_top $(TB_DUT) $(TB_SV) $(abspath $(TB_C)) \
	  > $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; $(TB_FAILED); }

$(TB_BUILD)/two/Vtb_top: $(TB_DEPS)
	@mkdir -p $(@D)
	verilator $(TB_VFLAGS) +define+DBS_TB_TWO -Mdir $(@D) -o Vtb_top $(TB_DUT) $(TB_SV) \
	  $(abspath $(TB_C)) > $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; $(TB_FAILED); }

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
# A run that ends without its own result line, crashes, stops on an assertion
# or times out is written down as a failure.
$(TB_BUILD)/logs/%.result: tb-force
	@mkdir -p $(@D)
	@rc=0; timeout $(TB_TIMEOUT) $(TB_BIN) +test=$* $(TB_RUNFLAGS) > $(@D)/$*.log 2>&1 || rc=$$?; \
	line=$$(grep -E '^(PASS|FAIL) $* ' $(@D)/$*.log | tail -n 1 || true); \
	if [ $$rc -eq 124 ]; then line="FAIL $* seed=$(TB_SEED): time-out after $(TB_TIMEOUT) s"; \
	elif [ -z "$$line" ]; then \
	  line="FAIL $* seed=$(TB_SEED): no result line: $$(grep -m 1 -E '%Error|%Fatal|ERROR' $(@D)/$*.log || tail -n 1 $(@D)/$*.log || true)"; \
	elif [ $$rc -ne 0 ]; then line="FAIL $* seed=$(TB_SEED): exit code $$rc after: $$line"; fi; \
	echo "$$line" > $@; echo "$$line"

$(addprefix $(TB_BUILD)/logs/,$(addsuffix .result,$(TB_TESTS))): TB_BIN = $(TB_BUILD)/one/Vtb_top
$(addprefix $(TB_BUILD)/logs/,$(addsuffix .result,$(TB_TESTS))): $(TB_BUILD)/one/Vtb_top
$(addprefix $(TB_BUILD)/logs/,$(addsuffix .result,$(TB_TESTS_TWO))): TB_BIN = $(TB_BUILD)/two/Vtb_top
$(addprefix $(TB_BUILD)/logs/,$(addsuffix .result,$(TB_TESTS_TWO))): $(TB_BUILD)/two/Vtb_top

test-top: $(addprefix $(TB_BUILD)/logs/,$(addsuffix .result,$(TB_TESTS) $(TB_TESTS_TWO)))
	@pass=$$(cat $^ | grep -c '^PASS' || true); fail=$$(cat $^ | grep -vc '^PASS' || true); \
	echo "top: $$pass passed, $$fail failed"; test $$fail -eq 0

tb-force:

# -----------------------------------------------------------------------------
# Long runs outside CI
# -----------------------------------------------------------------------------
# Four 1 MiB blocks per instance, 4 MiB blocks of the text and log set at
# order 6, and one 16 MiB block of text and one of zero bytes. Each runs for
# one to several hours.
TB_LONG_TIMEOUT ?= 28800

.PHONY: test-throughput test-ratio-top test-max-block

test-throughput:
	$(MAKE) test-top TB_TESTS=throughput_mib TB_TESTS_TWO=throughput_two_mib \
	  TB_TIMEOUT=$(TB_LONG_TIMEOUT)

test-ratio-top: $(MODEL_BUILD_DIR)/dbs_cli
	$(MAKE) test-top TB_TESTS="ratio_text ratio_log" TB_TESTS_TWO= TB_TIMEOUT=$(TB_LONG_TIMEOUT)
	$(MODEL_PYTHON) dv/scripts/ratio_top.py --cli $(MODEL_BUILD_DIR)/dbs_cli \
	  --work $(TB_BUILD)/ratio $(TB_BUILD)/logs/ratio_text.log $(TB_BUILD)/logs/ratio_log.log

test-max-block:
	$(MAKE) test-top TB_TESTS="max_block max_block_zero" TB_TESTS_TWO= TB_TIMEOUT=$(TB_LONG_TIMEOUT)
