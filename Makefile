# =============================================================================
# Makefile  Lint, elaboration, test and synthesis targets
# =============================================================================

TOP        ?= cq_top
FILE_LISTS ?= rtl/cq_d17.f rtl/cq_d5.f
BUILD      := build
WAIVERS    := rtl/lint_waivers.vlt
CHECKS     := rtl/cq_check_files.f

# Yosys's abc hangs on a long TMPDIR
export TMPDIR := /tmp

.PHONY: lint elab test synth sta unit-size clean

lint:
	@for list in $(FILE_LISTS); do \
	  echo "lint $$list"; \
	  verilator --lint-only -Wall $(WAIVERS) -f $$list -f $(CHECKS) --top-module $(TOP) || exit 1; \
	  slang -q -f $$list -f $(CHECKS) --top $(TOP) || exit 1; \
	done

elab:
	@mkdir -p $(BUILD)/elab
	@for list in $(FILE_LISTS); do \
	  echo "elab $$list"; \
	  ELAB_FILE_LIST=$$list ELAB_TOP=$(TOP) \
	    yosys -q -l $(BUILD)/elab/$$(basename $$list .f).log -c syn/elab.tcl || exit 1; \
	done

test:
	$(MAKE) -C dv test

.PHONY: throughput latency accuracy reconfig
throughput latency accuracy reconfig:
	$(MAKE) -C dv $@

.PHONY: sustain
sustain:
	$(MAKE) -C dv/unit/engine sustain

.PHONY: formal mutants coverage
formal:
	$(MAKE) -C formal -j2

mutants:
	python3 dv/mutants/mutants.py run

synth:
	$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(BUILD)/syn synth

sta: synth
	$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(BUILD)/syn \
	  NUM_CORES=2 RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=1_3_sta run

# Generic cells and flops per unit, hierarchy kept, no technology mapping
CQ_DISTANCE ?= 17

unit-size:
	@mkdir -p $(BUILD)/unit_size
	SIZE_FILE_LIST=rtl/cq_d$(CQ_DISTANCE).f SIZE_TOP=$(TOP) SIZE_REPORT=$(BUILD)/unit_size/d$(CQ_DISTANCE).json \
	  yosys -q -l $(BUILD)/unit_size/d$(CQ_DISTANCE).log -c syn/unit_size.tcl
	python3 syn/unit_size.py $(BUILD)/unit_size/d$(CQ_DISTANCE).json $(TOP) | tee $(BUILD)/unit_size/d$(CQ_DISTANCE).txt

clean:
	rm -rf $(BUILD)

coverage:
	$(MAKE) -C dv/coverage
