# ============================================================================
# tb_pick.mk : to-leaf table and pick port top-level tests
# ============================================================================

# name, build, time-out in seconds, seed
$(eval $(call TB_TEST,pick_dr5,full,120,137))
$(eval $(call TB_TEST,pick_queued,full,120,139))
$(eval $(call TB_TEST,pick_queue_fill,full,120,149))
$(eval $(call TB_TEST,pick_four,full,120,151))
$(eval $(call TB_TEST,pick_init,full,120,157))
$(eval $(call TB_TEST,pick_refresh,full,120,193))
