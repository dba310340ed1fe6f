# ============================================================================
# formal.mk : lane class proof with two gaps, all tasks
# ============================================================================

SBY ?= sby
LANE_GAP_TIMEOUT ?= 3600
LANE_GAP_DIR = $(BUILD)/formal_lane_gap
LANE_GAP_SBY := dv/formal/lane_gap/lane_gap.sby
LANE_GAP_TASKS := prove prove_nocong cover neg_swap neg_fixed neg_fixed_class neg_mark \
                  neg_fwd_valid neg_hit_valid

# Deliberate faults for the negative controls, as sed expressions applied
# below the lane's port declarations only, so the ports keep their names and
# only the logic changes. The swap hands the adaptive value to every use of
# GAP and GAP to every use of the adaptive value. The fixed copy never takes
# the adaptive gap, so G is GAP as in release 1.1. The mark copy feeds the
# mark in place of the run flag to the run tests. The forward copy takes the
# forwarded write of a collision as valid in the age tests, and the hit copy
# writes a hit only when E.ts differs from T, whatever E.valid.
LANE_GAP_BODY  := /^ *output wire \[ASL_LEN_W-1:0\] lane_bytes;/,$$
LANE_GAP_SWAP  := s/\<csr_gap\>/@GAP@/g; s/\<gap_value_s3\>/csr_gap/g; s/@GAP@/gap_value_s3/g
LANE_GAP_FIXED := s/\<gap_use_s3\>/1'"'"'b0/g
LANE_GAP_MARK  := s/\(flt_run_s8\)/(flt_mark_s8)/
LANE_GAP_FWD   := s/lane_e15_valid, lane_ts_s14,/1'"'"'b1, lane_ts_s14,/
LANE_GAP_HIT   := s/ \| ~lane_e1[45]_valid;/;/

# All nine tasks took 11 min 46 s of wall-clock time with two jobs on a
# shared machine, so the run is part of make formal.
FORMAL_TARGETS += formal-lane_gap
.PHONY: formal-lane_gap

# Passes only when both proofs and the cover task report PASS and every
# negative control reports FAIL from an assertion. A fault that changes no
# line, a task list that differs, an undecided task or a time-out fails the
# target.
formal-lane_gap:
	@mkdir -p $(BUILD)/results $(LANE_GAP_DIR)/src
	@rm -rf $(LANE_GAP_DIR)/lane_gap_*
	@set -e; src=$(LANE_GAP_DIR)/src; \
	  sed -E '$(LANE_GAP_BODY) { $(LANE_GAP_SWAP) }' rtl/units/asl_lane.v >$$src/asl_lane_swap.v; \
	  sed -E '$(LANE_GAP_BODY) { $(LANE_GAP_FIXED) }' rtl/units/asl_lane.v >$$src/asl_lane_fixed.v; \
	  sed -E '$(LANE_GAP_BODY) { $(LANE_GAP_MARK) }' rtl/units/asl_lane.v >$$src/asl_lane_mark.v; \
	  sed -E '$(LANE_GAP_BODY) { $(LANE_GAP_FWD) }' rtl/units/asl_lane.v >$$src/asl_lane_fwd_valid.v; \
	  sed -E '$(LANE_GAP_BODY) { $(LANE_GAP_HIT) }' rtl/units/asl_lane.v >$$src/asl_lane_hit_valid.v; \
	  for f in swap fixed mark fwd_valid hit_valid; do \
	    [ $$(diff rtl/units/asl_lane.v $$src/asl_lane_$$f.v | grep -c '^>') -gt 0 ] || \
	      { echo "formal-lane_gap: fault $$f changes no line"; exit 1; }; \
	  done; \
	  [ "$$($(SBY) --dumptasks $(LANE_GAP_SBY) | xargs)" = "$(LANE_GAP_TASKS)" ] || \
	    { echo "formal-lane_gap: task list of $(LANE_GAP_SBY) differs"; exit 1; }
	@LANE_GAP_SRC=$(abspath $(LANE_GAP_DIR)/src) timeout $(LANE_GAP_TIMEOUT) \
	  $(SBY) -f -j $(JOBS) --prefix $(LANE_GAP_DIR)/lane_gap $(LANE_GAP_SBY) \
	  >$(BUILD)/results/formal_lane_gap.log 2>&1; \
	  d=$(LANE_GAP_DIR)/lane_gap; bad=""; \
	  for t in prove prove_nocong cover; do [ -f $${d}_$$t/PASS ] || bad="$$bad $$t"; done; \
	  for t in neg_swap neg_fixed neg_fixed_class neg_mark neg_fwd_valid neg_hit_valid; do \
	    { [ -f $${d}_$$t/FAIL ] && grep -q "Assert failed" $${d}_$$t/logfile.txt; } || bad="$$bad $$t"; \
	  done; \
	  if [ -z "$$bad" ]; then echo PASS; else echo "FAIL not as expected:$$bad"; fi \
	  >$(BUILD)/results/formal_lane_gap.result; \
	  printf '%-40s %s\n' formal_lane_gap "$$(cat $(BUILD)/results/formal_lane_gap.result)"; \
	  [ -z "$$bad" ]
