# ============================================================================
# formal.mk : write buffer equivalence with its earlier revisions
# ============================================================================

SBY ?= sby
WBUF_EQUIV_JOBS ?= $(JOBS)
WBUF_EQUIV_TIMEOUT ?= 1200
WBUF_EQUIV_DIR = $(BUILD)/formal_wbuf_equiv
WBUF_EQUIV_SBY := dv/formal/wbuf_equiv/wbuf_equiv.sby
WBUF_EQUIV_TASKS := prove prove_any prove_prev rule neg neg_rule

# The references are asl_flt_wbuf at these commits, read from git and
# renamed with a suffix, so no second copy is kept in the tree. REF has no
# replacement and PREV is the revision before the slot pins.
WBUF_EQUIV_REF := a593679
WBUF_EQUIV_PREV := 89079c5

# Deliberate changes for the negative controls, as sed expressions. In the
# first the low idle pick keeps the pushed entry when there is a push and
# skips it when there is none. In the second the lookup of the cycle moves
# a replacement to the next expired slot only when it is not valid.
WBUF_EQUIV_NEG := s/wb_pick_idle_lo = push_v ?/wb_pick_idle_lo = ~push_v ?/
WBUF_EQUIV_NEG_RULE := s/wire wb_look_low = look_v \&/wire wb_look_low = ~look_v \&/

# All six tasks finished in 7 min with two jobs, most of it in the 44-step
# neg_rule check, so the run is part of make formal.
FORMAL_TARGETS += formal-wbuf_equiv
.PHONY: formal-wbuf_equiv

# Passes only when the four proofs report PASS and both negative controls
# report FAIL from an assertion. A missing reference, a change that does
# not apply to exactly one line, a task list that differs, an undecided task
# or a time-out fails the target.
formal-wbuf_equiv:
	@mkdir -p $(BUILD)/results $(WBUF_EQUIV_DIR)/src
	@rm -rf $(WBUF_EQUIV_DIR)/wbuf_equiv_*
	@set -e; src=$(WBUF_EQUIV_DIR)/src; \
	  git show $(WBUF_EQUIV_REF):rtl/units/asl_flt_wbuf.v \
	    | sed -E 's/\<asl_flt_wbuf\>/&_ref/g' >$$src/asl_flt_wbuf_ref.v; \
	  grep -q '^module asl_flt_wbuf_ref ' $$src/asl_flt_wbuf_ref.v || \
	    { echo "formal-wbuf_equiv: no reference module"; exit 1; }; \
	  git show $(WBUF_EQUIV_PREV):rtl/units/asl_flt_wbuf.v \
	    | sed -E 's/\<asl_flt_wbuf\>/&_prev/g' >$$src/asl_flt_wbuf_prev.v; \
	  grep -q '^module asl_flt_wbuf_prev ' $$src/asl_flt_wbuf_prev.v || \
	    { echo "formal-wbuf_equiv: no earlier revision module"; exit 1; }; \
	  sed '$(WBUF_EQUIV_NEG)' rtl/units/asl_flt_wbuf.v >$$src/asl_flt_wbuf_neg.v; \
	  [ $$(diff rtl/units/asl_flt_wbuf.v $$src/asl_flt_wbuf_neg.v | grep -c '^>') -eq 1 ] || \
	    { echo "formal-wbuf_equiv: change does not apply to one line"; exit 1; }; \
	  sed '$(WBUF_EQUIV_NEG_RULE)' rtl/units/asl_flt_wbuf.v >$$src/asl_flt_wbuf_neg_rule.v; \
	  [ $$(diff rtl/units/asl_flt_wbuf.v $$src/asl_flt_wbuf_neg_rule.v | grep -c '^>') -eq 1 ] || \
	    { echo "formal-wbuf_equiv: rule change does not apply to one line"; exit 1; }; \
	  [ "$$($(SBY) --dumptasks $(WBUF_EQUIV_SBY) | xargs)" = "$(WBUF_EQUIV_TASKS)" ] || \
	    { echo "formal-wbuf_equiv: task list of $(WBUF_EQUIV_SBY) differs"; exit 1; }
	@WBUF_EQUIV_SRC=$(abspath $(WBUF_EQUIV_DIR)/src) timeout $(WBUF_EQUIV_TIMEOUT) \
	  $(SBY) -f -j $(WBUF_EQUIV_JOBS) --prefix $(WBUF_EQUIV_DIR)/wbuf_equiv $(WBUF_EQUIV_SBY) \
	  >$(BUILD)/results/formal_wbuf_equiv.log 2>&1; \
	  d=$(WBUF_EQUIV_DIR)/wbuf_equiv; bad=""; \
	  for t in prove prove_any prove_prev rule; do [ -f $${d}_$$t/PASS ] || bad="$$bad $$t"; done; \
	  for t in neg neg_rule; do \
	    { [ -f $${d}_$$t/FAIL ] && grep -q "Assert failed" $${d}_$$t/logfile.txt; } || bad="$$bad $$t"; \
	  done; \
	  if [ -z "$$bad" ]; then echo PASS; else echo "FAIL not as expected:$$bad"; fi \
	  >$(BUILD)/results/formal_wbuf_equiv.result; \
	  printf '%-40s %s\n' formal_wbuf_equiv "$$(cat $(BUILD)/results/formal_wbuf_equiv.result)"; \
	  [ -z "$$bad" ]
