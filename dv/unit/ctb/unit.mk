# ============================================================================
# unit.mk : from-leaf table unit tests
# ============================================================================

CTB_DIR  := $(BUILD)/ctb
CTB_BIN  := $(CTB_DIR)/Vasl_ctb
CTB_RTL  := rtl/lib/asl_ram_rf.v rtl/lib/asl_onehot_mux.v $(shell cat rtl/units/asl_ctb.f)
CTB_DEPS := $(CTB_RTL) rtl/include/asl_defs.vh dv/sva/asl_ctb_sva.sv \
            dv/unit/ctb/ctb_tb.vlt dv/unit/ctb/tb_ctb.cpp
CTB_RUN  := +verilator+rand+reset+2

UNIT_TESTS += test-ctb_random test-ctb_queue test-ctb_scrub test-ctb_race test-ctb_overrun \
              test-ctb_saturate test-ctb_read_starve test-ctb_slot
.PHONY: test-ctb_random test-ctb_queue test-ctb_scrub test-ctb_race test-ctb_overrun \
        test-ctb_saturate test-ctb_read_starve test-ctb_slot

# The to-leaf pointer words and skew result slots, driven from the table's
# ports with the to-leaf bound checker, in a binary of their own.
CTB_SLOT_DIR  := $(BUILD)/ctb_slot
CTB_SLOT_BIN  := $(CTB_SLOT_DIR)/Vasl_ctb
CTB_SLOT_SVA  := dv/sva/asl_ctb_sva.sv dv/sva/asl_ctb_tol_sva.sv
CTB_SLOT_DEPS := $(CTB_RTL) $(CTB_SLOT_SVA) rtl/include/asl_defs.vh dv/unit/ctb/tb_ctb_slot.cpp

$(CTB_BIN): $(CTB_DEPS)
	@mkdir -p $(CTB_DIR)
	$(VERILATOR) $(VFLAGS) --vpi --Mdir $(CTB_DIR) --top-module asl_ctb -o Vasl_ctb \
	  dv/unit/ctb/ctb_tb.vlt $(CTB_RTL) dv/sva/asl_ctb_sva.sv dv/unit/ctb/tb_ctb.cpp \
	  >$(CTB_DIR)/build.log 2>&1 || { cat $(CTB_DIR)/build.log; exit 1; }

test-ctb_random: $(CTB_BIN)
	@dv/scripts/run_test.sh $(BUILD)/results ctb_random 240 $(CTB_BIN) \
	  $(CTB_RUN) +verilator+seed+31 +mode=random +seed=31

test-ctb_queue: $(CTB_BIN)
	@dv/scripts/run_test.sh $(BUILD)/results ctb_queue 240 $(CTB_BIN) \
	  $(CTB_RUN) +verilator+seed+32 +mode=queue +seed=32

test-ctb_scrub: $(CTB_BIN)
	@dv/scripts/run_test.sh $(BUILD)/results ctb_scrub 900 $(CTB_BIN) \
	  $(CTB_RUN) +verilator+seed+33 +mode=scrub +seed=33

# The race run is the longest of the table's unit tests (about 100 s of CPU
# time with the bank-copy checkers), and at 240 s it ran out of wall-clock
# time when every core was busy.
test-ctb_race: $(CTB_BIN)
	@dv/scripts/run_test.sh $(BUILD)/results ctb_race 600 $(CTB_BIN) \
	  $(CTB_RUN) +verilator+seed+34 +mode=race +seed=34

test-ctb_overrun: $(CTB_BIN)
	@dv/scripts/run_test.sh $(BUILD)/results ctb_overrun 240 $(CTB_BIN) \
	  $(CTB_RUN) +verilator+seed+35 +mode=overrun +seed=35

test-ctb_saturate: $(CTB_BIN)
	@dv/scripts/run_test.sh $(BUILD)/results ctb_saturate 240 $(CTB_BIN) \
	  $(CTB_RUN) +verilator+seed+36 +mode=saturate +seed=36

test-ctb_read_starve: $(CTB_BIN)
	@dv/scripts/run_test.sh $(BUILD)/results ctb_read_starve 240 $(CTB_BIN) \
	  $(CTB_RUN) +verilator+seed+37 +mode=read_starve +seed=37

$(CTB_SLOT_BIN): $(CTB_SLOT_DEPS)
	@mkdir -p $(CTB_SLOT_DIR)
	$(VERILATOR) $(VFLAGS) --Mdir $(CTB_SLOT_DIR) --top-module asl_ctb -o Vasl_ctb \
	  $(CTB_RTL) $(CTB_SLOT_SVA) dv/unit/ctb/tb_ctb_slot.cpp \
	  >$(CTB_SLOT_DIR)/build.log 2>&1 || { cat $(CTB_SLOT_DIR)/build.log; exit 1; }

test-ctb_slot: $(CTB_SLOT_BIN)
	@dv/scripts/run_test.sh $(BUILD)/results ctb_slot 240 $(CTB_SLOT_BIN) \
	  $(CTB_RUN) +verilator+seed+38 +seed=38
