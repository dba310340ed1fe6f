# ============================================================================
# gate.mk : gate-level simulation of synthesized netlists
# ============================================================================

# The platform's standard-cell models are used as they are. Its RAM models do
# not match the macros' Liberty views, so dv/gate/asl_gate_macros.v stands in.
GATE_CELL_DIR    := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS       := $(addprefix $(GATE_CELL_DIR)/asap7sc7p5t_, \
                      AO_RVT_TT_201020.v INVBUF_RVT_TT_201020.v OA_RVT_TT_201020.v \
                      SEQ_RVT_TT_220101.v SIMPLE_RVT_TT_201020.v)
GATE_MACROS      := dv/gate/asl_gate_macros.v
GATE_NETLIST     ?= $(BUILD)/syn/results/asap7/asl_top/base/1_2_yosys.v
GATE_CSR_NETLIST := $(PNR_WORK)/results/asap7/asl_csr/base/1_2_yosys.v
IVERILOG         ?= iverilog
VVP              ?= vvp

# Icarus prints "sorry" for the models' ifnone edge paths, which only carry
# timing, so those lines are dropped from the build log.
define GATE_XSTART
	@mkdir -p $(BUILD)/gate
	@test -f $(2) || { echo "gate: no netlist $(2)"; exit 1; }
	rm -f $(BUILD)/gate/xstart_$(1).vvp $(BUILD)/gate/xstart_$(1).log
	set -o pipefail; $(IVERILOG) -g2012 -Irtl/include -o $(BUILD)/gate/xstart_$(1).vvp \
	  -s gate_xstart_$(1) dv/gate/gate_xstart_$(1).v $(2) $(GATE_MACROS) $(GATE_CELLS) 2>&1 | \
	  { grep -v 'sorry: ifnone with an edge-sensitive path' || true; } | tee $(BUILD)/gate/xstart_$(1).build.log
	set -o pipefail; $(VVP) -n $(BUILD)/gate/xstart_$(1).vvp | tee $(BUILD)/gate/xstart_$(1).log
	@grep -q '^XSTART PASS' $(BUILD)/gate/xstart_$(1).log
endef

.PHONY: gate-xstart gate-xstart-csr gate-xstart-top
gate-xstart: gate-xstart-csr gate-xstart-top

$(GATE_CSR_NETLIST):
	$(PNR_ORFS) ASL_UNIT=asl_csr synth

gate-xstart-csr: $(GATE_CSR_NETLIST)
	$(call GATE_XSTART,csr,$(GATE_CSR_NETLIST))

gate-xstart-top:
	$(call GATE_XSTART,top,$(GATE_NETLIST))

# ---------------------------------------------------------------- smoke test
# The top-level testbench runs against the netlist, with the reference model
# checking every decision. Verilator takes no UDP tables, so the cells are
# modelled from their Liberty functions, and the bound checkers, which name
# RTL signals, are left out.
GATE_LIBERTY := $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_, \
                  AO_RVT_TT_nldm_211120.lib.gz INVBUF_RVT_TT_nldm_220122.lib.gz \
                  OA_RVT_TT_nldm_211120.lib.gz SEQ_RVT_TT_nldm_220123.lib \
                  SIMPLE_RVT_TT_nldm_211120.lib.gz)

$(BUILD)/gate/asap7_cells.v: dv/gate/liberty_models.py
	@mkdir -p $(BUILD)/gate
	python3 dv/gate/liberty_models.py -o $@ $(GATE_LIBERTY)

$(BUILD)/gate/smoke/Vasl_top: $(TB_SOURCES) $(TB_HEADERS) $(BUILD)/gate/asap7_cells.v $(GATE_MACROS) $(GATE_NETLIST)
	@mkdir -p $(BUILD)/gate/smoke
	$(VERILATOR) $(VFLAGS) --vpi --Mdir $(BUILD)/gate/smoke \
	  -Wno-lint -Wno-style -Wno-MULTIDRIVEN \
	  $(GATE_NETLIST) $(BUILD)/gate/asap7_cells.v $(GATE_MACROS) \
	  --top-module asl_top -o Vasl_top \
	  -CFLAGS "-I$(abspath $(TB_DIR)) -I$(abspath $(TB_MODEL)) -I$(abspath sw/include)" \
	  -CFLAGS "-DASL_TB_CONG=1 -DASL_TB_FLOWLET=1 -DVL_USER_STOP" \
	  $(TB_SOURCES) >$(BUILD)/gate/smoke.build.log 2>&1 || \
	  { tail -40 $(BUILD)/gate/smoke.build.log; exit 1; }

.PHONY: gate-smoke
gate-smoke: $(BUILD)/gate/smoke/Vasl_top
	@dv/scripts/run_test.sh $(BUILD)/results gate_smoke_full 3600 $(BUILD)/gate/smoke/Vasl_top \
	  +test=smoke +verilator+rand+reset+2 +verilator+seed+11
	@grep -qx PASS $(BUILD)/results/gate_smoke_full.result

# ---------------------------------------------------------------- T3 power
# The T3 test runs on the RTL with a SAIF trace of its counted span, once a
# load, and OpenSTA reads each trace onto the block netlist. Synthesis renames
# the register output nets but keeps each register bit's RTL name in its
# flop's instance name, so syn/power_map.py rewrites the trace onto flop
# output pins, macro pins and ports, and OpenSTA propagates activity from
# there through the logic between them.
NETLIST     ?= $(BUILD)/syn/results/asap7/asl_top/base/1_2_yosys.v
POWER_DIR   := $(BUILD)/power
POWER_LOADS := 10 100

$(POWER_DIR)/Vasl_top: $(TB_SOURCES) $(TB_HEADERS) $(TB_RTL) $(SVA_FILES) $(TB_DIR)/tb_errors.vlt \
                       dv/gate/power_saif.cpp
	@mkdir -p $(POWER_DIR)
	$(VERILATOR) $(VFLAGS) --vpi --trace-saif --trace-underscore --Mdir $(POWER_DIR) \
	  $(TB_DIR)/tb_errors.vlt -f rtl/asl_full.f $(SVA_FILES) \
	  --top-module asl_top -o Vasl_top \
	  -CFLAGS "-I$(abspath $(TB_DIR)) -I$(abspath $(TB_MODEL)) -I$(abspath sw/include)" \
	  -CFLAGS "-DASL_TB_CONG=1 -DASL_TB_FLOWLET=1 -DVL_USER_STOP" \
	  $(TB_SOURCES) $(abspath dv/gate/power_saif.cpp) >$(POWER_DIR).build.log 2>&1 || \
	  { tail -40 $(POWER_DIR).build.log; exit 1; }

# A failed test leaves no trace behind, so no figure is read from it.
$(POWER_DIR)/t3_load%.saif: $(POWER_DIR)/Vasl_top
	rm -f $@
	@dv/scripts/run_test.sh $(BUILD)/results power_t3_load$* 1800 $(POWER_DIR)/Vasl_top \
	  +test=t3 +load=$* +verilator+rand+reset+2 +verilator+seed+101 +saif=$@
	@grep -qx PASS $(BUILD)/results/power_t3_load$*.result || { rm -f $@; exit 1; }

$(POWER_DIR)/t3_load%.rpt: $(POWER_DIR)/t3_load%.saif $(NETLIST) syn/power_map.py syn/power_t3.tcl
	python3 syn/power_map.py $< TOP/asl_top $(NETLIST) asl_top $(POWER_DIR)/t3_load$*_netlist.saif >$@.tmp
	ASL_NETLIST=$(NETLIST) ASL_SAIF=$(POWER_DIR)/t3_load$*_netlist.saif \
	  sta -no_init -exit syn/power_t3.tcl >>$@.tmp 2>&1 || { tail -20 $@.tmp; exit 1; }
	mv $@.tmp $@

.SECONDARY: $(foreach load,$(POWER_LOADS),$(POWER_DIR)/t3_load$(load).saif)

power: $(foreach load,$(POWER_LOADS),$(POWER_DIR)/t3_load$(load).rpt)
	set -o pipefail; python3 syn/power_table.py $(foreach load,$(POWER_LOADS),$(load)=$(POWER_DIR)/t3_load$(load).rpt) \
	  $(foreach load,$(POWER_LOADS),$(BUILD)/results/power_t3_load$(load).log) | tee $(POWER_DIR)/t3_power.txt
