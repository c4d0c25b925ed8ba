# =============================================================================
# Makefile  Testbench builds and the test regression
# =============================================================================

ROOT            := $(abspath ..)
VERILATOR       ?= verilator
BUILD_D5        := $(ROOT)/build/tb_d5
BUILD_D17       := $(ROOT)/build/tb_d17
BUILD_MACRO     := $(ROOT)/build/tb_d17_macro
BUILD_MACRO_D5  := $(ROOT)/build/tb_d5_macro
RESULTS         := $(BUILD_D5)/results
MODEL_DIR       := $(BUILD_D5)/model
MODEL_LIB       := $(MODEL_DIR)/libcqmodel.a
COVERAGE        := $(ROOT)/build/coverage
BUILD_D5_COV    := $(COVERAGE)/tb_d5
BUILD_MACRO_COV := $(COVERAGE)/tb_d17_macro

include $(ROOT)/dv/ccache.mk
include $(ROOT)/dv/compile.mk

TB_DIR     := $(ROOT)/dv/tb
TB_SOURCES := $(wildcard $(TB_DIR)/*.cpp)
TB_HEADERS := $(wildcard $(TB_DIR)/*.h) $(ROOT)/dv/model/cq_model.h $(ROOT)/sw/include/cq_regs.h
RTL_FILES  := $(wildcard $(ROOT)/rtl/*.sv $(ROOT)/rtl/*.f $(ROOT)/rtl/*.vlt $(ROOT)/rtl/if/*.sv $(ROOT)/rtl/common/*.sv \
                         $(ROOT)/rtl/units/*.sv $(ROOT)/rtl/check/*.sv)
UNIT_DIRS  := $(patsubst %/Makefile,%,$(wildcard unit/engine/Makefile unit/uf/Makefile unit/support/Makefile unit/common/Makefile))

# The engine bench is built once, and its parts, listed by the bench, run
# side by side in the regression's slots as unit_engine_<part>. A failed
# build is counted once, as build_unit_engine, and runs no part.
SPLIT_UNITS := $(filter engine,$(notdir $(UNIT_DIRS)))
WHOLE_UNITS := $(filter-out $(SPLIT_UNITS),$(notdir $(UNIT_DIRS)))

RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+7

# -----------------------------------------------------------------------------
# Coverage
# -----------------------------------------------------------------------------
# The top-level builds and the root table and engine benches of the
# regression go through the coverage wrapper, so that the regression is also
# the coverage run. Each of their runs writes COVERAGE_DATA/<result name>.dat,
# and COVERAGE_RUNS lists those runs with their results once the regression
# ends. The other unit benches stay plain.
#
# The d17 macro build counts rtl/common alone (COVERAGE_SCOPE_COMMON), for
# the macro branch of the RAM wrappers. Counters in the units and cover
# points would slow the full-size tests and add nothing that d5 misses.
COVERAGE_DATA    := $(COVERAGE)/data
COVERAGE_RUNS    := $(COVERAGE)/runs.tsv
COVERAGE_WRAPPER := $(ROOT)/dv/coverage/verilator_cov.sh
COVER_SOURCES    := $(ROOT)/rtl/check/cq_cover_points.sv $(COVERAGE_WRAPPER) \
                    $(wildcard $(ROOT)/dv/coverage/*.sv $(ROOT)/dv/coverage/*.vlt \
                               $(ROOT)/dv/coverage/*.cpp)

COVERAGE_SCOPE_COMMON := $(ROOT)/dv/coverage/coverage_scope_common.vlt

# The top-level link needs Verilator's coverage runtime and the file writer,
# which takes its model from the DPI scope of the call
COVERAGE_RUNTIME := verilated_cov.o verilated_dpi.o cq_coverage_dump.o

# Make arguments and run environment of the covered unit benches, by unit
UNIT_ARGS_uf      := BUILD=$(COVERAGE)/unit_uf VERILATOR=$(COVERAGE_WRAPPER) \
                     EXTRA_DEPENDS="$(COVER_SOURCES)"
UNIT_ARGS_engine  := BUILD=$(COVERAGE)/unit_engine VERILATOR=$(COVERAGE_WRAPPER) \
                     EXTRA_DEPENDS="$(COVER_SOURCES)"
RUN_ENV_uf        := CQ_COVERAGE_DIR=$(COVERAGE_DATA) CQ_COVERAGE_NAME=unit_uf
RUN_ENV_engine    := CQ_COVERAGE_DIR=$(COVERAGE_DATA) CQ_COVERAGE_NAME=unit_engine_
RUN_ENV_d5        := CQ_COVERAGE_DIR=$(COVERAGE_DATA) CQ_COVERAGE_NAME=d5
RUN_ENV_d17_macro := CQ_COVERAGE_DIR=$(COVERAGE_DATA) CQ_COVERAGE_NAME=d17_macro

# Tests that fail on a listed known issue
KNOWN := $(ROOT)/dv/tests/known_failures.txt

# Lint has its own target, so warnings are printed here but do not stop the
# testbench build.
#
# Verilator would join its C++ files into one file per compile job. They are
# kept apart, so that a change in one place misses the compiler cache in
# one file only.
VFLAGS := --cc --top-module cq_top \
          --assert --x-initial unique --x-assign unique \
          -O3 -j 2 --output-groups 0 -Wall -Wno-fatal rtl/lint_waivers.vlt $(EXTRA_VERILATOR_FLAGS)

CXX_FLAGS := -std=c++17 -O2 -I$(TB_DIR) -I$(ROOT)/dv/model -I$(ROOT)/sw/include

# The Verilated code takes OPT_FLAGS and ALIAS_LIMITS of compile.mk. The
# testbench sources keep -O2 from CXX_FLAGS, which come later on the
# compiler line.

# Every build compiles with two jobs of its own, as the unit benches do. Taken
# from the regression's slots, the d17 build would compile one file at a
# time while the unit benches hold the other slots.
BUILD_JOBS ?= -j 2

TB_OBJECTS := $(notdir $(TB_SOURCES:.cpp=.o))
RUNTIME    := verilated.o verilated_threads.o

.PHONY: test regression build build-d5 build-d5_cov build-d17 build-d17_macro build-d17_macro_cov model-lib unit-tests top-tests \
        clean FORCE

# -----------------------------------------------------------------------------
# Regression
# -----------------------------------------------------------------------------
# Unit benches, top-level builds and top-level tests run side by side in
# JOBS slots. The default leaves room for the formal proofs and mutants that
# .ci/run starts beside the regression on an 8-core, 23 GB machine. Output is
# synchronized per test, so every test prints its lines together.
JOBS ?= 4

# Top-level builds, each with its folder and its tests. A build's tests are
# those its binary lists unless TESTS_<name> names them. A new build needs
# its name in TOP_BUILDS, its TOP_FOLDER_<name> made with tb_build, and
# TESTS_<name> when it runs only some of the tests. Its results are then
# named <name>_<test> and counted with the others. The d5 and d17_macro
# builds of the regression are coverage builds, and build-d5 and
# build-d17_macro stay plain.
#
# The full-size tests run on the build with the SRAM macro models only. The
# plain full-size build (build-d17) is not part of the regression. A second
# full-size compile costs more CPU time than any unit bench, and the
# behavioural RAM branch runs in the d5 build and in the measurement builds.
TOP_BUILDS           := d17_macro d5
TOP_FOLDER_d5        := $(BUILD_D5_COV)
TOP_FOLDER_d17_macro := $(BUILD_MACRO_COV)

test:
	@rm -rf $(RESULTS) $(COVERAGE_DATA) $(COVERAGE_RUNS)
	@mkdir -p $(RESULTS) $(COVERAGE_DATA)
	@touch $(RESULTS)/started
	@$(MAKE) --no-print-directory model-lib > $(RESULTS)/model_lib.log 2>&1 || true
	@$(MAKE) --no-print-directory -j $(JOBS) --output-sync=target regression
	@$(MAKE) --no-print-directory coverage-runs
	@touch -r $(RESULTS)/started $(COVERAGE_RUNS)
	@{ grep -v '^#' $(KNOWN) | awk 'NF { print "known", $$1 }'; \
	   cat $(RESULTS)/*.result 2>/dev/null; } | awk ' \
	  $$1 == "known" { known[$$2] = 1; next } \
	  { passed += $$1; \
	    if ($$2 > 0 && ($$3 in known)) { expected += $$2; listed = listed " " $$3 } \
	    else if ($$2 > 0) { failed += $$2; names = names " " $$3 } \
	    if ($$2 == 0 && ($$3 in known)) fixed = fixed " " $$3 } \
	  END { \
	    if (names != "") print "failed:" names; \
	    if (listed != "") print "known failures:" listed; \
	    if (fixed != "") print "listed as known failures but passed:" fixed; \
	    printf "%d passed, %d failed, %d known failures\n", passed, failed, expected; \
	    exit (failed > 0 || passed + failed + expected == 0) ? 1 : 0 }'

# One line per covered run with its result name, result (pass, fail,
# nobuild or norun) and coverage file. A failed build of a covered bench is
# listed, because it leaves no run behind, and so is an engine bench that
# lists no part.
.PHONY: coverage-runs
coverage-runs:
	@for file in $(RESULTS)/*.result; do \
	  [ -f "$$file" ] || continue; \
	  read passed failed name < "$$file"; \
	  case $$name in \
	    build_d5 | build_d17_macro | build_unit_engine) result=nobuild ;; \
	    unit_engine_parts) result=norun ;; \
	    d5_* | d17_macro_* | unit_uf | unit_engine_*) \
	      if [ "$$failed" = 0 ] && [ "$$passed" -gt 0 ]; then result=pass; \
	      elif grep -v '^#' $(KNOWN) | awk '{ print $$1 }' | grep -qx "$$name"; then result=known; \
	      else result=fail; fi ;; \
	    *) continue ;; \
	  esac; \
	  printf '%s\t%s\t%s\n' $$name $$result $(COVERAGE_DATA)/$$name.dat; \
	done > $(COVERAGE_RUNS).part
	@mv $(COVERAGE_RUNS).part $(COVERAGE_RUNS)

# Make starts prerequisites in the order given, so the longest chains come
# first: the engine build with its parts, the top-level builds with their
# tests, then the other unit benches.
regression: $(SPLIT_UNITS:%=unit-build-%) $(TOP_BUILDS:%=top-%) unit-tests

# The model library is made once before the builds, which then only find it
# up to date. A failed make of it fails every build that needs it.
#
# A failed build leaves no binary, so no test runs on stale RTL. Make does not
# hold back the output of a line that starts a make, so a failure is printed
# with a single write to keep it whole beside the lines of other jobs.
define build_or_fail
start=$$(date +%s); \
if $(MAKE) --no-print-directory $(2)/Vcq_top > $(RESULTS)/build_$(1).log 2>&1; then \
  echo "build_$(1): $$(($$(date +%s) - start)) s"; \
else \
  rm -f $(2)/Vcq_top; \
  echo "0 1 build_$(1)" > $(RESULTS)/build_$(1).result; \
  { tail -n 40 $(RESULTS)/build_$(1).log; echo "FAIL build_$(1) ($$(($$(date +%s) - start)) s)"; } \
    > $(RESULTS)/build_$(1).shown; \
  cat $(RESULTS)/build_$(1).shown; \
fi
endef

# A unit Makefile that prints its own totals is counted by them, any other by
# its exit status. The result line ends with the wall time of the run.
#
# unit_run(result name, make arguments, environment)
define unit_run
name=$(1); \
log=$(RESULTS)/$$name.log; \
start=$$(date +%s); \
if $(3) $(MAKE) --no-print-directory $(2) > $$log 2>&1; then status=0; else status=1; fi; \
seconds=$$(($$(date +%s) - start)); \
totals=$$(grep -E '^([A-Za-z]+: )?[0-9]+ passed, [0-9]+ failed' $$log | tail -n 1 | sed -E 's/^[A-Za-z]+: //'); \
if [ -n "$$totals" ]; then \
  passed=$$(echo "$$totals" | sed -E 's/^([0-9]+) passed, ([0-9]+) failed.*/\1/'); \
  failed=$$(echo "$$totals" | sed -E 's/^([0-9]+) passed, ([0-9]+) failed.*/\2/'); \
  if [ $$status -ne 0 ] && [ $$failed -eq 0 ]; then failed=1; fi; \
elif [ $$status -eq 0 ]; then passed=1; failed=0; else passed=0; failed=1; fi; \
echo "$$passed $$failed $$name" > $(RESULTS)/$$name.result; \
if [ $$failed -eq 0 ]; then echo "PASS $$name ($$passed, $$seconds s)"; \
else { tail -n 30 $$log; echo "FAIL $$name ($$failed of $$((passed + failed)), $$seconds s)"; } > $$log.shown; \
  cat $$log.shown; fi
endef

unit-tests: $(SPLIT_UNITS:%=unit-build-%) $(WHOLE_UNITS:%=$(RESULTS)/unit_%.result) $(RESULTS)/model_test.result

# Model self-test, linked against the library made before the builds
$(RESULTS)/model_test.result: FORCE
	@mkdir -p $(RESULTS)
	@$(call unit_run,model_test,-C model test BUILD=$(MODEL_DIR))

$(RESULTS)/unit_%.result: FORCE
	@mkdir -p $(RESULTS)
	@$(call unit_run,unit_$*,-C unit/$* test $(UNIT_ARGS_$*),$(RUN_ENV_$*))

# split_unit(unit)
define split_unit
PARTS_$(1)        = $$(shell $(MAKE) -s --no-print-directory -C unit/$(1) parts $(UNIT_ARGS_$(1)) 2> /dev/null)
PART_RESULTS_$(1) = $$(PARTS_$(1):%=$(RESULTS)/unit_$(1)_%.result)

.PHONY: unit-build-$(1) unit-parts-$(1)
unit-build-$(1):
	@mkdir -p $(RESULTS)
	@start=$$$$(date +%s); \
	log=$(RESULTS)/build_unit_$(1).log; \
	if $(MAKE) --no-print-directory -C unit/$(1) build $(UNIT_ARGS_$(1)) > $$$$log 2>&1; then \
	  echo "build_unit_$(1): $$$$(($$$$(date +%s) - start)) s"; \
	else \
	  echo "0 1 build_unit_$(1)" > $(RESULTS)/build_unit_$(1).result; \
	  { tail -n 30 $$$$log; echo "FAIL build_unit_$(1) ($$$$(($$$$(date +%s) - start)) s)"; } > $$$$log.shown; \
	  cat $$$$log.shown; \
	  exit 0; \
	fi; \
	$(MAKE) --no-print-directory unit-parts-$(1)

unit-parts-$(1): $$$$(PART_RESULTS_$(1))
	@$$(if $$(PARTS_$(1)),:,echo "0 1 unit_$(1)_parts" > $(RESULTS)/unit_$(1)_parts.result; \
	  echo "FAIL unit_$(1)_parts (the bench lists no part)")

$(RESULTS)/unit_$(1)_%.result: FORCE
	@$$(call unit_run,unit_$(1)_$$*,-C unit/$(1) part PART=$$* $(UNIT_ARGS_$(1)),$(RUN_ENV_$(1))$$*)
endef

# -----------------------------------------------------------------------------
# Top-level tests, listed by the binaries themselves
# -----------------------------------------------------------------------------
# The tests of a build are listed by a make of their own, started once the
# build has finished, so the list comes from the new binary. The list is
# expanded only for the build asked for, because another build may still be
# linking its binary.
#
# top_build(name, folder)
define top_build
TESTS_$(1) ?= $$(if $$(wildcard $(2)/Vcq_top),$$(shell $(2)/Vcq_top +list))
RESULTS_$(1) = $$(TESTS_$(1):%=$(RESULTS)/$(1)_%.result)

.PHONY: top-$(1) top-tests-$(1)
top-$(1):
	@mkdir -p $(RESULTS)
	@$$(call build_or_fail,$(1),$(2))
	@$$(MAKE) --no-print-directory top-tests-$(1)

top-tests-$(1): $$$$(RESULTS_$(1))
	@:

$(RESULTS)/$(1)_%.result: FORCE
	@$$(call run_test,$(2),$$*,$(1)_$$*,$(RUN_ENV_$(1)))
endef

.SECONDEXPANSION:
$(foreach build,$(TOP_BUILDS),$(eval $(call top_build,$(build),$(TOP_FOLDER_$(build)))))
$(foreach unit,$(SPLIT_UNITS),$(eval $(call split_unit,$(unit))))

# Every build's tests, for runs against binaries already built
top-tests: $(TOP_BUILDS:%=top-tests-%)

# A run that ends without a PASS or FAIL line fails, whatever its exit status.
# The bench prints the wall time of a test in its result line, so the time is
# added here only when that line is missing.
#
# run_test(build, test, result name, environment)
define run_test
mkdir -p $(RESULTS); \
start=$$(date +%s); \
if $(4) $(1)/Vcq_top +test=$(2) $(RUN_FLAGS) > $(RESULTS)/$(3).log 2>&1 \
   && grep -qE '^(PASS|FAIL) ' $(RESULTS)/$(3).log; then \
  echo "1 0 $(3)" > $(RESULTS)/$(3).result; \
else \
  echo "0 1 $(3)" > $(RESULTS)/$(3).result; \
  tail -n 25 $(RESULTS)/$(3).log; \
fi; \
if grep -qE '^(PASS|FAIL) ' $(RESULTS)/$(3).log; then \
  grep -E '^(PASS|FAIL) |^logical failures' $(RESULTS)/$(3).log | sed 's/^/$(3): /'; \
else \
  echo "$(3): FAIL (no result line, $$(($$(date +%s) - start)) s)"; \
fi
endef

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
build: build-d5 build-d17

build-d5: $(BUILD_D5)/Vcq_top

build-d17: $(BUILD_D17)/Vcq_top

# The regression's d5 build, with coverage
build-d5_cov: $(BUILD_D5_COV)/Vcq_top

build-d17_macro: $(BUILD_MACRO)/Vcq_top

build-d17_macro_cov: $(BUILD_MACRO_COV)/Vcq_top

# The model's own Makefile builds its library, here into this build folder
model-lib: FORCE
	$(MAKE) -C model lib BUILD=$(MODEL_DIR)

$(MODEL_LIB): model-lib

# The RTL is verilated and compiled apart from the testbench, so a change on
# one side leaves the objects of the other in place
#
# tb_build(folder, MAX_DISTANCE, extra Verilator options, Verilator command,
#          extra runtime objects)
define tb_build
$(1)/Vcq_top__ALL.a: $(RTL_FILES)
	mkdir -p $(1)
	cd $(ROOT) && $(or $(4),$(VERILATOR)) $(VFLAGS) $(3) -f rtl/cq_d$(2).f -f rtl/cq_check_files.f --Mdir $(1)
	$(MAKE) -C $(1) -f Vcq_top.mk $(BUILD_JOBS) $(OPT_FLAGS) USER_CPPFLAGS="$(ALIAS_LIMITS)" \
	  Vcq_top__ALL.a $(RUNTIME) $(5)

$(1)/Vcq_top: $(1)/Vcq_top__ALL.a $(TB_SOURCES) $(TB_HEADERS) $(MODEL_LIB)
	$(MAKE) -C $(1) -f Vcq_top.mk $(BUILD_JOBS) $(OPT_FLAGS) USER_CPPFLAGS="$(ALIAS_LIMITS)" $(RUNTIME) $(5)
	$(MAKE) -C $(1) -f Vcq_top.mk $(BUILD_JOBS) $(OPT_FLAGS) VPATH=$(TB_DIR) \
	  USER_CPPFLAGS="$(CXX_FLAGS) -DTB_MAX_DISTANCE=$(2)" $(TB_OBJECTS)
	cd $(1) && $(CXX) $(TB_OBJECTS) Vcq_top__ALL.a $(RUNTIME) $(5) $(MODEL_LIB) -pthread -lpthread -latomic -o Vcq_top
endef

$(eval $(call tb_build,$(BUILD_D5),5))
$(eval $(call tb_build,$(BUILD_D5_COV),5,,$(COVERAGE_WRAPPER),$(COVERAGE_RUNTIME)))

$(BUILD_D5_COV)/Vcq_top__ALL.a: $(COVER_SOURCES)

$(eval $(call tb_build,$(BUILD_D17),17))

# The macro build selects the macro branch of every RAM wrapper and runs on
# the macro models of dv/sram
MACRO_FILES := $(wildcard $(ROOT)/dv/sram/*.sv $(ROOT)/dv/sram/*.f)

$(eval $(call tb_build,$(BUILD_MACRO),17,+define+CQ_SRAM_MACROS -f dv/sram/sram_models.f))

$(BUILD_MACRO)/Vcq_top__ALL.a: $(MACRO_FILES)

# The regression's macro build, with coverage of rtl/common
$(eval $(call tb_build,$(BUILD_MACRO_COV),17,+define+CQ_SRAM_MACROS -f dv/sram/sram_models.f $(COVERAGE_SCOPE_COMMON),$(COVERAGE_WRAPPER),$(COVERAGE_RUNTIME)))

$(BUILD_MACRO_COV)/Vcq_top__ALL.a: $(MACRO_FILES) $(COVER_SOURCES)

$(eval $(call tb_build,$(BUILD_MACRO_D5),5,+define+CQ_SRAM_MACROS -f dv/sram/sram_models.f))

$(BUILD_MACRO_D5)/Vcq_top__ALL.a: $(MACRO_FILES)

build-d5_macro: $(BUILD_MACRO_D5)/Vcq_top

FORCE:

clean:
	rm -rf $(BUILD_D5) $(BUILD_D17) $(BUILD_MACRO) $(COVERAGE)

# -----------------------------------------------------------------------------
# Measurements
# -----------------------------------------------------------------------------
# Builds of their own, with the measurement runs in their test list, so that
# the regression never picks them up. Run lengths can be changed through the
# CQ_*_ROUNDS variables read by dv/tb/measure.cpp.
BUILD_MEAS     := $(ROOT)/build/tb_meas
MEAS_LOGS      := $(BUILD_MEAS)/logs
MEAS_MODEL_LIB := $(BUILD_MEAS)/model/libcqmodel.a
MEAS_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+7

# Bound into cq_top in the measurement builds only, for the latency parts
MEAS_PROBE := $(TB_DIR)/cq_latency_probe.sv

.PHONY: throughput latency accuracy accuracy-long reconfig build-meas build-meas-d5 build-meas-d17 meas-model-lib

build-meas: build-meas-d5 build-meas-d17

build-meas-d5: $(BUILD_MEAS)/d5/Vcq_top

build-meas-d17: $(BUILD_MEAS)/d17/Vcq_top

meas-model-lib: FORCE
	$(MAKE) -C model lib BUILD=$(BUILD_MEAS)/model

$(MEAS_MODEL_LIB): meas-model-lib

define meas_build
$(1)/Vcq_top__ALL.a: $(RTL_FILES) $(MEAS_PROBE)
	mkdir -p $(1)
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) -f rtl/cq_d$(2).f -f rtl/cq_check_files.f $(MEAS_PROBE) --Mdir $(1)
	$(MAKE) -C $(1) -f Vcq_top.mk -j 2 $(OPT_FLAGS) Vcq_top__ALL.a $(RUNTIME)

$(1)/Vcq_top: $(1)/Vcq_top__ALL.a $(TB_SOURCES) $(TB_HEADERS) $(MEAS_MODEL_LIB)
	$(MAKE) -C $(1) -f Vcq_top.mk -j 2 $(OPT_FLAGS) VPATH=$(TB_DIR) \
	  USER_CPPFLAGS="$(CXX_FLAGS) -DTB_MAX_DISTANCE=$(2) -DTB_MEASURE" $(TB_OBJECTS)
	cd $(1) && $(CXX) $(TB_OBJECTS) Vcq_top__ALL.a $(RUNTIME) $(MEAS_MODEL_LIB) -pthread -lpthread -latomic -o Vcq_top
endef

$(eval $(call meas_build,$(BUILD_MEAS)/d5,5))
$(eval $(call meas_build,$(BUILD_MEAS)/d17,17))

# measure(build, run): output shown as it comes and kept in the log, exit
# status that of the run
define measure
@mkdir -p $(MEAS_LOGS)
@{ $(BUILD_MEAS)/$(1)/Vcq_top +test=$(2) $(MEAS_RUN_FLAGS) 2>&1; echo $$? > $(MEAS_LOGS)/$(2).status; } \
  | tee $(MEAS_LOGS)/$(2).log
@exit $$(cat $(MEAS_LOGS)/$(2).status)
endef

# The default bank first, then bank 0 of sustain_classes_d17. Both run when
# the first fails.
throughput: build-meas-d17
	@mkdir -p $(MEAS_LOGS)
	@failed=""; \
	for run in throughput_d17:throughput_d17: sustain_classes_d17:sustain_classes_d17_bank0:+bank=0; do \
	  name=$${run%%:*}; rest=$${run#*:}; log=$${rest%%:*}; plusargs=$${rest#*:}; \
	  { $(BUILD_MEAS)/d17/Vcq_top +test=$$name $$plusargs $(MEAS_RUN_FLAGS) 2>&1; echo $$? > $(MEAS_LOGS)/$$log.status; } \
	    | tee $(MEAS_LOGS)/$$log.log; \
	  [ "$$(cat $(MEAS_LOGS)/$$log.status)" = 0 ] || failed="$$failed $$log"; \
	done; \
	if [ -n "$$failed" ]; then echo "throughput failed:$$failed"; exit 1; fi

# Two halves side by side, each of about 5,100 windows, which take about
# 46 minutes at the 3,000 cycles a second of the full-size build; the
# figure is taken over the samples of both
latency: build-meas-d17
	@mkdir -p $(MEAS_LOGS)
	@rm -f $(MEAS_LOGS)/latency_d17_part*.samples
	@echo "latency_d17_part1 and latency_d17_part2 side by side, logs in $(MEAS_LOGS)"
	@status=0; \
	for part in 1 2; do \
	  CQ_LATENCY_SAMPLES=$(MEAS_LOGS)/latency_d17_part$$part.samples \
	    $(BUILD_MEAS)/d17/Vcq_top +test=latency_d17_part$$part $(MEAS_RUN_FLAGS) \
	    > $(MEAS_LOGS)/latency_d17_part$$part.log 2>&1 & \
	  eval pid$$part=$$!; \
	done; \
	wait $$pid1 || status=1; \
	wait $$pid2 || status=1; \
	cat $(MEAS_LOGS)/latency_d17_part1.log $(MEAS_LOGS)/latency_d17_part2.log; \
	if [ $$status -ne 0 ]; then exit 1; fi; \
	sort -n $(MEAS_LOGS)/latency_d17_part1.samples $(MEAS_LOGS)/latency_d17_part2.samples | awk ' \
	  { value[NR] = $$1; sum += $$1 } \
	  END { \
	    if (NR == 0) exit 2; \
	    rank = int(0.999 * NR); if (rank < 0.999 * NR) rank++; \
	    met = value[rank] <= 600 && NR >= 10000; \
	    printf "latency over both halves: mean %.1f, max %d cycles\n", sum / NR, value[NR]; \
	    printf "latency 99.9th percentile: %d cycles over %d windows (target 600 cycles over at least 10000 windows)%s\n", \
	      value[rank], NR, met ? "" : ", MISSED"; \
	    exit (met ? 0 : 1) }'; \
	case $$? in 0) ;; 1) status=1 ;; *) exit 1 ;; esac; \
	for part in 2:dispatch 3:growth 4:peeling 5:record_output_after_the_last_peel \
	    6:peel_start_to_every_layer_final 7:every_layer_final_to_the_last_peel \
	    8:peel_start_to_the_first_record_beat 9:every_layer_final_to_the_last_record_beat; do \
	  column=$${part%%:*}; name=$${part#*:}; \
	  cut -d' ' -f$$column $(MEAS_LOGS)/latency_d17_part1.samples $(MEAS_LOGS)/latency_d17_part2.samples | sort -n | \
	    awk -v name="$$name" ' \
	      { value[NR] = $$1 } \
	      END { \
	        if (NR == 0) exit 1; \
	        rank = int(0.999 * NR); if (rank < 0.999 * NR) rank++; \
	        gsub("_", " ", name); \
	        printf "latency %s over both halves: median %d, 99.9th percentile %d cycles\n", \
	          name, value[int((NR + 1) / 2)], value[rank] }' || exit 1; \
	done; \
	exit $$status

accuracy: build-meas-d17
	$(call measure,d17,accuracy_model)
	$(call measure,d17,accuracy_d9)
	$(call measure,d17,accuracy_d13)
	$(call measure,d17,accuracy_d17)

# The model alone at d = 5, 9 and 13 for long enough to separate the rates at
# 95%. Each entry of the plan is distance:runs:rounds, and the runs, with
# seeds of their own, share ACCURACY_LONG_JOBS cores.
ACCURACY_LONG_JOBS ?= 3
ACCURACY_LONG_PLAN ?= 5:1:1000000 9:14:3000000 13:16:1950000

# Set to 1 to count the chunk logs that an earlier run of the same plan left
ACCURACY_LONG_RESUME ?= 0

accuracy-long: build-meas-d17
	@mkdir -p $(MEAS_LOGS)
	@{ python3 $(TB_DIR)/accuracy_long.py --binary $(BUILD_MEAS)/d17/Vcq_top --logs $(MEAS_LOGS)/accuracy_long \
	     --jobs $(ACCURACY_LONG_JOBS) $(if $(filter 1,$(ACCURACY_LONG_RESUME)),--resume) $(ACCURACY_LONG_PLAN) 2>&1; echo $$? > $(MEAS_LOGS)/accuracy_long.status; } \
	  | tee $(MEAS_LOGS)/accuracy_long.log
	@exit $$(cat $(MEAS_LOGS)/accuracy_long.status)

# -----------------------------------------------------------------------------
# Sustained windows at the top level
# -----------------------------------------------------------------------------
# Four banks of random weight classes per configuration, each bank a run of
# its own (+bank=N), SUSTAIN_TOP_JOBS of them side by side. The run length is
# CQ_SUSTAIN_ROUNDS, 2,400 rounds by default.
SUSTAIN_TOP_JOBS   ?= 3
SUSTAIN_SWEEP_JOBS ?= 3
SUSTAIN_BANKS      := 0 1 2 3
SUSTAIN_TOP_RUNS   := $(foreach run,sustain_classes_d17 sustain_classes_d15 sustain_spatial_d15, \
                        $(foreach bank,$(SUSTAIN_BANKS),$(run):bank=$(bank)))

# Every odd distance at w = d, 2,000 rounds (CQ_SUSTAIN_SWEEP_ROUNDS). The
# window d - 1 is below SUSTAIN_WINDOW_MIN at every distance, so validation
# rejects it, and the table lists it as not run.
SUSTAIN_SWEEP_RUNS := $(foreach distance,3 5 7 9 11 13 15 17, \
                        $(foreach bank,$(SUSTAIN_BANKS),sustain_sweep:distance=$(distance),bank=$(bank)))

# Long runs of 10,000 rounds (CQ_SUSTAIN_LONG_ROUNDS) on banks of their own,
# six with random spatial and time classes at d = w = 17 and four with random
# spatial classes and time class 0 at d = w = 15, held to the same rule as
# sustain-top. The overrun recovery run at d = w = 17 holds TREADY low until
# the pool overruns, and recovery_steady_d17 runs its bank with TREADY high
# throughout. Their length is CQ_RECOVERY_ROUNDS. Each of these runs takes
# about five minutes on one core. Four banks at d = w = 5 run on the reduced
# build for 1,000 rounds each (CQ_SUSTAIN_D5_ROUNDS).
SUSTAIN_LONG_JOBS ?= 4
SUSTAIN_LONG_RUNS := $(foreach bank,0 1 2 3 4 5,sustain_long_d17:bank=$(bank)) \
                     $(foreach bank,$(SUSTAIN_BANKS),sustain_long_spatial_d15:bank=$(bank)) \
                     overrun_recovery_d17 recovery_steady_d17 \
                     $(foreach bank,$(SUSTAIN_BANKS),d5/sustain_classes_d5:bank=$(bank))

.PHONY: sustain-top sustain-sweep sustain-long

sustain-top: build-meas-d17
	python3 $(TB_DIR)/sustain_runs.py --binary $(BUILD_MEAS)/d17/Vcq_top --logs $(MEAS_LOGS)/sustain_top \
	  --jobs $(SUSTAIN_TOP_JOBS) --flags "$(MEAS_RUN_FLAGS)" $(SUSTAIN_TOP_RUNS)

sustain-sweep: build-meas-d17
	python3 $(TB_DIR)/sustain_runs.py --binary $(BUILD_MEAS)/d17/Vcq_top --logs $(MEAS_LOGS)/sustain_sweep \
	  --jobs $(SUSTAIN_SWEEP_JOBS) --flags "$(MEAS_RUN_FLAGS)" --sweep $(SUSTAIN_SWEEP_RUNS)

sustain-long: build-meas-d5 build-meas-d17
	python3 $(TB_DIR)/sustain_runs.py --binary $(BUILD_MEAS)/d17/Vcq_top --build d5=$(BUILD_MEAS)/d5/Vcq_top \
	  --logs $(MEAS_LOGS)/sustain_long \
	  --jobs $(SUSTAIN_LONG_JOBS) --flags "$(MEAS_RUN_FLAGS)" $(SUSTAIN_LONG_RUNS)

# Every run goes ahead when an earlier one fails, and the target fails after
# the last. reconfig_d17 takes about four minutes on one core.
reconfig: build-meas-d5 build-meas-d17
	@mkdir -p $(MEAS_LOGS)
	@failed=""; \
	for run in d5:window_sweep_d5 d5:reconfig_d5 d17:reconfig_d17; do \
	  build=$${run%%:*}; name=$${run#*:}; \
	  { $(BUILD_MEAS)/$$build/Vcq_top +test=$$name $(MEAS_RUN_FLAGS) 2>&1; echo $$? > $(MEAS_LOGS)/$$name.status; } \
	    | tee $(MEAS_LOGS)/$$name.log; \
	  [ "$$(cat $(MEAS_LOGS)/$$name.status)" = 0 ] || failed="$$failed $$name"; \
	done; \
	if [ -n "$$failed" ]; then echo "reconfig failed:$$failed"; exit 1; fi

# -----------------------------------------------------------------------------
# Gate level
# -----------------------------------------------------------------------------
# The reset and d3 checks run on the synthesized reduced-build netlist, given
# as an absolute path in GATE_NETLIST, with the macro models of dv/sram. The
# top Makefile runs the synthesis first when the netlist is missing. The
# elab check runs on the RTL as Yosys reads it and needs no netlist.
GATE_NETLIST ?= $(ROOT)/build/syn/results/ihp-sg13g2/cq_top/d5/1_2_yosys.v
BUILD_GATE   := $(ROOT)/build/gate
CELL_MODELS  := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
GATE_CELLS   := $(BUILD_GATE)/cq_top_cells.v
GATE_RTL     := $(BUILD_GATE)/cq_top_rtl_d5.v
GATE_RESET_CYCLES ?= 3000
GATE_ELAB_TESTS   ?= gate_d3 noisy_d3 boundary_d3 stall_smallest_window_d3 \
                     noisy_d5 dead_stabilizer_d5 malformed_d5

.PHONY: gate gate-elab gate-reset gate-d3 gate-reset-rtl build-gate build-gate-elab

# One PASS or FAIL line per check; a check that cannot run fails
gate:
	@mkdir -p $(BUILD_GATE)
	@status=0; \
	for check in elab reset d3; do \
	  log=$(BUILD_GATE)/gate_$$check.log; \
	  if $(MAKE) --no-print-directory gate-$$check > $$log 2>&1 && grep -q '^PASS gate_' $$log; then \
	    grep -E '^(PASS|compile|run|cycles) ' $$log; \
	  else \
	    tail -n 25 $$log; \
	    grep -q '^FAIL gate_' $$log || echo "FAIL gate_$$check (did not run, log in $$log)"; \
	    status=1; \
	  fi; \
	done; \
	exit $$status

# Reset from X in Icarus with the IHP cell models
gate-reset: $(GATE_NETLIST)
	@mkdir -p $(BUILD_GATE)
	@start=$$(date +%s); \
	cd $(ROOT) && iverilog -g2012 -gno-specify -o $(BUILD_GATE)/reset.vvp -s cq_gate_reset_tb \
	  -c $(ROOT)/dv/sram/sram_models.f $(CELL_MODELS)/sg13g2_udp.v $(CELL_MODELS)/sg13g2_stdcell.v \
	  $(GATE_NETLIST) $(ROOT)/dv/gate/cq_gate_reset_tb.sv || exit 1; \
	echo "compile gate_reset: $$(( $$(date +%s) - start )) s"; \
	start=$$(date +%s); \
	vvp -n $(BUILD_GATE)/reset.vvp +cycles=$(GATE_RESET_CYCLES) | tee $(BUILD_GATE)/reset_run.log; \
	echo "run gate_reset: $$(( $$(date +%s) - start )) s"; \
	grep -q '^PASS gate_reset' $(BUILD_GATE)/reset_run.log

$(GATE_RTL): $(RTL_FILES) $(ROOT)/dv/gate/rtl_netlist.tcl
	mkdir -p $(BUILD_GATE)
	cd $(ROOT) && GATE_FILE_LIST=rtl/cq_d5.f GATE_OUTPUT=$(GATE_RTL) \
	  yosys -q -l $(BUILD_GATE)/rtl_netlist.log -c dv/gate/rtl_netlist.tcl

# The same bench on the elaborated RTL, to show that it runs without a netlist
gate-reset-rtl: $(GATE_RTL)
	cd $(ROOT) && iverilog -g2012 -o $(BUILD_GATE)/reset_rtl.vvp -s cq_gate_reset_tb \
	  -c $(ROOT)/dv/sram/sram_models.f $(GATE_RTL) $(ROOT)/dv/gate/cq_gate_reset_tb.sv
	vvp -n $(BUILD_GATE)/reset_rtl.vvp +cycles=$(GATE_RESET_CYCLES) | tee $(BUILD_GATE)/reset_rtl_run.log
	@grep -q '^PASS gate_reset' $(BUILD_GATE)/reset_rtl_run.log

# Functional test in Verilator, on the netlist with the Liberty functions of
# the cells. The harness needs no internal signal, and the checkers are left
# out because their hierarchy is gone.
gate-d3: build-gate
	@start=$$(date +%s); \
	$(BUILD_GATE)/tb/Vcq_top +test=gate_d3 $(RUN_FLAGS) | tee $(BUILD_GATE)/d3_run.log; \
	echo "run gate_d3: $$(( $$(date +%s) - start )) s"; \
	grep -q '^PASS gate_d3' $(BUILD_GATE)/d3_run.log

build-gate:
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory $(BUILD_GATE)/tb/Vcq_top || exit 1; \
	echo "compile gate_d3: $$(( $$(date +%s) - start )) s"

$(GATE_CELLS): $(GATE_NETLIST) $(ROOT)/dv/gate/gate_flatten.tcl
	mkdir -p $(BUILD_GATE)
	GATE_NETLIST=$(GATE_NETLIST) GATE_OUTPUT=$(GATE_CELLS) \
	  yosys -q -l $(BUILD_GATE)/flatten.log -c $(ROOT)/dv/gate/gate_flatten.tcl

# gate_build(folder, netlist)
define gate_build
$(1)/Vcq_top__ALL.a: $(2) $(MACRO_FILES)
	mkdir -p $(1)
	cd $(ROOT) && $(VERILATOR) --cc --top-module cq_top --x-initial unique --x-assign unique \
	  -O3 -j 2 -Wno-fatal -Wno-lint -Wno-style -f dv/sram/sram_models.f $(2) --Mdir $(1)
	$(MAKE) -C $(1) -f Vcq_top.mk -j 2 $(OPT_FLAGS) Vcq_top__ALL.a $(RUNTIME)

$(1)/Vcq_top: $(1)/Vcq_top__ALL.a $(TB_SOURCES) $(TB_HEADERS) $(MODEL_LIB)
	$(MAKE) -C $(1) -f Vcq_top.mk -j 2 $(OPT_FLAGS) VPATH=$(TB_DIR) \
	  USER_CPPFLAGS="$(CXX_FLAGS) -DTB_MAX_DISTANCE=5" $(TB_OBJECTS)
	cd $(1) && $(CXX) $(TB_OBJECTS) Vcq_top__ALL.a $(RUNTIME) $(MODEL_LIB) -pthread -lpthread -latomic -o Vcq_top
endef

$(eval $(call gate_build,$(BUILD_GATE)/tb,$(GATE_CELLS)))
$(eval $(call gate_build,$(BUILD_GATE)/elab,$(GATE_RTL)))

# Short top-level tests on the RTL as Yosys reads it (dv/gate/rtl_netlist.tcl),
# built like the netlist. A fault of the front end shows here in minutes,
# without the synthesis and the hour-long compile of the mapped netlist.
gate-elab: build-gate-elab
	@status=0; \
	for test in $(GATE_ELAB_TESTS); do \
	  start=$$(date +%s); \
	  $(BUILD_GATE)/elab/Vcq_top +test=$$test $(RUN_FLAGS) > $(BUILD_GATE)/elab/$$test.log 2>&1; \
	  grep -qE '^PASS ' $(BUILD_GATE)/elab/$$test.log || status=1; \
	  grep -E '^(PASS|FAIL) ' $(BUILD_GATE)/elab/$$test.log | sed 's/^/gate_elab: /'; \
	  grep -qE '^(PASS|FAIL) ' $(BUILD_GATE)/elab/$$test.log || \
	    echo "gate_elab: FAIL $$test (no result line, $$(( $$(date +%s) - start )) s)"; \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS gate_elab"; else echo "FAIL gate_elab"; fi; \
	exit $$status

build-gate-elab:
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory $(BUILD_GATE)/elab/Vcq_top || exit 1; \
	echo "compile gate_elab: $$(( $$(date +%s) - start )) s"

clean: clean-gate

.PHONY: clean-gate
clean-gate:
	rm -rf $(BUILD_GATE)
