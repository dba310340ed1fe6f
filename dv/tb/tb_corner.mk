# ============================================================================
# tb_corner.mk : corner-case and review-case top-level tests
# ============================================================================

# name, build, time-out in seconds, seed
FLOWLET_BUILDS := full hash_flowlet

$(foreach b,$(FLOWLET_BUILDS),$(eval $(call TB_TEST,review_cases,$(b),120,23)))
$(foreach b,$(FLOWLET_BUILDS),$(eval $(call TB_TEST,idle_wrap,$(b),300,31)))
$(foreach b,$(FLOWLET_BUILDS),$(eval $(call TB_TEST,gap_phase,$(b),120,43)))
$(foreach b,$(FLOWLET_BUILDS),$(eval $(call TB_TEST,class_edge,$(b),300,337)))
$(foreach b,$(FLOWLET_BUILDS),$(eval $(call TB_TEST,seed_flush,$(b),120,47)))
$(foreach b,$(BUILDS),$(eval $(call TB_TEST,shadow_flush,$(b),120,53)))
$(foreach b,$(BUILDS),$(eval $(call TB_TEST,member_loss,$(b),120,67)))
$(foreach b,$(FLOWLET_BUILDS),$(eval $(call TB_TEST,collision_inherited,$(b),120,83)))
$(foreach b,$(FLOWLET_BUILDS),$(eval $(call TB_TEST,bank_conflict,$(b),120,89)))
$(eval $(call TB_TEST,cong_cases,full,120,97))
$(eval $(call TB_TEST,t3,full,200,101))
$(eval $(call TB_TEST,remote_read_cycle,full,120,173))

# T3 at 10% load, same seed
TOP_TESTS += test-top_t3_load10_full
.PHONY: test-top_t3_load10_full
test-top_t3_load10_full: $(BUILD)/tb/full/Vasl_top
	@dv/scripts/run_test.sh $(BUILD)/results top_t3_load10_full 200 $(BUILD)/tb/full/Vasl_top \
	  +test=t3 +load=10 +verilator+rand+reset+2 +verilator+seed+101
