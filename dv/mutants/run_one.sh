#!/usr/bin/env bash
# =============================================================================
# run_one.sh  Builds a bench in a mutant copy or runs one of its tests
# =============================================================================
# Usage: run_one.sh build COPY BUILD
#        run_one.sh test COPY TEST
# BUILD is top_d5, unit_uf, unit_engine, unit_engine_events, unit_engine_d5
# or unit_support.
# TEST is a test column of the mutant table.
# Exit status: 0 built, or the test passed (the mutant survived), 1 the test
# failed, 3 the bench did not build, 4 the test ran out of wall-clock time,
# 5 the test ended without a result.
set -u

mode=$1
copy=$2
what=$3
dv=$copy/dv

# Mutant builds may take flags of their own, which the clean build of the
# same run shares
flags=${MUTANT_VERILATOR_FLAGS-}

# =============================================================================
# Builds
# =============================================================================
if [ "$mode" = build ]; then
  log=$copy/build_$what.log
  case "$what" in
    top_d5)
      # A mutant that the project's elaboration refuses does not build
      (cd "$copy" && slang -q -f rtl/cq_d17.f -f rtl/cq_check_files.f --top cq_top) > "$copy/slang.log" 2>&1 || exit 3
      make -s -C "$dv" build-d5 BUILD_D5="$copy/build/tb_d5" EXTRA_VERILATOR_FLAGS="$flags" > "$log" 2>&1 || exit 3
      ;;
    unit_uf | unit_support)
      make -s -C "$dv/unit/${what#unit_}" build ROOT="$copy" BUILD="$copy/build/$what" \
        EXTRA_VERILATOR_FLAGS="$flags" > "$log" 2>&1 || exit 3
      ;;
    unit_engine | unit_engine_events | unit_engine_d5)
      make -s -C "$dv/unit/engine" "$copy/build/$what/Vengine_wrap" ROOT="$copy" BUILD="$copy/build/unit_engine" \
        EXTRA_VERILATOR_FLAGS="$flags" > "$log" 2>&1 || exit 3
      ;;
    *)
      echo "unknown mutant build $what" >&2
      exit 3
      ;;
  esac
  exit 0
fi

# =============================================================================
# Tests
# =============================================================================
# A hung simulation is stopped but not counted as a kill. Only a bench's own
# cycle watchdog kills a mutant that stops making progress.
limit=${MUTANT_TIME_LIMIT:-3600}
bench=${what%%:*}
name=${what#"$bench"}
name=${name#:}
log=$copy/test_$(echo "$what" | tr -c 'A-Za-z0-9_\n' '_').log

timed() {
  timeout --kill-after=30 "$limit" "$@"
  local status=$?
  if [ $status -eq 124 ] || [ $status -eq 137 ]; then
    echo "wall-clock limit of $limit s reached" >> "$log"
    exit 4
  fi
  return $status
}

# A failed test prints a FAIL line or a totals line with failures, and a
# failed assertion an %Error line. A run that ends otherwise, such as a crash
# of the simulator, has no result and is no kill.
verdict() {
  local status=$1
  if grep -qE '^(FAIL |%Error)|^[0-9]+ passed, [1-9][0-9]* failed' "$log"; then
    exit 1
  fi
  if [ "$status" -eq 0 ] && grep -qE '^PASS |^[1-9][0-9]* passed, 0 failed' "$log"; then
    exit 0
  fi
  echo "no result (exit status $status)" >> "$log"
  exit 5
}

case "$bench" in
  top_d5)
    binary=$copy/build/tb_d5/Vcq_top
    run_flags=(+verilator+rand+reset+2 +verilator+seed+7)
    if [ -n "$name" ]; then
      timed "$binary" +test="$name" "${run_flags[@]}" > "$log" 2>&1
      verdict $?
    fi
    # A known failure of the regression fails on the clean design as well,
    # so it is left out of a whole run to avoid a kill of every mutant
    known=$(grep -v '^#' "$dv/tests/known_failures.txt" | awk '{ print $1 }' | sed -n 's/^d5_//p')
    for test_name in $("$binary" +list); do
      if echo "$known" | grep -qx "$test_name"; then
        continue
      fi
      timed "$binary" +test="$test_name" "${run_flags[@]}" > "$log" 2>&1
      status=$?
      if [ $status -ne 0 ] || ! grep -qE '^PASS ' "$log"; then
        verdict $status
      fi
    done
    exit 0
    ;;
  unit_uf | unit_support)
    run_args=+fail_fast
    if [ -n "$name" ] && [ "$bench" = unit_uf ]; then
      run_args="+test=$name +fail_fast"
    fi
    timed make -s -C "$dv/unit/${bench#unit_}" test ROOT="$copy" BUILD="$copy/build/$bench" \
      RUN_ARGS="$run_args" EXTRA_VERILATOR_FLAGS="$flags" > "$log" 2>&1
    verdict $?
    ;;
  unit_engine_d5)
    part=
    run_args=+fail_fast
    if [ -n "$name" ]; then
      part=${name%%:*}
      run_args="+test=${name#*:} +fail_fast"
    fi
    timed make -s -C "$dv/unit/engine" small ROOT="$copy" BUILD="$copy/build/unit_engine" \
      PART="$part" RUN_ARGS="$run_args" > "$log" 2>&1
    verdict $?
    ;;
  unit_engine)
    if [ -n "$name" ]; then
      timed make -s -C "$dv/unit/engine" part ROOT="$copy" BUILD="$copy/build/unit_engine" \
        PART="${name%%:*}" RUN_ARGS="+test=${name#*:} +fail_fast" EXTRA_VERILATOR_FLAGS="$flags" > "$log" 2>&1
    else
      timed make -s -C "$dv/unit/engine" test ROOT="$copy" BUILD="$copy/build/unit_engine" \
        RUN_ARGS=+fail_fast EXTRA_VERILATOR_FLAGS="$flags" > "$log" 2>&1
    fi
    verdict $?
    ;;
  *)
    echo "unknown mutant test $what" >&2
    exit 3
    ;;
esac
