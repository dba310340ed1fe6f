# ============================================================================
# unit.mk : asl_csr unit tests and the register header check
# ============================================================================

CSR_DIR   := $(BUILD)/csr
CSR_SRCS  := rtl/lib/asl_cg.v $(shell cat rtl/units/asl_csr.f) dv/sva/asl_csr_sva.sv
CSR_DEPS  := $(CSR_SRCS) dv/unit/csr/tb_csr.cpp sw/include/asl_regs.h \
             rtl/include/asl_defs.vh rtl/include/asl_regs.vh
CSR_BUILD  = mkdir -p $(dir $@) && $(VERILATOR) $(VFLAGS) --Mdir $(dir $@) --top-module asl_csr \
             -CFLAGS "-I$(CURDIR)/sw/include" $(CSR_SRCS) dv/unit/csr/tb_csr.cpp -o Vasl_csr

UNIT_TESTS += test-csr test-csr_sat test-csr_hash_only test-csr_header

# full build, 32-bit counters
$(CSR_DIR)/full/Vasl_csr: $(CSR_DEPS)
	$(CSR_BUILD) -GASL_CONG=1 -GASL_FLOWLET=1

# counters cut to 6 bits to reach saturation
$(CSR_DIR)/sat/Vasl_csr: $(CSR_DEPS)
	$(CSR_BUILD) -GASL_CNT_W=6 -CFLAGS -DTB_CNT_W=6

# build without congestion or flowlets
$(CSR_DIR)/hash_only/Vasl_csr: $(CSR_DEPS)
	$(CSR_BUILD) -GASL_CONG=0 -GASL_FLOWLET=0 -CFLAGS "-DTB_CONG=0 -DTB_FLOWLET=0"

$(CSR_DIR)/regs/Vasl_regs_check: dv/unit/csr/asl_regs_check.sv dv/unit/csr/tb_regs.cpp \
                                  sw/include/asl_regs.h rtl/include/asl_regs.vh rtl/include/asl_defs.vh
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VFLAGS) --Mdir $(dir $@) --top-module asl_regs_check \
	  -CFLAGS "-I$(CURDIR)/sw/include" dv/unit/csr/asl_regs_check.sv dv/unit/csr/tb_regs.cpp \
	  -o Vasl_regs_check

test-csr: $(CSR_DIR)/full/Vasl_csr
	@dv/scripts/run_test.sh $(BUILD)/results csr 60 $< +verilator+rand+reset+2 +verilator+seed+21

test-csr_sat: $(CSR_DIR)/sat/Vasl_csr
	@dv/scripts/run_test.sh $(BUILD)/results csr_sat 60 $< +verilator+rand+reset+2 +verilator+seed+22

test-csr_hash_only: $(CSR_DIR)/hash_only/Vasl_csr
	@dv/scripts/run_test.sh $(BUILD)/results csr_hash_only 60 $< +verilator+rand+reset+2 +verilator+seed+23

test-csr_header: $(CSR_DIR)/regs/Vasl_regs_check
	@dv/scripts/run_test.sh $(BUILD)/results csr_header 30 $< rtl/include/asl_regs.vh \
	  +verilator+rand+reset+2 +verilator+seed+24
