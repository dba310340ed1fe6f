# ============================================================================
# tb_repair.mk : paths kept through reserve levels, runs and held slots
# ============================================================================

# name, build, time-out in seconds, seed
$(foreach b,full hash_flowlet,$(eval $(call TB_TEST,remap_level,$(b),120,673)))
$(eval $(call TB_TEST,run_long,full,240,677))
$(foreach b,full hash_flowlet,$(eval $(call TB_TEST,run_alias,$(b),180,683)))
$(eval $(call TB_TEST,wbuf_pin,full,120,691))
