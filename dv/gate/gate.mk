# =============================================================================
# gate.mk
# Gate-level tests of the synthesized dbs_top netlist
# =============================================================================

GATE_BUILD    ?= $(BUILD)/gate
GATE_NETLIST  := $(BUILD)/syn/dbs_top/results/asap7/dbs_top/base/1_2_yosys.v
GATE_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS    := $(wildcard $(GATE_CELL_DIR)/*RVT*.v) $(wildcard $(GATE_CELL_DIR)/empty.v)
GATE_LIB_DIR  := $(FLOW_HOME)/platforms/asap7/lib/NLDM
GATE_LIBS     := $(sort $(wildcard $(GATE_LIB_DIR)/asap7sc7p5t_*_RVT_TT_nldm_2*.lib*))
GATE_MACROS   := $(wildcard rtl/common/asap7/*.sv)
GATE_STUBS    := $(wildcard rtl/common/asap7/fake*.sv)
GATE_SOURCES  := $(wildcard rtl/*.f rtl/*/*.sv) syn/config.mk syn/constraint.sdc
GATE_TEST     ?= smoke
GATE_SEED     ?= 1
GATE_TIMEOUT  ?= 14400
GATE_BUILD_TIMEOUT ?= 7200
IVERILOG      ?= iverilog
VVP           ?= vvp

# The C++ of the netlist is compiled without optimization by default, which
# shortens its build by more than it slows the smoke test.
GATE_COPT     ?= -O0

# Same options as the RTL testbench, with fewer build jobs. The scatter lane
# checker is left out because its unit is not in the netlist.
GATE_VFLAGS   := --main --exe --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                 --x-assign unique --x-initial unique --timescale 1ns/1ps \
                 --top-module tb_top -Idv/model -Idv/tb/tests -j 4 \
                 -CFLAGS "-I$(abspath dv/bfm) -I$(abspath dv/model)"
GATE_CFLAGS   := OPT_FAST=$(GATE_COPT) OPT_SLOW=-O0 OPT_GLOBAL=$(GATE_COPT)
GATE_TB_SV    := $(filter-out formal/% dv/tb/tb_top.sv,$(TB_SV))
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
	@test $(words $(GATE_LIBS)) -eq 5 || { \
	  echo "gate: FLOW_HOME does not hold the five RVT TT Liberty files of ASAP7" >&2; exit 1; }

# -----------------------------------------------------------------------------
# Top-level test on the netlist
# -----------------------------------------------------------------------------
# Verilator does not finish a build of the netlist with the cell models as
# modules. Yosys first replaces every standard cell by the function of its
# Liberty cell, so the build sees plain gates and $_DFF_P_ flip-flops. The
# macros stay black boxes until the testbench build adds their models. Any
# other cell left after flattening stops the step, because a latch, a flip-flop
# with set or reset, or a cell without a function would not be modelled.
GATE_LOGIC    := $(GATE_BUILD)/top/dbs_top_logic.v
GATE_LOGIC_YS  = read_liberty -ignore_miss_func $(GATE_LIBS); \
                 read_verilog -sv -lib $(GATE_STUBS); \
                 read_verilog $(GATE_NETLIST); \
                 hierarchy -check -top dbs_top; \
                 flatten; \
                 opt_expr; \
                 opt_merge; \
                 opt_clean -purge; \
                 tee -o $(GATE_LOGIC).stat stat; \
                 select -assert-none t:* t:$$_AND_ t:$$_OR_ t:$$_NOT_ t:$$_XOR_ t:$$_DFF_P_ t:fake* %u %u %u %u %u %d; \
                 write_verilog -noattr $(GATE_LOGIC).tmp

$(GATE_LOGIC): $(GATE_NETLIST) $(GATE_STUBS) | gate-cells
	@mkdir -p $(@D)
	timeout $(GATE_BUILD_TIMEOUT) $(YOSYS) -q -l $(@D)/logic.log -p '$(GATE_LOGIC_YS)' > /dev/null || { \
	  grep -m 3 -E 'ERROR|Assertion' $(@D)/logic.log; \
	  echo "gate: the netlist was not turned into logic" >&2; exit 1; }
	mv $@.tmp $@

# The netlist has no parameters, while the testbench sets ADDR_W and ID_W on
# dbs_top and its bound port checkers read them. A copy of the netlist is given
# both as unused parameters, and it stops at time zero unless they equal the
# RTL defaults that the netlist was built with.
GATE_TB_NETLIST := $(GATE_BUILD)/top/dbs_top_netlist.v

$(GATE_TB_NETLIST): $(GATE_LOGIC)
	@mkdir -p $(@D)
	sed -e 's/^module dbs_top(/module dbs_top #(parameter int unsigned ADDR_W = 48, parameter int unsigned ID_W = 4) (/' \
	    -e '$$s/^endmodule$$/  initial if (ADDR_W != 48 || ID_W != 4) $$fatal(1, "netlist: ADDR_W 48 and ID_W 4 only");\nendmodule/' \
	    $< > $@.tmp
	@test $$(grep -c '^module dbs_top #(parameter' $@.tmp) -eq 1 -a $$(tail -n 2 $@.tmp | grep -c 'fatal') -eq 1 || { \
	  rm -f $@.tmp; echo "gate: the netlist header or end was not found" >&2; exit 1; }
	mv $@.tmp $@

# Verilator copies the logic of a module into every instance, so the build
# uses a copy of the testbench with one engine instead of two. The tests that
# need the second engine (+two) do not run on the netlist.
GATE_TB_TOP   := $(GATE_BUILD)/top/tb_top.sv

$(GATE_TB_TOP): dv/tb/tb_top.sv
	@mkdir -p $(@D)
	sed -e 's/^  localparam int INST = 2;$$/  localparam int INST = 1;/' $< > $@.tmp
	@test $$(grep -c '^  localparam int INST = 1;$$' $@.tmp) -eq 1 || { \
	  rm -f $@.tmp; echo "gate: the engine count of the testbench was not found" >&2; exit 1; }
	mv $@.tmp $@

# The assertions inside the RTL units are not in the netlist. The testbench's
# own checks, the model comparison and the two port checkers bound to dbs_top
# still run. The C++ is compiled in a step of its own, because Verilator holds
# all of its memory while its own build runs.
GATE_BIN      := $(GATE_BUILD)/top/obj/Vtb_top

$(GATE_BIN): $(GATE_TB_NETLIST) $(GATE_TB_TOP) $(GATE_MACROS) $(GATE_TB_SV) $(TB_C) \
             $(wildcard dv/tb/tests/*.svh) dv/model/dbs_model_dpi.svh $(MODEL_HEADERS)
	@mkdir -p $(@D)
	timeout $(GATE_BUILD_TIMEOUT) $(VERILATOR) $(GATE_VFLAGS) -Mdir $(@D) -o Vtb_top $(GATE_TB_NETLIST) \
	  $(GATE_MACROS) $(GATE_TB_SV) $(GATE_TB_TOP) $(abspath $(TB_C)) > $(@D)/../build.log 2>&1 || { \
	  tail -n 30 $(@D)/../build.log; echo "gate: Verilator did not convert the netlist" >&2; exit 1; }
	timeout $(GATE_BUILD_TIMEOUT) $(MAKE) --no-print-directory -C $(@D) -f Vtb_top.mk -j 4 $(GATE_CFLAGS) \
	  >> $(@D)/../build.log 2>&1 || { \
	  tail -n 30 $(@D)/../build.log; echo "gate: the C++ of the netlist did not compile" >&2; exit 1; }

gate-test: $(GATE_BIN)
	@mkdir -p $(GATE_BUILD)/logs
	@rc=0; log=$(GATE_BUILD)/logs/$(GATE_TEST).log; TIMEFORMAT='%0R %0U'; \
	{ time timeout $(GATE_TIMEOUT) $< +test=$(GATE_TEST) $(GATE_RUNFLAGS) > $$log 2>&1 || rc=$$?; } 2> $$log.time; \
	line=$$(grep -E '^(PASS|FAIL) $(GATE_TEST) ' $$log | tail -n 1 || true); \
	if [ $$rc -eq 124 ]; then line="FAIL $(GATE_TEST) seed=$(GATE_SEED): time-out after $(GATE_TIMEOUT) s"; \
	elif [ -z "$$line" ]; then \
	  line="FAIL $(GATE_TEST) seed=$(GATE_SEED): no result line: $$(grep -m 1 -E '%Error|%Fatal|ERROR' $$log || tail -n 1 $$log || true)"; \
	elif [ $$rc -ne 0 ]; then line="FAIL $(GATE_TEST) seed=$(GATE_SEED): exit code $$rc after: $$line"; fi; \
	read wall cpu < $$log.time; line="$$line ($$wall s, cpu $$cpu s)"; \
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
