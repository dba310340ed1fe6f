# ============================================================================
# tb.mk : top-level testbench builds and tests
# ============================================================================

TB_DIR      := dv/tb
TB_MODEL    := dv/model
TB_SOURCES  := $(abspath $(TB_DIR)/tb_main.cpp $(TB_DIR)/tb_env.cpp $(TB_DIR)/tb_tests.cpp \
                $(TB_DIR)/tb_corner.cpp $(TB_DIR)/tb_fabric.cpp $(TB_DIR)/tb_errors.cpp $(TB_DIR)/tb_cover.cpp \
                $(TB_DIR)/tb_review.cpp $(TB_DIR)/tb_pick.cpp $(TB_DIR)/tb_tile.cpp $(TB_DIR)/tb_bound.cpp \
                $(TB_DIR)/tb_incast.cpp $(TB_DIR)/tb_wbuf.cpp $(TB_DIR)/tb_sweep.cpp $(TB_DIR)/tb_keep.cpp $(TB_DIR)/tb_fwd.cpp \
                $(TB_DIR)/tb_chg.cpp $(TB_DIR)/tb_mark.cpp $(TB_DIR)/tb_vpi.cpp $(TB_DIR)/tb_weight.cpp $(TB_DIR)/tb_wedge.cpp $(TB_DIR)/tb_remap.cpp \
                $(TB_DIR)/tb_repair.cpp \
                $(TB_MODEL)/asl_model.cpp $(TB_MODEL)/asl_model_pick.cpp $(TB_MODEL)/asl_model_skew.cpp)
TB_HEADERS  := $(wildcard $(TB_DIR)/*.h $(TB_MODEL)/*.h sw/include/asl_regs.h)
TB_RTL      := $(wildcard rtl/*.v rtl/*.f rtl/units/*.v rtl/lib/*.v rtl/include/*.vh)

TB_CONG_full          := 1
TB_FLOWLET_full       := 1
TB_CONG_hash_flowlet  := 0
TB_FLOWLET_hash_flowlet := 1
TB_CONG_hash_only     := 0
TB_FLOWLET_hash_only  := 0

# ---------------------------------------------------------------- builds
tb-build: $(foreach b,$(BUILDS),$(BUILD)/tb/$(b)/Vasl_top)

# The error tests reach the RAM arrays through VPI to flip stored bits.
$(BUILD)/tb/%/Vasl_top: $(TB_SOURCES) $(TB_HEADERS) $(TB_RTL) $(SVA_FILES) $(TB_DIR)/tb.mk \
                        $(TB_DIR)/tb_errors.vlt
	@mkdir -p $(BUILD)/tb/$*
	$(VERILATOR) $(VFLAGS) --vpi --Mdir $(BUILD)/tb/$* $(TB_DIR)/tb_errors.vlt \
	  -f rtl/asl_$*.f $(SVA_FILES) \
	  --top-module asl_top -o Vasl_top \
	  -CFLAGS "-I$(abspath $(TB_DIR)) -I$(abspath $(TB_MODEL)) -I$(abspath sw/include)" \
	  -CFLAGS "-DASL_TB_CONG=$(TB_CONG_$*) -DASL_TB_FLOWLET=$(TB_FLOWLET_$*) -DVL_USER_STOP" \
	  $(TB_SOURCES) >$(BUILD)/tb/$*.build.log 2>&1 || \
	  { tail -40 $(BUILD)/tb/$*.build.log; exit 1; }

# ---------------------------------------------------------------- tests
# name, build, time-out in seconds, seed
define TB_TEST
TOP_TESTS += test-top_$(1)_$(2)
.PHONY: test-top_$(1)_$(2)
test-top_$(1)_$(2): $(BUILD)/tb/$(2)/Vasl_top
	@dv/scripts/run_test.sh $(BUILD)/results top_$(1)_$(2) $(3) $(BUILD)/tb/$(2)/Vasl_top \
	  +test=$(1) +verilator+rand+reset+2 +verilator+seed+$(4)
endef

$(foreach b,$(BUILDS),$(eval $(call TB_TEST,smoke,$(b),120,11)))
$(foreach b,$(BUILDS),$(eval $(call TB_TEST,random,$(b),300,23)))
$(foreach b,$(BUILDS),$(eval $(call TB_TEST,reset,$(b),120,37)))
$(foreach b,full hash_flowlet,$(eval $(call TB_TEST,burst,$(b),200,41)))
$(foreach b,$(BUILDS),$(eval $(call TB_TEST,commit_traffic,$(b),200,53)))
$(eval $(call TB_TEST,t1,full,200,67))
$(foreach b,full hash_flowlet,$(eval $(call TB_TEST,gap_edge,$(b),200,71)))
$(eval $(call TB_TEST,wrap,full,300,79))
$(foreach b,$(BUILDS),$(eval $(call TB_TEST,weight_random,$(b),240,269)))
$(eval $(call TB_TEST,skew_random,full,400,283))
$(foreach b,hash_flowlet hash_only,$(eval $(call TB_TEST,skew_reduced,$(b),200,293)))

.PHONY: tb-build tb-tests
tb-tests:
	-@ASL_TEST_RECORD_ONLY=1 $(MAKE) --no-print-directory -k $(filter test-top_%,$(TOP_TESTS))
	@dv/scripts/summary.sh $(BUILD)/results $(filter test-top_%,$(TOP_TESTS))

# pick port and to-leaf table tests
include $(TB_DIR)/tb_pick.mk
# drop count timing and flowlet write distance tests
include $(TB_DIR)/tb_bound.mk
# write buffer fill and drop tests
include $(TB_DIR)/tb_wbuf.mk
# sweeper clear and overrun tests
include $(TB_DIR)/tb_sweep.mk
# picks after reset and late interrupt clears
include $(TB_DIR)/tb_irqpick.mk
# flow paths kept through dropped writes and sweeps
include $(TB_DIR)/tb_keep.mk
# drop mark ages, the class rule and dropped remap installs
include $(TB_DIR)/tb_mark.mk
# remap paths kept while a lane is unsettled, and the settle point
include $(TB_DIR)/tb_remap.mk
# paths kept through reserve levels, runs and held slots
include $(TB_DIR)/tb_repair.mk
