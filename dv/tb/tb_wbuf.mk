# ============================================================================
# tb_wbuf.mk : flowlet write buffer fill and drop tests
# ============================================================================

# name, build, time-out in seconds, seed
$(foreach b,full hash_flowlet,$(eval $(call TB_TEST,wbuf_drop,$(b),300,229)))
$(eval $(call TB_TEST,wbuf_drop_cong,full,300,233))
