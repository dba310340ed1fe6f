# ============================================================================
# tb_mark.mk : drop mark ages, class rule and dropped remap installs
# ============================================================================

# name, build, time-out in seconds, seed
$(foreach b,full hash_flowlet,$(eval $(call TB_TEST,mark_idle,$(b),300,347)))
$(foreach b,full hash_flowlet,$(eval $(call TB_TEST,mark_wrap,$(b),600,349)))
$(foreach b,full hash_flowlet,$(eval $(call TB_TEST,gap_rule,$(b),200,353)))
$(foreach b,full hash_flowlet,$(eval $(call TB_TEST,remap_drop,$(b),200,359)))
$(foreach b,full hash_flowlet,$(eval $(call TB_TEST,mark_refresh,$(b),300,439)))
$(foreach b,full hash_flowlet,$(eval $(call TB_TEST,mark_stale,$(b),200,443)))
