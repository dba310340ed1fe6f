# ============================================================================
# formal.mk : live select and modulo proofs at 4 paths
# ============================================================================

FORMAL_TARGETS += formal-chg_select

.PHONY: formal-chg_select
formal-chg_select:
	@mkdir -p $(BUILD)/formal_chg
	sby -f -d $(BUILD)/formal_chg/select dv/formal/chg/asl_chg_select.sby > $(BUILD)/formal_chg/select.log 2>&1; \
	  rc=$$?; tail -4 $(BUILD)/formal_chg/select.log; \
	  [ $$rc -eq 0 ] && grep -q "successful proof by k-induction" $(BUILD)/formal_chg/select.log
