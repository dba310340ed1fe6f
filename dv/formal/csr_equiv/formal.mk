# ============================================================================
# formal.mk : register unit equivalence with its reference revision
# ============================================================================

SBY ?= sby
CSR_EQUIV_JOBS ?= $(JOBS)
CSR_EQUIV_TIMEOUT ?= 1800
CSR_EQUIV_DIR = $(BUILD)/formal_csr_equiv
CSR_EQUIV_SBY := dv/formal/csr_equiv/csr_equiv.sby

# The reference is asl_csr and its submodules at this commit, read from git
# and renamed with a _ref suffix, so no second copy is kept in the tree.
CSR_EQUIV_REF := 2c93f6d91323e90b998312512d36520634f697cf

# One deliberate change per negative control, as sed expressions
CSR_EQUIV_NEG_thr := s/if (csr_wsel_q\[CSR_WS_THR0+entry\])/if (csr_wsel_q[CSR_WS_THR0+CSR_THR_NUM-1-entry])/
CSR_EQUIV_NEG_win := s/assign csr_win_strb     = csr_strb_q;/assign csr_win_strb     = pstrb;/

# All four tasks finished in 38 s with two jobs, so the run is part of make
# formal.
FORMAL_TARGETS += formal-csr_equiv
.PHONY: formal-csr_equiv

# Passes only when cong and nocong report PASS and both negative controls
# report FAIL from an assertion. A missing reference, a change that does not
# apply, an undecided task or a time-out fails the target.
formal-csr_equiv:
	@mkdir -p $(BUILD)/results $(CSR_EQUIV_DIR)/src
	@rm -rf $(CSR_EQUIV_DIR)/csr_equiv_*
	@set -e; src=$(CSR_EQUIV_DIR)/src; \
	  for f in asl_csr asl_csr_stat asl_csr_cnt; do \
	    git show $(CSR_EQUIV_REF):rtl/units/$$f.v \
	      | sed -E 's/\<asl_csr(_stat|_cnt)?\>/&_ref/g' >$$src/$${f}_ref.v; \
	  done; \
	  sed '$(CSR_EQUIV_NEG_thr)' rtl/units/asl_csr.v >$$src/asl_csr_neg_thr.v; \
	  sed '$(CSR_EQUIV_NEG_win)' rtl/units/asl_csr.v >$$src/asl_csr_neg_win.v; \
	  for n in thr win; do \
	    [ $$(diff rtl/units/asl_csr.v $$src/asl_csr_neg_$$n.v | grep -c '^>') -eq 1 ] || \
	      { echo "formal-csr_equiv: change $$n does not apply to one line"; exit 1; }; \
	  done
	@CSR_EQUIV_SRC=$(abspath $(CSR_EQUIV_DIR)/src) timeout $(CSR_EQUIV_TIMEOUT) \
	  $(SBY) -f -j $(CSR_EQUIV_JOBS) --prefix $(CSR_EQUIV_DIR)/csr_equiv $(CSR_EQUIV_SBY) \
	  >$(BUILD)/results/formal_csr_equiv.log 2>&1; \
	  d=$(CSR_EQUIV_DIR)/csr_equiv; bad=""; \
	  for t in cong nocong; do [ -f $${d}_$$t/PASS ] || bad="$$bad $$t"; done; \
	  for t in neg_thr neg_win; do \
	    { [ -f $${d}_$$t/FAIL ] && grep -q "Assert failed" $${d}_$$t/logfile.txt; } || bad="$$bad $$t"; \
	  done; \
	  if [ -z "$$bad" ]; then echo PASS; else echo "FAIL not as expected:$$bad"; fi \
	  >$(BUILD)/results/formal_csr_equiv.result; \
	  printf '%-40s %s\n' formal_csr_equiv "$$(cat $(BUILD)/results/formal_csr_equiv.result)"; \
	  [ -z "$$bad" ]
