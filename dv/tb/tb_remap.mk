# ============================================================================
# tb_remap.mk : remap paths through member changes on an unsettled lane
# ============================================================================

# name, build, time-out in seconds, seed
$(foreach b,full hash_flowlet,$(eval $(call TB_TEST,remap_return,$(b),300,367)))
$(foreach b,full hash_flowlet,$(eval $(call TB_TEST,remap_back,$(b),200,383)))
$(foreach b,full hash_flowlet,$(eval $(call TB_TEST,remap_settle,$(b),300,373)))
$(foreach b,full hash_flowlet,$(eval $(call TB_TEST,remap_flap,$(b),900,379)))
$(foreach b,full hash_flowlet,$(eval $(call TB_TEST,remap_weight,$(b),200,389)))
$(foreach b,full hash_flowlet,$(eval $(call TB_TEST,remap_reserve,$(b),200,397)))
