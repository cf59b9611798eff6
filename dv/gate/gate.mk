# =============================================================================
# gate.mk
# Gate-level tests of the synthesized dbs_top netlist
# =============================================================================

GATE_BUILD    ?= $(BUILD)/gate
GATE_NETLIST  := $(BUILD)/syn/dbs_top/results/asap7/dbs_top/base/1_2_yosys.v
GATE_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS    := $(wildcard $(GATE_CELL_DIR)/*RVT*.v) $(wildcard $(GATE_CELL_DIR)/empty.v)
GATE_MACROS   := $(wildcard rtl/common/asap7/*.sv)
GATE_SOURCES  := $(wildcard rtl/*.f rtl/*/*.sv) syn/config.mk syn/constraint.sdc
GATE_TEST     ?= smoke
GATE_SEED     ?= 1
GATE_TIMEOUT  ?= 14400
IVERILOG      ?= iverilog
VVP           ?= vvp

# Same options as the RTL testbench, with fewer build jobs and a lighter C++
# optimization because the netlist model is very large.
GATE_VFLAGS   := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wwarn-PINNOTFOUND \
                 --x-assign unique --x-initial unique --timescale 1ns/1ps \
                 --top-module tb_top -Idv/model -Idv/tb/tests -j 4 \
                 -CFLAGS "-O1 -I$(abspath dv/bfm) -I$(abspath dv/model)"
GATE_RUNFLAGS := +seed=$(GATE_SEED) +verilator+seed+$(GATE_SEED) +verilator+rand+reset+2

.PHONY: gate-test gate-reset gate-cells

# -----------------------------------------------------------------------------
# Netlist and cell models
# -----------------------------------------------------------------------------
# The netlist is the output of make synth, which runs again when it is missing
# or older than the RTL or the synthesis setup.
$(GATE_NETLIST): $(GATE_SOURCES)
	@echo "gate: $(GATE_NETLIST) is missing or out of date, running make synth"
	$(MAKE) --no-print-directory synth SYNTH_TOP=dbs_top

gate-cells:
	@test -n "$(FLOW_HOME)" -a -f "$(GATE_CELL_DIR)/empty.v" -a -n "$(filter %RVT_TT_220101.v,$(GATE_CELLS))" || { \
	  echo "gate: FLOW_HOME does not hold the ASAP7 cell models" >&2; exit 1; }

# -----------------------------------------------------------------------------
# Top-level test on the netlist
# -----------------------------------------------------------------------------
# The netlist has no parameters, so the testbench's ADDR_W and ID_W overrides
# (equal to the RTL defaults) are dropped with a warning. Any other pin that
# is not found stops the build.
$(GATE_BUILD)/top/Vtb_top: $(GATE_NETLIST) $(GATE_MACROS) $(TB_SV) $(TB_C) dv/tb/tests/tb_tests.svh \
                           dv/tb/tests/tb_review_tests.svh dv/model/dbs_model_dpi.svh | gate-cells
	@mkdir -p $(@D)
	verilator $(GATE_VFLAGS) -Mdir $(@D) -o Vtb_top $(GATE_NETLIST) $(GATE_MACROS) $(GATE_CELLS) \
	  $(TB_SV) $(abspath $(TB_C)) > $(@D)/build.log 2>&1 || { \
	  tail -n 30 $(@D)/build.log; echo "gate: the testbench did not build on the netlist" >&2; exit 1; }
	@if grep PINNOTFOUND $(@D)/build.log | grep -vE "Parameter not found: '(ADDR_W|ID_W)'"; then \
	  rm -f $@; echo "gate: the netlist lacks a port of dbs_top" >&2; exit 1; fi

gate-test: $(GATE_BUILD)/top/Vtb_top
	@mkdir -p $(GATE_BUILD)/logs
	@rc=0; log=$(GATE_BUILD)/logs/$(GATE_TEST).log; \
	timeout $(GATE_TIMEOUT) $< +test=$(GATE_TEST) $(GATE_RUNFLAGS) > $$log 2>&1 || rc=$$?; \
	line=$$(grep -E '^(PASS|FAIL) $(GATE_TEST) ' $$log | tail -n 1 || true); \
	if [ $$rc -eq 124 ]; then line="FAIL $(GATE_TEST) seed=$(GATE_SEED): time-out after $(GATE_TIMEOUT) s"; \
	elif [ -z "$$line" ]; then \
	  line="FAIL $(GATE_TEST) seed=$(GATE_SEED): no result line: $$(grep -m 1 -E '%Error|%Fatal|ERROR' $$log || tail -n 1 $$log || true)"; \
	elif [ $$rc -ne 0 ]; then line="FAIL $(GATE_TEST) seed=$(GATE_SEED): exit code $$rc after: $$line"; fi; \
	echo "gate: $$line"; case "$$line" in PASS*) ;; *) exit 1 ;; esac

# -----------------------------------------------------------------------------
# Reset from X on the netlist
# -----------------------------------------------------------------------------
gate-reset: $(GATE_NETLIST) dv/gate/tb_gate_reset.sv $(GATE_MACROS) | gate-cells
	@mkdir -p $(GATE_BUILD)/reset
	$(IVERILOG) -g2012 -s tb_gate_reset -o $(GATE_BUILD)/reset/tb_gate_reset.vvp \
	  dv/gate/tb_gate_reset.sv $(GATE_NETLIST) $(GATE_MACROS) $(GATE_CELLS) \
	  > $(GATE_BUILD)/reset/build.log 2>&1 || { \
	  grep -v "sorry: ifnone" $(GATE_BUILD)/reset/build.log | tail -n 30; \
	  echo "gate: the reset testbench did not build on the netlist" >&2; exit 1; }
	@rc=0; log=$(GATE_BUILD)/reset/run.log; \
	timeout $(GATE_TIMEOUT) $(VVP) -n $(GATE_BUILD)/reset/tb_gate_reset.vvp > $$log 2>&1 || rc=$$?; \
	grep -E '^ERROR' $$log | head -n 20 || true; \
	line=$$(grep -E '^(PASS|FAIL) gate_reset' $$log | tail -n 1 || true); \
	if [ $$rc -eq 124 ]; then line="FAIL gate_reset: time-out after $(GATE_TIMEOUT) s"; \
	elif [ -z "$$line" ]; then line="FAIL gate_reset: no result line: $$(tail -n 1 $$log || true)"; \
	elif [ $$rc -ne 0 ]; then line="FAIL gate_reset: exit code $$rc after: $$line"; fi; \
	echo "gate: $$line"; case "$$line" in PASS*) ;; *) exit 1 ;; esac
