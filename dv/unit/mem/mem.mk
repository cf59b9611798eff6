# =============================================================================
# mem.mk
# Memory master unit test and lint
# =============================================================================

MEM_BUILD := $(BUILD)/mem
MEM_SEED  ?= 1
MEM_RTL   := rtl/pkg/dbs_pkg.sv \
             rtl/common/dbs_ram_1r1w.sv \
             rtl/common/dbs_fifo.sv \
             rtl/common/dbs_skid.sv \
             rtl/common/dbs_rr_arb.sv \
             rtl/mem/dbs_mem_read_stream.sv \
             rtl/mem/dbs_mem_read_core.sv \
             rtl/mem/dbs_mem_read.sv \
             rtl/mem/dbs_mem_write.sv \
             rtl/mem/dbs_mem_master.sv

.PHONY: test-mem lint-mem

# RAM contents and unreset flops start random, so nothing may depend on them
test-mem:
	mkdir -p $(MEM_BUILD) $(COVERAGE_DAT) $(PASSED)
	@rm -f $(COVERAGE_DAT)/mem.dat $(PASSED)/mem
	$(VERILATOR) --binary --timing --assert -Wall -Wno-fatal rtl/lint.vlt $(COVERAGE_VFLAGS) $(UNIT_CXX_NOOPT) \
	  -x-assign unique -x-initial unique --timescale 1ns/1ps -j $(VERILATOR_JOBS) \
	  --top-module tb_mem -Mdir $(MEM_BUILD)/obj -o Vtb_mem \
	  $(MEM_RTL) dv/unit/mem/tb_mem.sv > $(MEM_BUILD)/build.log 2>&1 \
	  || { tail -n 30 $(MEM_BUILD)/build.log; echo "mem: 0 passed, 1 failed"; exit 1; }
	$(MEM_BUILD)/obj/Vtb_mem +verilator+rand+reset+2 +verilator+seed+$(MEM_SEED) +verilator+quiet \
	  $(call coverage_file,mem) \
	  > $(MEM_BUILD)/test.log 2>&1 || true
	@grep -vE '^mem: ' $(MEM_BUILD)/test.log || true
	@if grep -qE '^mem: [0-9]+ passed, [0-9]+ failed$$' $(MEM_BUILD)/test.log; then \
	  grep -E '^mem: ' $(MEM_BUILD)/test.log | tail -n 1; \
	else \
	  echo "mem: $$(grep -c '^  PASS' $(MEM_BUILD)/test.log) passed, $$(( $$(grep -c '^  FAIL' $(MEM_BUILD)/test.log) + 1 )) failed"; \
	  exit 1; \
	fi
	@grep -qE '^mem: [0-9]+ passed, 0 failed$$' $(MEM_BUILD)/test.log
	@if [ "$(MEM_SEED)" = 1 ]; then $(call pass_file,$(PASSED)/mem); fi

lint-mem:
	verilator --lint-only -Wall --top-module dbs_mem_master rtl/lint.vlt $(MEM_RTL)
	slang --top dbs_mem_master $(MEM_RTL)
