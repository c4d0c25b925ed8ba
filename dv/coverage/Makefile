# =============================================================================
# Makefile  Coverage report of the regression
# =============================================================================

ROOT     := $(abspath ../..)
HERE     := $(abspath .)
COVERAGE := $(ROOT)/build/coverage
DATA     := $(COVERAGE)/data
RUNS     := $(COVERAGE)/runs.tsv
REPORT   := $(COVERAGE)/report

PYTHON   ?= python3
SHELL    := /bin/bash
TARGET   ?= 90

# Every file of the shipped builds is counted or shown to hold nothing to count
FILE_LISTS ?= rtl/cq_d17.f rtl/cq_d5.f

# The regression of make test builds the covered benches through
# verilator_cov.sh and leaves one coverage file per run in DATA, listed with
# its result in RUNS (dv/Makefile). The report merges the files that RUNS
# lists. RUNS carries the start time of its regression, and when it is
# missing or older than a source of the covered runs the regression runs
# first.
COVER_SOURCES := $(ROOT)/rtl/check/cq_cover_points.sv $(HERE)/verilator_cov.sh \
                 $(wildcard $(HERE)/*.sv $(HERE)/*.vlt $(HERE)/*.cpp)
RUN_SOURCES   := $(wildcard $(ROOT)/rtl/*.sv $(ROOT)/rtl/*/*.sv $(ROOT)/rtl/*.f) \
                 $(wildcard $(ROOT)/dv/tb/*.cpp $(ROOT)/dv/tb/*.h $(ROOT)/dv/model/*.cpp \
                            $(ROOT)/dv/model/*.h $(ROOT)/dv/unit/uf/* $(ROOT)/dv/unit/engine/*) \
                 $(COVER_SOURCES)

.PHONY: coverage tools report clean

coverage: tools $(RUNS)
	@$(MAKE) --no-print-directory report

tools:
	@for tool in verilator verilator_coverage $(PYTHON); do \
	  command -v $$tool > /dev/null || { echo "coverage: could not run: $$tool not found"; exit 2; }; \
	done

# A failed test is reported by the report, so the status of the regression
# is not checked here, only that it listed its runs
$(RUNS): $(RUN_SOURCES)
	@echo "coverage: no regression data of these sources, running make test first"
	@$(MAKE) --no-print-directory -C $(ROOT)/dv test || true
	@test -f $@ || { echo "coverage: could not run: make test listed no coverage run"; exit 2; }

# -----------------------------------------------------------------------------
# Merge and report
# -----------------------------------------------------------------------------
report:
	@test -f $(RUNS) || { echo "coverage: could not run: no run list $(RUNS), make test first"; exit 2; }
	@rm -rf $(REPORT)
	@mkdir -p $(REPORT)
	@data=$$(cut -f 3 $(RUNS) | while read -r file; do if [ -f "$$file" ]; then echo "$$file"; fi; done); \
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
	  --file-lists $(FILE_LISTS) \
	  --target $(TARGET) | tee $(REPORT)/summary.txt; \
	 exit $${PIPESTATUS[0]}

clean:
	rm -rf $(COVERAGE)
