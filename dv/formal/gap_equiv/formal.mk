# ============================================================================
# formal.mk : adaptive gap unit equivalence with its reference revision
# ============================================================================

SBY ?= sby
GAP_EQUIV_JOBS ?= $(JOBS)
GAP_EQUIV_TIMEOUT ?= 1800
GAP_EQUIV_DIR = $(BUILD)/formal_gap_equiv
GAP_EQUIV_SBY := dv/formal/gap_equiv/gap_equiv.sby

# The reference is asl_gap and its submodules at this commit, with the
# merge queue it then shared with asl_ctb, read from git and renamed with a
# _ref suffix, so no second copy is kept in the tree.
GAP_EQUIV_REF := 9cc54b3a446bad221c100ed5fe71e408808457ac
GAP_EQUIV_REF_FILES := asl_gap asl_gap_age asl_gap_read asl_gap_info asl_gap_clamp asl_ctb_queue

# Reduced sizes, as sed expressions on asl_defs.vh
GAP_EQUIV_SIZES := -e 's/^(localparam ASL_LEAVES +=) 1024;/\1 32;/' \
                   -e 's/^(localparam ASL_LEAF_W +=) 10;/\1 5;/' \
                   -e 's/^(localparam ASL_CTB_ROW_W +=) 7;/\1 2;/'

# One deliberate change per negative control, as sed expressions
GAP_EQUIV_NEG_mask  := s/ & \{COLS\{~gap_clear_q\}\};/;/
GAP_EQUIV_NEG_queue := s/gap_count_q & \{COUNT_W\{~gap_clear_q\}\};/gap_count_q;/
GAP_EQUIV_NEG_FILE_mask  := asl_gap_read
GAP_EQUIV_NEG_FILE_queue := asl_gap_queue

# All three tasks finished in 143 s with two jobs, so the run is part of
# make formal.
FORMAL_TARGETS += formal-gap_equiv
.PHONY: formal-gap_equiv

# Passes only when prove reports PASS and both negative controls report
# FAIL from an assertion. A missing reference, a size or change that does
# not apply to exactly one line, a task list that differs, an undecided
# task or a time-out fails the target.
formal-gap_equiv:
	@mkdir -p $(BUILD)/results $(GAP_EQUIV_DIR)/src
	@rm -rf $(GAP_EQUIV_DIR)/gap_equiv_*
	@set -e; src=$(GAP_EQUIV_DIR)/src; rm -f $$src/*; \
	  for f in $(GAP_EQUIV_REF_FILES); do \
	    git show $(GAP_EQUIV_REF):rtl/units/$$f.v \
	      | sed -E 's/\<(asl_gap(_age|_read|_info|_clamp)?|asl_ctb_queue)\>/&_ref/g' >>$$src/asl_ref.v; \
	    grep -q "^module $${f}_ref " $$src/asl_ref.v || \
	      { echo "formal-gap_equiv: no reference module $$f"; exit 1; }; \
	  done; \
	  sed -E $(GAP_EQUIV_SIZES) rtl/include/asl_defs.vh >$$src/asl_defs.vh; \
	  [ $$(diff rtl/include/asl_defs.vh $$src/asl_defs.vh | grep -c '^>') -eq 3 ] || \
	    { echo "formal-gap_equiv: sizes do not apply to three lines"; exit 1; }; \
	  for n in mask queue; do \
	    case $$n in mask) e='$(GAP_EQUIV_NEG_mask)'; f=$(GAP_EQUIV_NEG_FILE_mask);; \
	                queue) e='$(GAP_EQUIV_NEG_queue)'; f=$(GAP_EQUIV_NEG_FILE_queue);; esac; \
	    sed -E "$$e" rtl/units/$$f.v >$$src/$${f}_neg.v; \
	    [ $$(diff rtl/units/$$f.v $$src/$${f}_neg.v | grep -c '^>') -eq 1 ] || \
	      { echo "formal-gap_equiv: change $$n does not apply to one line"; exit 1; }; \
	  done; \
	  [ "$$($(SBY) --dumptasks $(GAP_EQUIV_SBY) | xargs)" = "prove neg_mask neg_queue" ] || \
	    { echo "formal-gap_equiv: task list of $(GAP_EQUIV_SBY) differs"; exit 1; }
	@GAP_EQUIV_SRC=$(abspath $(GAP_EQUIV_DIR)/src) timeout $(GAP_EQUIV_TIMEOUT) \
	  $(SBY) -f -j $(GAP_EQUIV_JOBS) --prefix $(GAP_EQUIV_DIR)/gap_equiv $(GAP_EQUIV_SBY) \
	  >$(BUILD)/results/formal_gap_equiv.log 2>&1; \
	  d=$(GAP_EQUIV_DIR)/gap_equiv; bad=""; \
	  [ -f $${d}_prove/PASS ] || bad="$$bad prove"; \
	  for t in neg_mask neg_queue; do \
	    { [ -f $${d}_$$t/FAIL ] && grep -q "Assert failed" $${d}_$$t/logfile.txt; } || bad="$$bad $$t"; \
	  done; \
	  if [ -z "$$bad" ]; then echo PASS; else echo "FAIL not as expected:$$bad"; fi \
	  >$(BUILD)/results/formal_gap_equiv.result; \
	  printf '%-40s %s\n' formal_gap_equiv "$$(cat $(BUILD)/results/formal_gap_equiv.result)"; \
	  [ -z "$$bad" ]
