# ============================================================================
# formal.mk : flowlet store order proof
# ============================================================================

SBY ?= sby

FORMAL_TARGETS += formal-flt
.PHONY: formal-flt

# A bounded run passes only when sby reports PASS for the whole depth.
formal-flt:
	@mkdir -p $(BUILD)/results $(BUILD)/formal_flt
	@rm -rf $(BUILD)/formal_flt/flt
	@$(SBY) -f -d $(BUILD)/formal_flt/flt dv/formal/flt/flt.sby >$(BUILD)/results/flt.log 2>&1; \
	  if [ -f $(BUILD)/formal_flt/flt/PASS ]; then echo PASS; else echo "FAIL sby did not pass"; fi \
	  >$(BUILD)/results/flt.result
	@printf '%-40s %s\n' flt "$$(cat $(BUILD)/results/flt.result)"
