# ============================================================================
# tb_keep.mk : flow paths kept through dropped writes and sweeps
# ============================================================================

# name, build, time-out in seconds, seed
$(eval $(call TB_TEST,keep_drop,full,200,307))
$(eval $(call TB_TEST,keep_drop_line,full,300,311))
$(foreach b,full hash_flowlet,$(eval $(call TB_TEST,sweep_wrap_pass,$(b),900,313)))
