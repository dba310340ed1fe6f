# ============================================================================
# tb_irqpick.mk : picks after reset and late interrupt clears
# ============================================================================

TB_SOURCES += $(abspath $(TB_DIR)/tb_irqpick.cpp)
$(foreach b,$(BUILDS),$(BUILD)/tb/$(b)/Vasl_top): $(TB_DIR)/tb_irqpick.cpp

# name, build, time-out in seconds, seed
$(eval $(call TB_TEST,pick_reset,full,120,199))
$(eval $(call TB_TEST,irq_clear_late,full,120,211))

# pick_reset from two more power-up states
define PICK_RESET_SEED
TOP_TESTS += test-top_pick_reset_s$(1)_full
.PHONY: test-top_pick_reset_s$(1)_full
test-top_pick_reset_s$(1)_full: $(BUILD)/tb/full/Vasl_top
	@dv/scripts/run_test.sh $(BUILD)/results top_pick_reset_s$(1)_full 120 $(BUILD)/tb/full/Vasl_top \
	  +test=pick_reset +verilator+rand+reset+2 +verilator+seed+$(1)
endef
$(foreach s,223 227,$(eval $(call PICK_RESET_SEED,$(s))))
