# =============================================================================
# Makefile  Unit testbench of cq_uf
# =============================================================================

ROOT      := $(abspath ../../..)
BUILD     := $(ROOT)/build/unit_uf
VERILATOR ?= verilator
HERE      := $(ROOT)/dv/unit/uf

include $(ROOT)/dv/ccache.mk
include $(ROOT)/dv/compile.mk

# Sub-modules are found by name in the unit and common folders, so the bench
# does not depend on how the unit is split into files.
SOURCES := $(ROOT)/rtl/cq_pkg.sv \
           $(ROOT)/rtl/common/cq_sim_pkg.sv \
           $(ROOT)/rtl/common/cq_sram_pkg.sv \
           $(wildcard $(ROOT)/rtl/units/*_pkg.sv) \
           $(ROOT)/rtl/if/cq_uf_if.sv \
           $(ROOT)/rtl/units/cq_uf.sv \
           $(wildcard $(ROOT)/rtl/check/cq_uf_*.sv) \
           $(ROOT)/rtl/check/cq_fifo_check.sv \
           $(ROOT)/rtl/check/cq_common_bind.sv \
           $(HERE)/uf_wrap.sv

# Verilated code is compiled with the settings of compile.mk, the bench at
# OPT_FAST

FLAGS := --cc --exe --build -j 2 --assert \
         --x-initial unique --x-assign unique \
         -Wall -Wno-fatal rtl/lint_waivers.vlt $(EXTRA_VERILATOR_FLAGS) \
         +define+CQ_MAX_DISTANCE=17 \
         -y rtl/units -y rtl/common \
         --top-module uf_wrap -O3 --output-split-cfuncs 200 --output-groups 0 \
         -CFLAGS "-std=c++17 $(ALIAS_LIMITS)" $(OPT_FLAGS:%=-MAKEFLAGS %) \
         --Mdir $(BUILD)

.PHONY: test build clean

test:
	@mkdir -p $(dir $(BUILD))
	@$(MAKE) --no-print-directory build > $(BUILD).log 2>&1 || \
	  { tail -30 $(BUILD).log; echo "FAIL uf_build"; echo "0 passed, 1 failed"; exit 1; }
	@$(BUILD)/Vuf_wrap +verilator+rand+reset+2 +verilator+seed+11 +known=$(ROOT)/dv/tests/known_failures.txt $(RUN_ARGS)

build: $(BUILD)/Vuf_wrap

# Every unit and common file is a prerequisite, so a change to a sub-module
# found by search path also rebuilds the bench. EXTRA_DEPENDS names the
# sources that a wrapper given as VERILATOR adds.
DEPENDS := $(wildcard $(ROOT)/rtl/units/cq_uf*.sv $(ROOT)/rtl/common/*.sv)

# RTL paths are given relative to ROOT, as in the engine bench
$(BUILD)/Vuf_wrap: $(SOURCES) $(DEPENDS) $(HERE)/uf_tb.cpp $(EXTRA_DEPENDS)
	@mkdir -p $(BUILD)
	cd $(ROOT) && $(VERILATOR) $(FLAGS) $(SOURCES:$(ROOT)/%=%) $(HERE)/uf_tb.cpp -o Vuf_wrap

clean:
	rm -rf $(BUILD) $(BUILD).log
