# =============================================================================
# tb.mk
# Top-level testbench build and test rules
# =============================================================================

TB_BUILD      ?= $(BUILD)/tb
TB_LOGS       ?= $(TB_BUILD)/logs
TB_SEED       ?= 1
TB_TIMEOUT    ?= 1800
TB_ARGS       ?=
TB_RTL_F      ?= rtl/dbs_top.f
TB_OPT        ?= -O1

TB_TESTS      ?= smoke reviewer \
                 short_k1 short_k2 short_k3 short_k4 short_k5 short_k6 short_k7 short_k8 \
                 multi_block back_to_back zero_length unaligned patterns random_jobs \
                 slverr decerr fatal fatal_idle err_burst abort halt invalid overflow regs \
                 reset_first reset_traffic \
                 slot_reuse invariants transform_time coder_rate \
                 many_small_after_large mixed_block_sizes completion_ring_full scratch_exact \
                 ring_races abort_states timing_spread \
                 reg_same_cycle stats_reset short_blocks throughput sort_load \
                 cycles_ok cycles_sort_stop cycles_code_stop cycles_overflow reg_rules \
                 stream_capacity stream_stop stream_sweep stream_code_limit \
                 error_next_sort reset_open_access copy_slot_free \
                 axi_interleave axil_corners rule_checks addr_top desc_random \
                 idle_error_order idle_post
TB_TESTS_TWO  ?= two_inst throughput_two
# The longest runs, which start first under make -j
TB_FIRST      := timing_spread two_inst random_jobs patterns many_small_after_large slot_reuse \
                 back_to_back

# Measurement runs outside CI, with their own arguments
TB_PERF_ARGS  := +tt_kib=1024 +spread_kib=64 +cr_kib=1024

TB_DUT        := -f $(TB_RTL_F)
TB_BIN        := $(TB_BUILD)/obj/Vtb_top

TB_SV         := dv/tb/dbs_tb_regs_pkg.sv dv/bfm/dbs_axi_mem.sv dv/bfm/dbs_axi_checker.sv \
                 dv/bfm/dbs_axil_checker.sv dv/bfm/dbs_axil_master.sv dv/tb/tb_top.sv \
                 formal/dbs_scatter_lane_sva.sv
TB_C          := dv/bfm/dbs_axi_mem.c dv/tb/tb_util.c dv/model/dbs_model.c dv/model/dbs_gen.c \
                 dv/model/dbs_model_dpi.c
TB_DEPS       := $(TB_SV) $(TB_C) dv/tb/tests/tb_tests.svh dv/tb/tests/tb_review_tests.svh \
                 dv/tb/tests/tb_closure_tests.svh dv/tb/tests/tb_perf_tests.svh \
                 dv/tb/tests/tb_load_tests.svh dv/tb/tests/tb_status_tests.svh \
                 dv/tb/tests/tb_stream_tests.svh dv/tb/tests/tb_audit_tests.svh \
                 dv/tb/tests/tb_axi_tests.svh dv/tb/tests/tb_rule_tests.svh \
                 dv/tb/tests/tb_addr_tests.svh dv/tb/tests/tb_desc_tests.svh \
                 dv/tb/tests/tb_idle_tests.svh dv/tb/tests/tb_idle_post_tests.svh \
                 dv/model/dbs_model_dpi.svh dv/bfm/dbs_axi_mem.h \
                 dv/model/dbs_model.h dv/model/dbs_gen.h formal/dbs_cover_bind.sv \
                 $(wildcard rtl/*/*.sv rtl/*/*/*.sv) $(wildcard $(TB_RTL_F)) $(COVERAGE_FLAG)

# X and initial values are random, and RAM models start random too. The model
# is compiled at -O1, which takes about half the compile time of -O2 for a
# few percent of simulation speed.
TB_VFLAGS     := --binary --timing --assert -O2 -Wno-fatal -Wno-lint -Wno-style \
                 --x-assign unique --x-initial unique --timescale 1ns/1ps \
                 --top-module tb_top -Idv/model -Idv/tb/tests -j $(VERILATOR_JOBS) \
                 -CFLAGS "-I$(abspath dv/bfm) -I$(abspath dv/model)" \
                 -MAKEFLAGS "OPT_FAST=$(TB_OPT) OPT_SLOW=-O0 OPT_GLOBAL=$(TB_OPT)" \
                 $(COVERAGE_VFLAGS) $(if $(filter 1,$(COVERAGE)),formal/dbs_cover_bind.sv)
TB_RUNFLAGS   = +seed=$(TB_SEED) +verilator+seed+$(TB_SEED) +verilator+rand+reset+2 $(TB_ARGS)

.PHONY: tb-build test-top test-top-perf tb-force

# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------
# One binary holds two engines on one memory. The second runs only under +two.
tb-build: $(TB_BIN)

$(TB_BIN): $(TB_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(TB_VFLAGS) -Mdir $(@D) -o Vtb_top $(TB_DUT) $(TB_SV) $(abspath $(TB_C)) \
	  > $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; exit 1; }

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
# A run that ends without its own result line, crashes, stops on an assertion
# or times out is written down as a failure. The result line ends with the
# run's wall and CPU seconds. A pass with seed 1 and no TB_ARGS also leaves
# its file in $(PASSED), as the unit benches do.
$(TB_LOGS)/%.result: $(TB_BIN) tb-force
	@mkdir -p $(@D) $(COVERAGE_DAT) $(PASSED)
	@rm -f $(COVERAGE_DAT)/top_$*.dat $(PASSED)/top_$*
	@rc=0; TIMEFORMAT='%0R %0U'; \
	{ time timeout $(TB_TIMEOUT) $(TB_BIN) +test=$* $(TB_RUNFLAGS) $(TB_TEST_ARGS) \
	  $(call coverage_file,top_$*) > $(@D)/$*.log 2>&1 || rc=$$?; } 2> $(@D)/$*.time; \
	line=$$(grep -E '^(PASS|FAIL) $* ' $(@D)/$*.log | tail -n 1 || true); \
	if [ $$rc -eq 124 ]; then line="FAIL $* seed=$(TB_SEED): time-out after $(TB_TIMEOUT) s"; \
	elif [ -z "$$line" ]; then \
	  line="FAIL $* seed=$(TB_SEED): no result line: $$(grep -m 1 -E '%Error|%Fatal|ERROR' $(@D)/$*.log || tail -n 1 $(@D)/$*.log || true)"; \
	elif [ $$rc -ne 0 ]; then line="FAIL $* seed=$(TB_SEED): exit code $$rc after: $$line"; fi; \
	read wall cpu < $(@D)/$*.time; line="$$line ($$wall s, cpu $$cpu s)"; \
	echo "$$line" > $@; echo "$$line"; \
	if [ "$(TB_SEED)" = 1 ] && [ -z "$(strip $(TB_ARGS))" ] && [ "$${line%% *}" = PASS ]; then \
	  $(call pass_file,$(PASSED)/top_$*); fi

$(addprefix $(TB_LOGS)/,$(addsuffix .result,$(TB_TESTS_TWO))): TB_TEST_ARGS = +two

TB_RUNS       = $(filter $(TB_TESTS) $(TB_TESTS_TWO),$(TB_FIRST)) $(TB_TESTS) $(TB_TESTS_TWO)

test-top: $(addprefix $(TB_LOGS)/,$(addsuffix .result,$(TB_RUNS)))
	@pass=$$(cat $^ | grep -c '^PASS' || true); fail=$$(cat $^ | grep -vc '^PASS' || true); \
	echo "top: $$pass passed, $$fail failed"; test $$fail -eq 0

# Transform time and coder rate at 1 MiB, with logs of their own
test-top-perf:
	$(MAKE) --no-print-directory test-top TB_TESTS="transform_time coder_rate" TB_TESTS_TWO= \
	  TB_ARGS="$(TB_ARGS) $(TB_PERF_ARGS)" TB_TIMEOUT=7200 \
	  TB_LOGS=$(TB_BUILD)/perf COVERAGE_DAT=$(TB_BUILD)/perf
	@grep -h '^RESULT' $(TB_BUILD)/perf/transform_time.log $(TB_BUILD)/perf/coder_rate.log

tb-force:

# -----------------------------------------------------------------------------
# Long runs outside CI
# -----------------------------------------------------------------------------
# Four 1 MiB blocks per instance, 4 MiB blocks of the text and log set at
# order 6, and one 16 MiB block of text and one of zero bytes. Each takes
# ten minutes to over an hour.
TB_LONG_TIMEOUT ?= 28800

.PHONY: test-throughput test-ratio-top test-max-block test-top-load

test-throughput:
	$(MAKE) test-top TB_TESTS=throughput_mib TB_TESTS_TWO=throughput_two_mib \
	  TB_TIMEOUT=$(TB_LONG_TIMEOUT)

test-ratio-top: $(MODEL_BUILD_DIR)/dbs_cli
	$(MAKE) test-top TB_TESTS="ratio_text ratio_log" TB_TESTS_TWO= TB_TIMEOUT=$(TB_LONG_TIMEOUT)
	$(MODEL_PYTHON) dv/scripts/ratio_top.py --cli $(MODEL_BUILD_DIR)/dbs_cli \
	  --work $(TB_BUILD)/ratio $(TB_LOGS)/ratio_text.log $(TB_LOGS)/ratio_log.log

test-max-block:
	$(MAKE) test-top TB_TESTS="max_block max_block_zero" TB_TESTS_TWO= TB_TIMEOUT=$(TB_LONG_TIMEOUT)

# Short blocks of every size and order sorted against the copy of 256 KiB
# blocks, about 22 minutes of one core
test-top-load:
	$(MAKE) --no-print-directory test-top TB_TESTS=sort_load_full TB_TESTS_TWO= \
	  TB_TIMEOUT=$(TB_LONG_TIMEOUT)
	@grep -h '^RESULT load ' $(TB_LOGS)/sort_load_full.log
