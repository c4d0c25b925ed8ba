# =============================================================================
# Makefile  Coverage builds, runs and report
# =============================================================================

ROOT       := $(abspath ../..)
HERE       := $(abspath .)
BUILD      := $(ROOT)/build
COV_D5     := $(BUILD)/cov_d5
COV_UF     := $(BUILD)/cov_uf
COV_ENGINE := $(BUILD)/cov_engine
REPORT     := $(COV_D5)/report
RUNS       := $(REPORT)/runs.tsv

PYTHON     ?= python3
SHELL      := /bin/bash
TARGET     ?= 90
JOBS       ?= 4

# The wrapper adds the coverage options and the cover sources to every
# Verilator call of the regular bench Makefiles
WRAPPER       := $(HERE)/verilator_cov.sh
COVER_SOURCES := $(ROOT)/rtl/check/cq_cover_points.sv \
                 $(HERE)/cq_cover_bench_bind.sv \
                 $(HERE)/cq_coverage_dump.sv \
                 $(HERE)/cq_coverage_dump.cpp \
                 $(WRAPPER)

RTL_FILES := $(wildcard $(ROOT)/rtl/*.sv $(ROOT)/rtl/*/*.sv $(ROOT)/rtl/*.f)

# The top-level link needs Verilator's coverage runtime and the file writer
TOP_RUNTIME := verilated.o verilated_threads.o verilated_cov.o cq_coverage_dump.o

.PHONY: coverage tools run-uf run-engine run-engine-parts run-d5 report clean

# -----------------------------------------------------------------------------
# Whole run
# -----------------------------------------------------------------------------
# The three runs go side by side in JOBS slots, and every run goes ahead
# when another failed, so that the report shows all of them. The report then
# fails on any run that failed or left no data.
coverage: tools
	@rm -rf $(REPORT) $(COV_D5)/data $(COV_UF)/data $(COV_ENGINE)/data
	@mkdir -p $(REPORT)
	@: > $(RUNS)
	@$(MAKE) --no-print-directory -k -j $(JOBS) --output-sync=target run-uf run-engine run-d5 || true
	@$(MAKE) --no-print-directory report

tools:
	@for tool in verilator verilator_coverage $(PYTHON) $(CXX); do \
	  command -v $$tool > /dev/null || { echo "coverage: could not run: $$tool not found"; exit 2; }; \
	done

# -----------------------------------------------------------------------------
# Unit benches, built and run by their own Makefiles
# -----------------------------------------------------------------------------
# The summary of a run is printed with a single write, because make does not
# hold back the output of a line that starts a make.
#
# unit_bench(name, folder)
define unit_bench
run-$(1): $(2)/sources.stamp
	@mkdir -p $(2)/data $(REPORT)
	@if CQ_COVERAGE_DIR=$(2)/data CQ_COVERAGE_NAME=$(1) \
	    $(MAKE) --no-print-directory -C $(ROOT)/dv/unit/$(1) test \
	      BUILD=$(2)/bench VERILATOR=$(WRAPPER) > $(2)/run.log 2>&1; \
	 then result=pass; else result=fail; fi; \
	 { echo "coverage run unit_$(1)"; \
	   if [ $$$$result = fail ]; then tail -n 20 $(2)/run.log; fi; \
	   grep -E '^[0-9]+ passed, [0-9]+ failed' $(2)/run.log | tail -n 1 | sed 's/^/  unit_$(1): /'; \
	 } > $(2)/run.shown; \
	 cat $(2)/run.shown; \
	 printf 'unit_$(1)\t%s\t%s\n' $$$$result $(2)/data/$(1).dat >> $(RUNS)

$(call bench_stamp,$(1),$(2))
endef

# The bench Makefiles find sub-modules by search path and do not rebuild when
# one of them changes, so any RTL or cover source change forces a new build
#
# bench_stamp(name, folder)
define bench_stamp
$(2)/sources.stamp: $(COVER_SOURCES) $(RTL_FILES)
	@mkdir -p $(2)
	@rm -f $(2)/bench/V$(1)_wrap
	@touch $$@
endef

$(eval $(call unit_bench,uf,$(COV_UF)))

# -----------------------------------------------------------------------------
# Engine bench in parts
# -----------------------------------------------------------------------------
# The bench is built once, and its parts, as the regression runs them, go
# side by side in the JOBS slots. Every part writes its own coverage file
# and its own run line.
ENGINE_MAKE := $(MAKE) --no-print-directory -C $(ROOT)/dv/unit/engine BUILD=$(COV_ENGINE)/bench
ENGINE_PARTS = $(shell $(ENGINE_MAKE) -s parts 2> /dev/null)
ENGINE_RUNS  = $(ENGINE_PARTS:%=run-engine-%)

$(eval $(call bench_stamp,engine,$(COV_ENGINE)))

run-engine: $(COV_ENGINE)/sources.stamp
	@mkdir -p $(COV_ENGINE)/data $(REPORT)
	@if ! $(ENGINE_MAKE) build VERILATOR=$(WRAPPER) > $(COV_ENGINE)/build.log 2>&1; then \
	  { echo "coverage build engine"; tail -n 30 $(COV_ENGINE)/build.log; } > $(COV_ENGINE)/build.shown; \
	  cat $(COV_ENGINE)/build.shown; \
	  printf 'unit_engine\tnobuild\t-\n' >> $(RUNS); \
	  exit 1; \
	fi
	@$(MAKE) --no-print-directory run-engine-parts

.SECONDEXPANSION:
run-engine-parts: $$(ENGINE_RUNS)
	@$(if $(ENGINE_PARTS),:,echo "coverage run unit_engine: the bench lists no part"; \
	  printf 'unit_engine\tnorun\t-\n' >> $(RUNS))

run-engine-%:
	@if CQ_COVERAGE_DIR=$(COV_ENGINE)/data CQ_COVERAGE_NAME=engine_$* \
	    $(ENGINE_MAKE) part PART=$* > $(COV_ENGINE)/run_$*.log 2>&1; \
	 then result=pass; else result=fail; fi; \
	 { echo "coverage run unit_engine_$*"; \
	   if [ $$result = fail ]; then tail -n 20 $(COV_ENGINE)/run_$*.log; fi; \
	   grep -E '^[0-9]+ passed, [0-9]+ failed' $(COV_ENGINE)/run_$*.log | tail -n 1 | sed 's/^/  unit_engine_$*: /'; \
	 } > $(COV_ENGINE)/run_$*.shown; \
	 cat $(COV_ENGINE)/run_$*.shown; \
	 printf 'unit_engine_%s\t%s\t%s\n' $* $$result $(COV_ENGINE)/data/engine_$*.dat >> $(RUNS)

# -----------------------------------------------------------------------------
# Top-level bench at MAX_DISTANCE 5
# -----------------------------------------------------------------------------
# The tests are those the bench lists, run by the regression's own rule for
# the d5 build only.
run-d5: $(COV_D5)/sources.stamp
	@mkdir -p $(COV_D5)/data $(REPORT)
	@if ! $(MAKE) --no-print-directory -C $(ROOT)/dv build-d5 \
	      BUILD_D5=$(COV_D5)/tb VERILATOR=$(WRAPPER) RUNTIME="$(TOP_RUNTIME)" \
	      > $(COV_D5)/build.log 2>&1; then \
	  { echo "coverage build d5"; tail -n 30 $(COV_D5)/build.log; } > $(COV_D5)/build.shown; \
	  cat $(COV_D5)/build.shown; \
	  printf 'd5_build\tnobuild\t-\n' >> $(RUNS); \
	  exit 1; \
	fi
	@echo "coverage run d5 tests"
	@rm -rf $(COV_D5)/tb/results
	@CQ_COVERAGE_DIR=$(COV_D5)/data CQ_COVERAGE_NAME=d5 \
	  $(MAKE) --no-print-directory -C $(ROOT)/dv top-tests-d5 \
	    BUILD_D5=$(COV_D5)/tb > $(COV_D5)/tests.log 2>&1 || true
	@grep -E '^d5_[A-Za-z0-9_]+: (PASS|FAIL) ' $(COV_D5)/tests.log | sed 's/^/  /' || true
	@found=0; \
	 for file in $(COV_D5)/tb/results/d5_*.result; do \
	   [ -f "$$file" ] || continue; \
	   found=1; \
	   read passed failed name < $$file; \
	   if [ "$$passed" = 1 ] && [ "$$failed" = 0 ]; then result=pass; else result=fail; fi; \
	   printf '%s\t%s\t%s\n' $$name $$result $(COV_D5)/data/$$name.dat >> $(RUNS); \
	 done; \
	 if [ $$found = 0 ]; then printf 'd5_tests\tnorun\t-\n' >> $(RUNS); fi

$(COV_D5)/sources.stamp: $(COVER_SOURCES)
	@mkdir -p $(COV_D5)
	@rm -rf $(COV_D5)/tb
	@touch $@

# -----------------------------------------------------------------------------
# Merge and report
# -----------------------------------------------------------------------------
report:
	@mkdir -p $(REPORT)
	@data=$$(ls $(COV_UF)/data/*.dat $(COV_ENGINE)/data/*.dat $(COV_D5)/data/*.dat 2> /dev/null); \
	 if [ -z "$$data" ]; then echo "coverage: could not run: no coverage data was written"; exit 2; fi; \
	 verilator_coverage --write $(REPORT)/merged.dat $$data || exit 2
	@verilator_coverage --write-info $(REPORT)/merged.info $(REPORT)/merged.dat || exit 2
	@$(PYTHON) $(HERE)/coverage_report.py \
	  --root $(ROOT) \
	  --data $(REPORT)/merged.dat \
	  --runs $(RUNS) \
	  --exclusions $(HERE)/exclusions.tsv \
	  --cover-source $(ROOT)/rtl/check/cq_cover_points.sv \
	  --bench-points $(HERE)/bench_points.tsv \
	  --target $(TARGET) | tee $(REPORT)/summary.txt; \
	 exit $${PIPESTATUS[0]}

clean:
	rm -rf $(COV_D5) $(COV_UF) $(COV_ENGINE)
