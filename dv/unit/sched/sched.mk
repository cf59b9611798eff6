# =============================================================================
# sched.mk
# Block scheduler and stream writer unit test
# =============================================================================

SCHED_BUILD := $(BUILD)/sched
SCHED_RTL   := rtl/pkg/dbs_pkg.sv \
               rtl/common/dbs_ram_1r1w.sv \
               rtl/common/dbs_fifo.sv \
               rtl/ctrl/dbs_sched_layout.sv \
               rtl/ctrl/dbs_sched_code.sv \
               rtl/ctrl/dbs_block_sched.sv \
               rtl/ctrl/dbs_writer_pack.sv \
               rtl/ctrl/dbs_stream_writer.sv
SCHED_TB    := dv/unit/sched/tb_sched_pkg.sv \
               dv/unit/sched/tb_client_mem.sv \
               dv/unit/sched/tb_sort_model.sv \
               dv/unit/sched/tb_code_model.sv \
               dv/unit/sched/tb_sched.sv

.PHONY: test-sched

# The testbench models use blocking assignments in clocked blocks and leave
# some fields of their records unread, so those two rules are off for it. The
# result line is the last line of the run, and the target fails unless it
# reports no failure.
test-sched:
	mkdir -p $(SCHED_BUILD) $(COVERAGE_DAT) $(PASSED)
	@rm -f $(COVERAGE_DAT)/sched.dat $(PASSED)/sched
	$(VERILATOR) --binary -j $(VERILATOR_JOBS) --timing --assert -Wall -Wno-fatal rtl/lint.vlt \
	  $(COVERAGE_VFLAGS) $(UNIT_CXX_OPT) \
	  -Wno-BLKSEQ -Wno-UNUSEDSIGNAL \
	  --top-module tb_sched -Mdir $(SCHED_BUILD)/obj -o tb_sched \
	  $(SCHED_RTL) $(SCHED_TB) > $(SCHED_BUILD)/build.log 2>&1 || \
	  { cat $(SCHED_BUILD)/build.log; exit 1; }
	@$(SCHED_BUILD)/obj/tb_sched +verilator+quiet $(SCHED_ARGS) $(call coverage_file,sched) | \
	  grep -v 'Verilog $$finish$$' | tee $(SCHED_BUILD)/run.log
	@tail -n 1 $(SCHED_BUILD)/run.log | grep -q '^sched: [0-9]* passed, 0 failed$$'
	@if [ -z "$(SCHED_ARGS)" ]; then $(call pass_file,$(PASSED)/sched); fi
