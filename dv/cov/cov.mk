# ============================================================================
# cov.mk : line and branch coverage of the RTL over the tests
# ============================================================================
# The top-level and unit tests are rebuilt in $(COV_DIR) with Verilator line
# coverage (--coverage-line, which also counts the arms of if, case and ?:)
# and the hook of dv/cov/asl_cov_hook.sv, which writes each test's data file.
# The test commands, names, seeds and time-outs are taken from `make -n` of
# the ordinary test targets, so the two never drift apart.

ifndef COV_MK
COV_MK        := $(lastword $(MAKEFILE_LIST))
COV_DIR       := $(BUILD)/cov
COV_THRESHOLD ?= 90
COV_SCALE     ?= 3
COV_TB_MAIN   ?= $(TB_DIR)/tb_main.cpp
COV_VFLAGS     = $(VFLAGS) --coverage-line --output-split 4000 $(abspath dv/cov/asl_cov_hook.sv)
COV_TB_SRCS    = $(sort $(abspath $(COV_TB_MAIN)) $(filter-out %/tb_main.cpp,$(TB_SOURCES)) \
                   $(abspath $(wildcard $(TB_DIR)/tb_cover.cpp)))
COV_MAKE       = $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -f $(COV_MK) \
                   BUILD=$(COV_DIR)/b VFLAGS='$(COV_VFLAGS)' TB_SOURCES='$(COV_TB_SRCS)'

# ---------------------------------------------------------------- tests
# csr_header checks a C header against a DV module and covers no RTL;
# flt_unit and flt_sweep never finalize their model, so no data file
# would be written; the latency tests build asl_top three more times for
# stimulus that the top-level tests already give.
COV_UNIT_SKIP := test-csr_header test-flt_unit test-flt_sweep test-latency_%
COV_TOP_TESTS  = $(filter test-top_%,$(TOP_TESTS))
COV_UNIT_TESTS = $(filter-out $(COV_UNIT_SKIP),$(UNIT_TESTS))


# coverage-directed top-level tests of dv/tb/tb_cover.cpp: name, builds,
# time-out in seconds, seed
ifdef TB_TEST
$(foreach b,$(BUILDS),$(eval $(call TB_TEST,cov_regs,$(b),200,113)))
$(foreach b,$(BUILDS),$(eval $(call TB_TEST,cov_points,$(b),200,127)))
$(foreach b,full hash_only,$(eval $(call TB_TEST,cov_reg_edges,$(b),120,131)))
endif

# ---------------------------------------------------------------- targets
.PHONY: coverage coverage-build coverage-report

coverage: coverage-build
	python3 dv/cov/cov.py run --out $(COV_DIR) --jobs $(JOBS) --timeout-scale $(COV_SCALE) \
	  --threshold $(COV_THRESHOLD) --tests top=$(COV_DIR)/top_tests.txt \
	  --tests unit=$(COV_DIR)/unit_tests.txt

coverage-build:
	@mkdir -p $(COV_DIR)
	$(COV_MAKE) -n $(COV_TOP_TESTS) >$(COV_DIR)/top_tests.txt
	$(COV_MAKE) -n $(COV_UNIT_TESTS) >$(COV_DIR)/unit_tests.txt
	python3 dv/cov/cov.py binaries --out $(COV_DIR) --tests top=$(COV_DIR)/top_tests.txt \
	  --tests unit=$(COV_DIR)/unit_tests.txt >$(COV_DIR)/binaries.txt
	$(COV_MAKE) -j $(COV_BUILD_JOBS) $$(cat $(COV_DIR)/binaries.txt)

# report again from the data files of the last run
coverage-report:
	python3 dv/cov/cov.py report --out $(COV_DIR) --threshold $(COV_THRESHOLD) \
	  --tests top=$(COV_DIR)/top_tests.txt --tests unit=$(COV_DIR)/unit_tests.txt

COV_BUILD_JOBS ?= 4

endif
