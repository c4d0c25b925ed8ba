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

.PHONY: lint select-check elab test synth sta unit-size pnr gate clean

# Every RTL and checker file must be left unchanged by the formatter with the
# settings of FORMAT_FLAGS. Verible takes several files with --verify only
# together with --inplace, which then writes nothing.
FORMAT_FLAGS := rtl/verible_format.flags
RTL_SOURCES  := $(wildcard rtl/*.sv rtl/*/*.sv)

# Each build is linted twice, the second time on the macro branch of the RAM
# wrappers with the macro models that it instantiates
MACRO_LINT := +define+CQ_SRAM_MACROS -f dv/sram/sram_models.f

lint:
	@for list in $(FILE_LISTS); do \
	  for branch in array macro; do \
	    extra=; \
	    if [ $$branch = macro ]; then extra="$(MACRO_LINT)"; fi; \
	    echo "lint $$list $$branch"; \
	    verilator --lint-only -Wall $(WAIVERS) $$extra -f $$list -f $(CHECKS) --top-module $(TOP) || exit 1; \
	    slang -q $$extra -f $$list -f $(CHECKS) --top $(TOP) || exit 1; \
	  done; \
	done
	@echo "format $(words $(RTL_SOURCES)) files"
	@verible-verilog-format --flagfile=$(FORMAT_FLAGS) --verify --inplace $(RTL_SOURCES) || \
	  { echo "lint: files above differ from the format of $(FORMAT_FLAGS)"; exit 1; }
	@$(MAKE) --no-print-directory select-check

# Synthesis reads the design through slang, which gives a bit-select or
# part-select of a variable declared with a signed typedef a signed type.
# Verilator follows the language rule, so no simulation of the RTL shows
# the fault. The check reads each build as synthesis elaborates it, with the
# macros as unknown modules, and fails on every select whose signedness
# differs from the language rule. Both builds are checked before it fails.
SELECT_CHECK := $(BUILD)/select_check

select-check:
	@for tool in slang python3; do \
	  command -v $$tool > /dev/null || { echo "select check: could not run: $$tool not found"; exit 2; }; \
	done
	@rm -rf $(SELECT_CHECK)
	@mkdir -p $(SELECT_CHECK)
	@start=$$(date +%s%N); \
	asts=; \
	for list in $(FILE_LISTS); do \
	  ast=$(SELECT_CHECK)/$$(basename $$list .f).json; \
	  slang -q -D SYNTHESIS --ignore-unknown-modules -f $$list --top $(TOP) \
	    --ast-json $$ast --ast-json-source-info || { echo "select check: could not run: slang failed on $$list"; exit 2; }; \
	  asts="$$asts $$ast"; \
	done; \
	python3 syn/select_check.py $$asts; \
	result=$$?; \
	awk -v ns=$$(( $$(date +%s%N) - start )) 'BEGIN { printf "select check: wall time %.1f s\n", ns / 1e9 }'; \
	exit $$result

# Formats every RTL and checker file in place
.PHONY: format
format:
	verible-verilog-format --flagfile=$(FORMAT_FLAGS) --inplace $(RTL_SOURCES)

elab:
	@mkdir -p $(BUILD)/elab
	@for list in $(FILE_LISTS); do \
	  echo "elab $$list"; \
	  ELAB_FILE_LIST=$$list ELAB_TOP=$(TOP) \
	    yosys -q -l $(BUILD)/elab/$$(basename $$list .f).log -c syn/elab.tcl || exit 1; \
	done

test:
	$(MAKE) -C dv test

.PHONY: throughput latency accuracy accuracy-long reconfig sustain-top sustain-sweep sustain-long
throughput latency accuracy accuracy-long reconfig sustain-top sustain-sweep sustain-long:
	$(MAKE) -C dv $@

.PHONY: sustain
sustain:
	$(MAKE) -C dv/unit/engine sustain

.PHONY: profile
profile:
	$(MAKE) -C dv/unit/engine profile

.PHONY: formal mutants mutants-pick coverage
formal:
	$(MAKE) -C formal -j2

# Mutant copies built and run side by side, each row against its one named
# test, with the C++ of unchanged files from the compiler cache. MUTANT_IDS
# names the rows of a partial run, which runs every enabled row when empty.
MUTANT_JOBS ?= 3
MUTANT_IDS  ?=

mutants:
	python3 dv/mutants/mutants.py run --jobs $(MUTANT_JOBS) $(if $(MUTANT_IDS),--ids $(MUTANT_IDS))

# Names the cheapest killing test of rows whose test column is a whole bench,
# or of the rows and on the bench that PICK_ARGS gives (--ids, --bench)
mutants-pick:
	python3 dv/mutants/mutants.py pick --jobs $(MUTANT_JOBS) --write $(PICK_ARGS)

synth:
	$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(BUILD)/syn synth

sta: synth
	$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(BUILD)/syn \
	  NUM_CORES=2 RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=1_3_sta run

# Cells between a flop or wrapper input and each macro pin, for the RAM
# wrappers of more than one macro row in the d17 and d5 builds
SRAM_PIN_SHAPES ?= 4896x46 1229x22 1224x42 1224x8 612x8 128x36

.PHONY: sram-pins
sram-pins:
	@mkdir -p $(BUILD)/sram_pins
	@failed=; \
	for shape in $(SRAM_PIN_SHAPES); do \
	  report=$(BUILD)/sram_pins/$$shape; \
	  PINS_WORDS=$${shape%x*} PINS_WIDTH=$${shape#*x} PINS_NEXT_READ=1 PINS_REPORT=$$report.json \
	    yosys -q -l $$report.log -c syn/sram_pins.tcl || { failed="$$failed $$shape"; continue; }; \
	  echo "$$shape"; \
	  python3 syn/sram_pins.py $$report.json > $$report.txt || failed="$$failed $$shape"; \
	  grep -v ' 0 cells$$' $$report.txt; \
	done; \
	if [ -n "$$failed" ]; then echo "sram-pins: cells in front of macro pins of$$failed"; exit 1; fi

# Generic cells and flops per unit, hierarchy kept, no technology mapping
CQ_DISTANCE ?= 17

unit-size:
	@mkdir -p $(BUILD)/unit_size
	SIZE_FILE_LIST=rtl/cq_d$(CQ_DISTANCE).f SIZE_TOP=$(TOP) SIZE_REPORT=$(BUILD)/unit_size/d$(CQ_DISTANCE).json \
	  yosys -q -l $(BUILD)/unit_size/d$(CQ_DISTANCE).log -c syn/unit_size.tcl
	python3 syn/unit_size.py $(BUILD)/unit_size/d$(CQ_DISTANCE).json $(TOP) | tee $(BUILD)/unit_size/d$(CQ_DISTANCE).txt

# =============================================================================
# Gate-level checks
# =============================================================================

include syn/file_list.mk

GATE_FILE_LIST     := rtl/cq_d5.f
GATE_SOURCES       := $(filter-out +%,$(call cq_list_items,$(CURDIR),$(GATE_FILE_LIST))) \
                      syn/config.mk syn/file_list.mk syn/constraint.sdc
GATE_SYNTH_NETLIST := $(CURDIR)/$(BUILD)/syn/results/ihp-sg13g2/cq_top/d5/1_2_yosys.v
GATE_NETLIST       ?= $(GATE_SYNTH_NETLIST)

gate: $(GATE_NETLIST)
	@$(MAKE) --no-print-directory -C dv gate GATE_NETLIST=$(abspath $(GATE_NETLIST))

# The flow tracks the Verilog files but not the file lists or syn/, so its
# synthesis results are removed before the netlist is built again. A failed
# run leaves no netlist behind. Synthesis of the reduced build takes about
# 25 minutes on two cores.
GATE_FLOW := $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
             WORK_HOME=$(CURDIR)/$(BUILD)/syn CQ_DISTANCE=5 FLOW_VARIANT=d5

$(GATE_SYNTH_NETLIST): $(GATE_SOURCES)
	$(GATE_FLOW) clean_synth
	$(GATE_FLOW) synth || { rm -f $@; echo "gate: synthesis of the reduced build failed"; exit 1; }

# Layout runs unit by unit in the reduced build, smallest unit first
PNR_UNITS ?= cq_status cq_egress cq_cfg cq_window cq_graph cq_frame cq_ingress \
             cq_peel cq_grow cq_uf
UNIT      ?= $(PNR_UNITS)
PNR_CORES ?= 3
PNR_FLOW  := $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
             WORK_HOME=$(CURDIR)/$(BUILD)/pnr CQ_DISTANCE=5 FLOW_VARIANT=d5 \
             NUM_CORES=$(PNR_CORES)

pnr:
	@failed=; \
	for unit in $(UNIT); do \
	  echo "pnr $$unit"; \
	  if $(PNR_FLOW) CQ_UNIT=$$unit finish; then \
	    python3 syn/layout_check.py $(BUILD)/pnr $$unit || failed="$$failed $$unit"; \
	  else \
	    echo "pnr $$unit: flow failed"; failed="$$failed $$unit"; \
	  fi; \
	done; \
	python3 syn/layout_check.py --summary $(BUILD)/pnr $(UNIT); \
	if [ -n "$$failed" ]; then echo "pnr failed:$$failed"; exit 1; fi

clean:
	rm -rf $(BUILD)

coverage:
	$(MAKE) -C dv/coverage
