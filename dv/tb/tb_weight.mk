# ============================================================================
# tb_weight.mk : weighted group tests
# ============================================================================

# name, build, time-out in seconds, seed
$(eval $(call TB_TEST,weight_ties,full,240,401))
$(foreach b,full hash_only,$(eval $(call TB_TEST,weight_remap,$(b),240,409)))
$(foreach b,$(BUILDS),$(eval $(call TB_TEST,weight_max,$(b),240,419)))
$(foreach b,$(BUILDS),$(eval $(call TB_TEST,weight_writes,$(b),240,421)))
$(eval $(call TB_TEST,weight_commit,full,240,431))
$(foreach b,$(BUILDS),$(eval $(call TB_TEST,weight_ones,$(b),240,433)))
