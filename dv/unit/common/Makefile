# =============================================================================
# Makefile  Unit tests for the RAM wrapper, macro models and FIFO
# =============================================================================

ROOT      := $(abspath ../../..)
BUILD     := $(ROOT)/build/common
SEEDS     ?= 1 2 3
VERILATOR ?= verilator

ICARUS    ?= iverilog
VVP       ?= vvp

include $(ROOT)/dv/ccache.mk

# Macro models and their own testbench, paths from the repository root
SRAM_MODELS := $(ROOT)/dv/sram/sram_models.f
SRAM_FILES  := $(ROOT)/dv/sram/cq_sram_2p_macro_model.sv $(wildcard $(ROOT)/dv/sram/RM_IHPSG13_*.sv)
MODEL_TB    := $(ROOT)/dv/sram/sram_model_tb.sv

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
         --top-module common_tb -j 2

# The macro build selects the macro branch of the wrappers and runs it on the
# macro models of dv/sram.
MACRO_FLAGS := +define+CQ_SRAM_MACROS -f dv/sram/sram_models.f

# The shapes build runs the wrapper over every shape that the d17 and d5
# builds elaborate, listed in sram_shapes.svh, with the macro branch selected
SHAPES_BENCH := $(abspath sram_2p_bench.sv sram_shapes_tb.sv)
SHAPES_FLAGS := --binary --timing --assert \
                --x-initial unique --x-assign unique \
                --top-module sram_shapes_tb -j 2 -Idv/unit/common

MODEL_FLAGS := --binary --timing -Wall -Wno-fatal \
               --x-initial unique --x-assign unique \
               --top-module sram_model_tb -j 2

.PHONY: test clean

# Every seed runs on the three builds, the shape list is compared with a
# fresh elaboration, the macro models are checked under both simulators, and
# the last line gives the totals
test: $(BUILD)/model/Vcommon_tb $(BUILD)/macro/Vcommon_tb $(BUILD)/shapes/Vsram_shapes_tb \
      $(BUILD)/sram_model/Vsram_model_tb $(BUILD)/sram_model/sram_model_tb.vvp \
      $(BUILD)/sram_model/sram_model_tb_timescale.vvp
	@passed=0; failed=0; \
	if python3 $(ROOT)/dv/sram/list_shapes.py --check --verilator $(VERILATOR) sram_shapes.svh \
	  > $(BUILD)/shapes/list.log 2>&1; then \
	  passed=$$((passed + 1)); \
	else \
	  failed=$$((failed + 1)); \
	  echo "FAIL shape list"; \
	  tail -n 40 $(BUILD)/shapes/list.log; \
	fi; \
	for run in "verilator:$(BUILD)/sram_model/Vsram_model_tb +verilator+seed+1" \
	           "icarus:$(VVP) -n $(BUILD)/sram_model/sram_model_tb.vvp" \
	           "icarus_timescale:$(VVP) -n $(BUILD)/sram_model/sram_model_tb_timescale.vvp"; do \
	  name=$${run%%:*}; \
	  log=$(BUILD)/sram_model/$$name.log; \
	  if $${run#*:} > $$log 2>&1 && grep -q '^PASS' $$log; then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); \
	    echo "FAIL sram_model_tb on $$name"; \
	    tail -n 20 $$log; \
	  fi; \
	done; \
	for build in model macro shapes; do \
	  binary=$(BUILD)/$$build/Vcommon_tb; \
	  if [ $$build = shapes ]; then binary=$(BUILD)/shapes/Vsram_shapes_tb; fi; \
	  for seed in $(SEEDS); do \
	    log=$(BUILD)/$$build/seed$$seed.log; \
	    if $$binary +verilator+seed+$$seed +verilator+rand+reset+2 > $$log 2>&1 \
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

$(BUILD)/macro/Vcommon_tb: $(RTL) $(BENCH) $(SRAM_MODELS) $(SRAM_FILES)
	mkdir -p $(BUILD)/macro
	cd $(ROOT) && $(VERILATOR) $(FLAGS) $(MACRO_FLAGS) --Mdir $(BUILD)/macro $(RTL) $(abspath $(BENCH))

$(BUILD)/shapes/Vsram_shapes_tb: $(RTL) $(SHAPES_BENCH) sram_shapes.svh $(SRAM_MODELS) $(SRAM_FILES)
	mkdir -p $(BUILD)/shapes
	cd $(ROOT) && $(VERILATOR) $(SHAPES_FLAGS) $(MACRO_FLAGS) --Mdir $(BUILD)/shapes \
	  rtl/common/cq_sim_pkg.sv rtl/common/cq_sram_pkg.sv rtl/common/cq_sram_2p.sv $(SHAPES_BENCH)

$(BUILD)/sram_model/Vsram_model_tb: $(SRAM_MODELS) $(SRAM_FILES) $(MODEL_TB)
	mkdir -p $(BUILD)/sram_model
	cd $(ROOT) && $(VERILATOR) $(MODEL_FLAGS) --Mdir $(BUILD)/sram_model -f dv/sram/sram_models.f $(MODEL_TB)

$(BUILD)/sram_model/sram_model_tb.vvp: $(SRAM_MODELS) $(SRAM_FILES) $(MODEL_TB)
	mkdir -p $(BUILD)/sram_model
	cd $(ROOT) && $(ICARUS) -g2012 -o $@ -c dv/sram/sram_models.f $(MODEL_TB)

$(BUILD)/sram_model/sram_model_tb_timescale.vvp: $(SRAM_MODELS) $(SRAM_FILES) $(MODEL_TB)
	mkdir -p $(BUILD)/sram_model
	cd $(ROOT) && $(ICARUS) -g2012 -DCQ_SRAM_MODEL_TIMESCALE -o $@ -c dv/sram/sram_models.f $(MODEL_TB)

clean:
	rm -rf $(BUILD)
