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
