# ============================================================================
# tb_incast.mk : incast and line-rate top-level tests
# ============================================================================

# name, build, time-out in seconds, seed
$(eval $(call TB_TEST,incast,full,240,211))
$(eval $(call TB_TEST,incast_pair,full,240,223))
$(eval $(call TB_TEST,incast_age1,full,480,229))
$(eval $(call TB_TEST,incast_scrub_edge,full,300,257))
$(eval $(call TB_TEST,commit_line_rate,full,240,227))
