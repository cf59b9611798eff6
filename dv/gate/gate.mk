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

GATE_COPT     ?= -O0

# Same options as the RTL testbench, with fewer build jobs. The C++ of the
# netlist model is compiled without optimization by default to shorten the
# build of a very large model.
GATE_VFLAGS   := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                 --x-assign unique --x-initial unique --timescale 1ns/1ps \
                 --top-module tb_top -Idv/model -Idv/tb/tests -j 4 \
                 -CFLAGS "$(GATE_COPT) -I$(abspath dv/bfm) -I$(abspath dv/model)"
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
# The assertions inside the RTL units are not in the netlist. The testbench's
# own checks, the model comparison and the two port checkers bound to dbs_top
# still run, and the cell models' specify blocks are ignored.
#
# The netlist has no parameters, while the testbench sets ADDR_W and ID_W on
# dbs_top and its bound port checkers read them. A copy of the netlist is given
# both as unused parameters, and it stops at time zero unless they equal the
# RTL defaults that the netlist was built with.
GATE_TB_NETLIST := $(GATE_BUILD)/top/dbs_top_netlist.v

$(GATE_TB_NETLIST): $(GATE_NETLIST)
	@mkdir -p $(@D)
	sed -e 's/^module dbs_top(/module dbs_top #(parameter int unsigned ADDR_W = 48, parameter int unsigned ID_W = 4) (/' \
	    -e '$$s/^endmodule$$/  initial if (ADDR_W != 48 || ID_W != 4) $$fatal(1, "netlist: ADDR_W 48 and ID_W 4 only");\nendmodule/' \
	    $< > $@.tmp
	@test $$(grep -c '^module dbs_top #(parameter' $@.tmp) -eq 1 -a $$(tail -n 2 $@.tmp | grep -c 'fatal') -eq 1 || { \
	  rm -f $@.tmp; echo "gate: the netlist header or end was not found" >&2; exit 1; }
	mv $@.tmp $@

$(GATE_BUILD)/top/Vtb_top: $(GATE_TB_NETLIST) $(GATE_MACROS) $(TB_SV) $(TB_C) dv/tb/tests/tb_tests.svh \
                           dv/tb/tests/tb_review_tests.svh dv/model/dbs_model_dpi.svh | gate-cells
	@mkdir -p $(@D)
	verilator $(GATE_VFLAGS) -Mdir $(@D) -o Vtb_top $(GATE_TB_NETLIST) $(GATE_MACROS) $(GATE_CELLS) \
	  $(TB_SV) $(abspath $(TB_C)) > $(@D)/build.log 2>&1 || { \
	  tail -n 30 $(@D)/build.log; echo "gate: the testbench did not build on the netlist" >&2; exit 1; }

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
	grep -E '^(NOTE|ERROR)' $$log | head -n 20 || true; \
	line=$$(grep -E '^(PASS|FAIL) gate_reset' $$log | tail -n 1 || true); \
	if [ $$rc -eq 124 ]; then line="FAIL gate_reset: time-out after $(GATE_TIMEOUT) s"; \
	elif [ -z "$$line" ]; then line="FAIL gate_reset: no result line: $$(tail -n 1 $$log || true)"; \
	elif [ $$rc -ne 0 ]; then line="FAIL gate_reset: exit code $$rc after: $$line"; fi; \
	echo "gate: $$line"; case "$$line" in PASS*) ;; *) exit 1 ;; esac
