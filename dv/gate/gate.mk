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
# timing, so those lines are dropped from the build log. The third argument
# names the output files where one testbench runs on two netlists.
define GATE_XSTART
	@mkdir -p $(BUILD)/gate
	@test -f $(2) || { echo "gate: no netlist $(2)"; exit 1; }
	rm -f $(BUILD)/gate/xstart_$(or $(3),$(1)).vvp $(BUILD)/gate/xstart_$(or $(3),$(1)).log
	set -o pipefail; $(IVERILOG) -Wportbind -g2012 -Irtl/include -Idv/gate -o $(BUILD)/gate/xstart_$(or $(3),$(1)).vvp \
	  -s gate_xstart_$(1) dv/gate/gate_xstart_$(1).v $(2) $(GATE_MACROS) $(GATE_CELLS) 2>&1 | \
	  { grep -v 'sorry: ifnone with an edge-sensitive path' || true; } | tee $(BUILD)/gate/xstart_$(or $(3),$(1)).build.log
	@! grep 'gate_xstart_$(1)\.v:.*dangling input port' $(BUILD)/gate/xstart_$(or $(3),$(1)).build.log || \
	  { echo "gate-xstart-$(1): a unit input is left unconnected in the harness"; exit 1; }
	set -o pipefail; $(VVP) -n $(BUILD)/gate/xstart_$(or $(3),$(1)).vvp | tee $(BUILD)/gate/xstart_$(or $(3),$(1)).log
	@grep -q '^XSTART PASS' $(BUILD)/gate/xstart_$(or $(3),$(1)).log
endef

.PHONY: gate-xstart gate-xstart-csr gate-xstart-csr-final gate-xstart-top
gate-xstart: gate-xstart-csr gate-xstart-top

$(GATE_CSR_NETLIST):
	$(PNR_ORFS) ASL_UNIT=asl_csr synth

gate-xstart-csr: $(GATE_CSR_NETLIST)
	$(call GATE_XSTART,csr,$(GATE_CSR_NETLIST))

# The same check on the routed netlist of make pnr-csr, which holds the clock
# tree and hold buffers. A missing netlist fails, and the flow is not started.
GATE_CSR_FINAL := $(PNR_WORK)/results/asap7/asl_csr/base/6_final.v

gate-xstart-csr-final:
	$(call GATE_XSTART,csr,$(GATE_CSR_FINAL),csr_final)

gate-xstart-top:
	$(call GATE_XSTART,top,$(GATE_NETLIST))

# ---------------------------------------------------------------- block test
# The reference model alone writes every input and expected output of each
# cycle, and gate_block.v replays them on the block from unknown state. The
# RTL run (Icarus, behavioural RAM models) shares the bench and the files.
GATE_BLOCK_DIR   := $(BUILD)/gate/block
GATE_BLOCK_STIM  := $(GATE_BLOCK_DIR)/gate_block_stim
GATE_BLOCK_MODEL := $(TB_MODEL)/asl_model.cpp $(TB_MODEL)/asl_model_pick.cpp $(TB_MODEL)/asl_model_skew.cpp
GATE_BLOCK_FILES := +stim=$(GATE_BLOCK_DIR)/stim.hex +expect=$(GATE_BLOCK_DIR)/expect.hex \
                    +meta=$(GATE_BLOCK_DIR)/meta.hex
GATE_BLOCK_ARGS  ?=
GATE_BLOCK_RTL    = $(shell sed -n 's/^-f //p' rtl/asl_sources.f | xargs cat) $(shell grep -v '^-f' rtl/asl_sources.f)
CXX              ?= g++

$(GATE_BLOCK_STIM): dv/gate/gate_block_stim.cpp $(GATE_BLOCK_MODEL) $(TB_MODEL)/asl_model.h $(TB_MODEL)/asl_timebase.h \
                    sw/include/asl_regs.h
	@mkdir -p $(GATE_BLOCK_DIR)
	$(CXX) -O1 -std=c++17 -Wall -I$(TB_MODEL) -Isw/include -o $@ dv/gate/gate_block_stim.cpp \
	  $(GATE_BLOCK_MODEL) -lz

# The writer leaves no files when its stimulus misses a case it must cover.
$(GATE_BLOCK_DIR)/stim.hex: $(GATE_BLOCK_STIM)
	rm -f $(GATE_BLOCK_DIR)/stim.hex $(GATE_BLOCK_DIR)/expect.hex $(GATE_BLOCK_DIR)/meta.hex
	set -o pipefail; $(GATE_BLOCK_STIM) $(GATE_BLOCK_DIR) | tee $(GATE_BLOCK_DIR)/stim.log

.PHONY: gate-block gate-block-rtl gate-block-stim
gate-block-stim: $(GATE_BLOCK_DIR)/stim.hex

# name, sources; the pass line is required, so a crash or a short file fails.
# GATE_BLOCK_ARGS=+stop=N ends a failing run after N mismatches.
define GATE_BLOCK_RUN
	@mkdir -p $(GATE_BLOCK_DIR)
	rm -f $(GATE_BLOCK_DIR)/$(1).vvp $(GATE_BLOCK_DIR)/$(1).log
	set -o pipefail; $(GATE_TIME) -f "build %e s, largest process %M KiB" -o $(GATE_BLOCK_DIR)/$(1).build.time \
	  $(IVERILOG) -g2012 -Irtl/include -Idv/gate -o $(GATE_BLOCK_DIR)/$(1).vvp -s gate_block \
	  dv/gate/gate_block.v $(2) 2>&1 | \
	  { grep -v 'sorry: ifnone with an edge-sensitive path' || true; } | tee $(GATE_BLOCK_DIR)/$(1).build.log
	set -o pipefail; $(GATE_TIME) -f "run %e s, largest process %M KiB" -o $(GATE_BLOCK_DIR)/$(1).time \
	  $(VVP) -n $(GATE_BLOCK_DIR)/$(1).vvp $(GATE_BLOCK_FILES) $(GATE_BLOCK_ARGS) | tee $(GATE_BLOCK_DIR)/$(1).log
	@cat $(GATE_BLOCK_DIR)/$(1).build.time $(GATE_BLOCK_DIR)/$(1).time
	@grep -q '^BLOCK PASS' $(GATE_BLOCK_DIR)/$(1).log
endef

gate-block-rtl: $(GATE_BLOCK_DIR)/stim.hex
	$(call GATE_BLOCK_RUN,rtl,$(GATE_BLOCK_RTL))

gate-block: $(GATE_BLOCK_DIR)/stim.hex
	@test -f $(GATE_NETLIST) || { echo "gate-block: no netlist $(GATE_NETLIST)"; exit 1; }
	$(call GATE_BLOCK_RUN,netlist,$(GATE_NETLIST) $(GATE_MACROS) $(GATE_CELLS))

# ---------------------------------------------------------------- smoke test
# The top-level testbench runs against netlists, with the reference model
# checking every decision. Verilator takes no UDP tables, so the cells are
# modelled from their Liberty functions, and tap, fill and decap cells from
# the cell LEF get empty models.
GATE_LIBERTY := $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_, \
                  AO_RVT_TT_nldm_211120.lib.gz INVBUF_RVT_TT_nldm_220122.lib.gz \
                  OA_RVT_TT_nldm_211120.lib.gz SEQ_RVT_TT_nldm_220123.lib \
                  SIMPLE_RVT_TT_nldm_211120.lib.gz)
GATE_CELL_LEF := $(FLOW_HOME)/platforms/asap7/lef/asap7sc7p5t_28_R_1x_220121a.lef
GATE_TIME     ?= /usr/bin/time

$(BUILD)/gate/asap7_cells.v: dv/gate/liberty_models.py
	@mkdir -p $(BUILD)/gate
	python3 dv/gate/liberty_models.py -o $@ --lef $(GATE_CELL_LEF) $(GATE_LIBERTY)

GATE_SMOKE_FLAGS := +test=smoke +verilator+rand+reset+2 +verilator+seed+11

# The unit runs compile the generated C++ at the -O1 of the test flags,
# in place of the -Os that Verilator's makefile adds. At -Os none of the
# block's four class files had compiled after 20 minutes on a loaded machine.
GATE_OPT := -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1"
GATE_SMOKE_CFLAGS = -CFLAGS "-I$(abspath $(TB_DIR)) -I$(abspath $(TB_MODEL)) -I$(abspath sw/include)" \
                    -CFLAGS "-DASL_TB_CONG=1 -DASL_TB_FLOWLET=1 -DVL_USER_STOP"

# ---------------------------------------------------------------- unit netlists
# Each unit's layout netlist stands in for every instance of that unit in the
# full build, and the other units stay RTL. Bound checkers of the swapped
# module are left out of that build only (see swap.txt in its folder). The
# Verilator flags are those of the RTL tests, so X start is exercised. Width
# and missing-pin warnings stay on and fail the build, except for the clock
# tree's dummy loads, whose outputs are left open in the netlist.
GATE_UNITS       := $(patsubst rtl/units/asl_%.v,%,$(wildcard rtl/units/asl_*.v))
GATE_UNIT_NETLIST = $(PNR_WORK)/results/asap7/asl_$(1)/base/6_final.v
GATE_FOUND        = $(strip $(foreach u,$(GATE_UNITS),$(if $(wildcard $(call GATE_UNIT_NETLIST,$(u))),$(u))))
GATE_UNIT_DIR     = $(BUILD)/gate/smoke_$(1)
GATE_VLT         := $(TB_DIR)/tb_errors.vlt dv/gate/gate_errors.vlt

# The to-leaf table sets the VALUE_W of its bank arrivals to 3, and the
# netlist of asl_ctb_arrival has the default of 7, so those banks stay RTL.
# They take the netlist of their own run, asl_ctb_tol_arrival. The merge
# queues are laid out inside the bank parts and have no run of their own.
GATE_UNITS                := $(filter-out ctb_queue,$(GATE_UNITS)) ctb_tol_arrival
GATE_SWAP_ctb_arrival     := --keep-rtl asl_ctb_tol
GATE_SWAP_ctb_tol_arrival := --module asl_ctb_arrival --params VALUE_W=3 --only-in asl_ctb_tol

# The swap runs on every call, because PNR_WORK can name a netlist older than
# the one last built. It rewrites swap.sum only when a swapped file changes.
.PHONY: gate-swap-always
.PRECIOUS: $(BUILD)/gate/smoke_%/swap.sum
$(BUILD)/gate/smoke_%/swap.sum: dv/gate/gate_swap.py $(TB_RTL) $(SVA_FILES) $(PNR_WORK)/results/asap7/asl_%/base/6_final.v \
                                gate-swap-always
	python3 dv/gate/gate_swap.py --unit asl_$* --netlist $(call GATE_UNIT_NETLIST,$*) $(GATE_SWAP_$*) \
	  --sva $(SVA_FILES) --out $(call GATE_UNIT_DIR,$*)

$(BUILD)/gate/smoke_%/obj/Vasl_top: $(BUILD)/gate/smoke_%/swap.sum $(TB_SOURCES) $(TB_HEADERS) $(TB_RTL) \
                                    $(BUILD)/gate/asap7_cells.v $(GATE_MACROS) $(GATE_VLT)
	$(GATE_TIME) -f "build %e s, largest process %M KiB" -o $(call GATE_UNIT_DIR,$*)/build_time.txt \
	  $(VERILATOR) $(VFLAGS) $(GATE_OPT) --vpi --Mdir $(call GATE_UNIT_DIR,$*)/obj \
	  -Wno-lint -Wno-style -Wno-MULTIDRIVEN -Wwarn-WIDTH -Wwarn-PINMISSING \
	  $(GATE_VLT) -f $(call GATE_UNIT_DIR,$*)/sources.f $(BUILD)/gate/asap7_cells.v $(GATE_MACROS) \
	  --top-module asl_top -o Vasl_top $(GATE_SMOKE_CFLAGS) \
	  $(TB_SOURCES) >$(call GATE_UNIT_DIR,$*)/build.log 2>&1 || \
	  { tail -40 $(call GATE_UNIT_DIR,$*)/build.log; exit 1; }
	@cat $(call GATE_UNIT_DIR,$*)/build_time.txt
	@! grep -E '%Warning-(WIDTH|PINMISSING)' $(call GATE_UNIT_DIR,$*)/build.log | grep -v '_netlist\.v:.*missing pin' || \
	  { echo "gate-smoke-$*: port width or connection warnings, see $(call GATE_UNIT_DIR,$*)/build.log"; \
	    rm -f $@; exit 1; }

# A missing netlist fails here with its path, before any build starts.
gate-smoke-%:
	@test -f $(call GATE_UNIT_NETLIST,$*) || { echo "gate-smoke-$*: no netlist $(call GATE_UNIT_NETLIST,$*)"; exit 1; }
	@$(MAKE) --no-print-directory $(call GATE_UNIT_DIR,$*)/obj/Vasl_top
	@cat $(call GATE_UNIT_DIR,$*)/swap.txt
	@dv/scripts/run_test.sh $(BUILD)/results gate_smoke_$* 3600 $(call GATE_UNIT_DIR,$*)/obj/Vasl_top $(GATE_SMOKE_FLAGS)
	@echo "gate-smoke-$*: netlist in $$(grep -c '^gate netlist' $(BUILD)/results/gate_smoke_$*.log) instances," \
	  "$$(grep -o 'decisions=[0-9]*' $(BUILD)/results/gate_smoke_$*.log) checked against the model"
	@grep -qx PASS $(BUILD)/results/gate_smoke_$*.result

# The smoke test sends no fabric arrivals, so the random test runs on the
# same build for the units that arrivals reach (asl_fbrx, asl_ctb).
GATE_RANDOM_FLAGS := +test=random +verilator+rand+reset+2 +verilator+seed+23

gate-random-%:
	@test -f $(call GATE_UNIT_NETLIST,$*) || { echo "gate-random-$*: no netlist $(call GATE_UNIT_NETLIST,$*)"; exit 1; }
	@$(MAKE) --no-print-directory $(call GATE_UNIT_DIR,$*)/obj/Vasl_top
	@dv/scripts/run_test.sh $(BUILD)/results gate_random_$* 3600 $(call GATE_UNIT_DIR,$*)/obj/Vasl_top $(GATE_RANDOM_FLAGS)
	@grep -qx PASS $(BUILD)/results/gate_random_$*.result

# Neither test above writes a WEIGHT register. weight_random writes weights
# under traffic and has the model check every remap and tie, and weight_ties
# checks the tie shares of weights up to 15 exactly. Both run on the same
# build, each with the seed of its RTL rule, and the rule fails unless both
# pass.
GATE_WEIGHT_TESTS := weight_random:269 weight_ties:401
GATE_WEIGHT_NAME   = $(word 1,$(subst :, ,$(1)))
GATE_WEIGHT_SEED   = $(word 2,$(subst :, ,$(1)))
GATE_WEIGHT_OUT    = $(BUILD)/results/gate_$(call GATE_WEIGHT_NAME,$(1))_$(2)

gate-weight-%:
	@test -f $(call GATE_UNIT_NETLIST,$*) || { echo "gate-weight-$*: no netlist $(call GATE_UNIT_NETLIST,$*)"; exit 1; }
	@$(MAKE) --no-print-directory $(call GATE_UNIT_DIR,$*)/obj/Vasl_top
	@$(foreach run,$(GATE_WEIGHT_TESTS), \
	  rm -f $(call GATE_WEIGHT_OUT,$(run),$*).time; \
	  dv/scripts/run_test.sh $(BUILD)/results gate_$(call GATE_WEIGHT_NAME,$(run))_$* 3600 \
	    $(GATE_TIME) -f "run %e s, largest process %M KiB" -o $(call GATE_WEIGHT_OUT,$(run),$*).time \
	    $(call GATE_UNIT_DIR,$*)/obj/Vasl_top +test=$(call GATE_WEIGHT_NAME,$(run)) \
	    +verilator+rand+reset+2 +verilator+seed+$(call GATE_WEIGHT_SEED,$(run)); \
	  echo "gate-weight-$*: $(call GATE_WEIGHT_NAME,$(run))" \
	    "$$(grep -o 'cycles=[0-9]* decisions=[0-9]*' $(call GATE_WEIGHT_OUT,$(run),$*).log)" \
	    "$$(cat $(call GATE_WEIGHT_OUT,$(run),$*).time 2>/dev/null)";)
	@status=0; $(foreach run,$(GATE_WEIGHT_TESTS), \
	  grep -qx PASS $(call GATE_WEIGHT_OUT,$(run),$*).result || status=1;) exit $$status

# The adaptive gap random test on the same build, with the seed of its RTL
# rule. It flips stored window and result bits through VPI, in the RAM
# wrappers' arrays or, inside a netlist, in the macro models' arrays, which
# dv/gate/gate_errors.vlt makes public. The rule fails too when the test
# prints no cycle and decision counts.
GATE_SKEW_TEST := skew_random
GATE_SKEW_SEED := 283
GATE_SKEW_OUT   = $(BUILD)/results/gate_$(GATE_SKEW_TEST)_$(1)

gate-skew-%:
	@test -f $(call GATE_UNIT_NETLIST,$*) || { echo "gate-skew-$*: no netlist $(call GATE_UNIT_NETLIST,$*)"; exit 1; }
	@$(MAKE) --no-print-directory $(call GATE_UNIT_DIR,$*)/obj/Vasl_top
	@rm -f $(call GATE_SKEW_OUT,$*).time
	@dv/scripts/run_test.sh $(BUILD)/results gate_$(GATE_SKEW_TEST)_$* 3600 \
	  $(GATE_TIME) -f "run %e s, largest process %M KiB" -o $(call GATE_SKEW_OUT,$*).time \
	  $(call GATE_UNIT_DIR,$*)/obj/Vasl_top +test=$(GATE_SKEW_TEST) \
	  +verilator+rand+reset+2 +verilator+seed+$(GATE_SKEW_SEED)
	@echo "gate-skew-$*: $(GATE_SKEW_TEST)" \
	  "$$(grep -o 'cycles=[0-9]* decisions=[0-9]*' $(call GATE_SKEW_OUT,$*).log)" \
	  "$$(cat $(call GATE_SKEW_OUT,$*).time 2>/dev/null)"
	@grep -q 'cycles=[0-9]* decisions=[0-9]*' $(call GATE_SKEW_OUT,$*).log || \
	  { echo "gate-skew-$*: no cycle and decision counts in $(call GATE_SKEW_OUT,$*).log"; exit 1; }
	@grep -qx PASS $(call GATE_SKEW_OUT,$*).result

# Every unit with a layout netlist under PNR_WORK runs, and one failing does
# not stop the others. No netlist at all fails.
.PHONY: gate-smoke
gate-smoke:
	@echo "gate-smoke: netlists under $(PNR_WORK)"
	@echo "gate-smoke: run     $(or $(GATE_FOUND),none)"
	@echo "gate-smoke: missing $(or $(filter-out $(GATE_FOUND),$(GATE_UNITS)),none)"
	@[ -n "$(GATE_FOUND)" ] || { echo "gate-smoke: no unit netlist found"; exit 1; }
	@status=0; for unit in $(GATE_FOUND); do \
	  $(MAKE) --no-print-directory gate-smoke-$$unit || status=1; \
	done; \
	dv/scripts/summary.sh $(BUILD)/results $(addprefix gate_smoke_,$(GATE_FOUND)); exit $$status

# The block netlist from synth, with every checker left out. It needs far
# more time and memory than the unit runs.
.PHONY: gate-smoke-block
gate-smoke-block: $(BUILD)/gate/smoke/Vasl_top
	@dv/scripts/run_test.sh $(BUILD)/results gate_smoke_block 3600 $(BUILD)/gate/smoke/Vasl_top $(GATE_SMOKE_FLAGS)
	@grep -qx PASS $(BUILD)/results/gate_smoke_block.result

$(BUILD)/gate/smoke/Vasl_top: $(TB_SOURCES) $(TB_HEADERS) $(BUILD)/gate/asap7_cells.v $(GATE_MACROS) $(GATE_NETLIST)
	@mkdir -p $(BUILD)/gate/smoke
	$(VERILATOR) $(VFLAGS) --vpi --Mdir $(BUILD)/gate/smoke \
	  -Wno-lint -Wno-style -Wno-MULTIDRIVEN \
	  $(GATE_NETLIST) $(BUILD)/gate/asap7_cells.v $(GATE_MACROS) \
	  --top-module asl_top -o Vasl_top $(GATE_SMOKE_CFLAGS) \
	  $(TB_SOURCES) >$(BUILD)/gate/smoke.build.log 2>&1 || \
	  { tail -40 $(BUILD)/gate/smoke.build.log; exit 1; }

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
	  +test=t3 +load=$* +verilator+rand+reset+2 +verilator+seed+101 +saif=$@ || { rm -f $@; exit 1; }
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
