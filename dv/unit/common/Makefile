# =============================================================================
# Makefile  Unit tests for the RAM wrapper and FIFO
# =============================================================================

ROOT      := $(abspath ../../..)
BUILD     := $(ROOT)/build/common
SEEDS     ?= 1 2 3
VERILATOR ?= verilator

SRAM_MODELS := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog

RTL := $(ROOT)/rtl/common/cq_sim_pkg.sv \
       $(ROOT)/rtl/common/cq_sram_pkg.sv \
       $(ROOT)/rtl/common/cq_sram_2p.sv \
       $(ROOT)/rtl/common/cq_fifo.sv \
       $(ROOT)/rtl/check/cq_fifo_check.sv \
       $(ROOT)/rtl/check/cq_common_bind.sv

BENCH := sram_2p_bench.sv \
         fifo_bench.sv \
         common_tb.sv

FLAGS := --binary --timing --assert \
         --x-initial unique --x-assign unique \
         --top-module common_tb -j 0

# The macro build runs the SYNTHESIS view of the wrappers on the PDK models.
# Three model quirks need flags: the two-port models give a parameter a 40-bit
# default (WIDTHTRUNC), the 64x22 model defines FUNCTIONAL itself
# (DEFOVERRIDE), and only some models carry a timescale.
MACRO_FLAGS := +define+SYNTHESIS +define+FUNCTIONAL \
               --timescale 1ns/1ps -Wno-WIDTHTRUNC -Wno-DEFOVERRIDE \
               -y $(SRAM_MODELS) \
               $(SRAM_MODELS)/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v \
               $(SRAM_MODELS)/RM_IHPSG13_2P_core_behavioral_ideal.v

.PHONY: test clean

# Every seed runs on both builds, and the last line gives the totals
test: $(BUILD)/model/Vcommon_tb $(BUILD)/macro/Vcommon_tb
	@passed=0; failed=0; \
	for build in model macro; do \
	  for seed in $(SEEDS); do \
	    log=$(BUILD)/$$build/seed$$seed.log; \
	    if $(BUILD)/$$build/Vcommon_tb +verilator+seed+$$seed +verilator+rand+reset+2 > $$log 2>&1 \
	      && grep -q '^PASS' $$log; then \
	      passed=$$((passed + 1)); \
	    else \
	      failed=$$((failed + 1)); \
	      echo "FAIL $$build seed $$seed"; \
	      tail -n 20 $$log; \
	    fi; \
	  done; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

$(BUILD)/model/Vcommon_tb: $(RTL) $(BENCH)
	mkdir -p $(BUILD)/model
	$(VERILATOR) $(FLAGS) --Mdir $(BUILD)/model $(RTL) $(BENCH)

$(BUILD)/macro/Vcommon_tb: $(RTL) $(BENCH)
	@test -d "$(SRAM_MODELS)" || { echo "SRAM models not found, set PDK_ROOT"; exit 1; }
	mkdir -p $(BUILD)/macro
	$(VERILATOR) $(FLAGS) $(MACRO_FLAGS) --Mdir $(BUILD)/macro $(RTL) $(BENCH)

clean:
	rm -rf $(BUILD)
