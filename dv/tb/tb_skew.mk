# ============================================================================
# tb_skew.mk : adaptive gap top-level tests
# ============================================================================

TB_SOURCES += $(abspath $(TB_DIR)/tb_skew.cpp)
$(foreach b,$(BUILDS),$(BUILD)/tb/$(b)/Vasl_top): $(TB_DIR)/tb_skew.cpp

# name, build, time-out in seconds, seed
$(eval $(call TB_TEST,skew_collide,full,240,601))
$(eval $(call TB_TEST,skew_windows,full,240,607))
$(eval $(call TB_TEST,skew_every,full,120,613))
$(eval $(call TB_TEST,skew_shift,full,240,617))
$(eval $(call TB_TEST,skew_saturate,full,240,619))
$(eval $(call TB_TEST,skew_age0,full,240,631))
$(eval $(call TB_TEST,skew_result_race,full,240,641))
$(eval $(call TB_TEST,skew_reports,full,120,643))
$(eval $(call TB_TEST,skew_writes,full,240,647))
$(eval $(call TB_TEST,skew_fresh,full,240,653))
$(eval $(call TB_TEST,skew_unpicked,full,240,659))
$(eval $(call TB_TEST,skew_reset,full,240,661))
