#!/usr/bin/env bash
# =============================================================================
# run_one.sh  Builds one mutant copy and runs its test
# =============================================================================
# Usage: run_one.sh COPY TEST
# Exit status: 0 the mutant survived, 1 it was killed, 3 it did not build,
# 4 its test ran out of wall-clock time.
set -u

copy=$1
test_name=$2
dv=$copy/dv
flags=(+verilator+rand+reset+2 +verilator+seed+7)

# A hung simulation is stopped but not counted as a kill. Only a bench's own
# cycle watchdog kills a mutant that stops making progress.
limit=${MUTANT_TIME_LIMIT:-3600}

timed() {
  timeout --kill-after=30 "$limit" "$@"
  local status=$?
  if [ $status -eq 124 ] || [ $status -eq 137 ]; then
    echo "wall-clock limit of $limit s reached" >> "$copy/test.log"
    exit 4
  fi
  return $status
}

# A mutant that the project's elaboration refuses does not build
(cd "$copy" && slang -q -f rtl/cq_d17.f -f rtl/cq_check_files.f --top cq_top) > "$copy/slang.log" 2>&1 || exit 3

case "$test_name" in
  unit_uf|unit_engine|unit_support)
    unit_dir=$dv/unit/${test_name#unit_}
    make -s -C "$unit_dir" build ROOT="$copy" BUILD="$copy/build/$test_name" > "$copy/build.log" 2>&1 || exit 3
    timed make -s -C "$unit_dir" test ROOT="$copy" BUILD="$copy/build/$test_name" RUN_ARGS=+fail_fast > "$copy/test.log" 2>&1
    status=$?

    # The support bench ends with \$finish whatever its result, so its totals
    # line decides. A run without a clean totals line is a kill.
    totals=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$copy/test.log" | tail -n 1)
    if [ $status -eq 0 ] && [[ $totals =~ ^[1-9][0-9]*\ passed,\ 0\ failed ]]; then
      exit 0
    fi
    exit 1
    ;;
  top_d5)
    make -s -C "$dv" build-d5 BUILD_D5="$copy/build/tb_d5" > "$copy/build.log" 2>&1 || exit 3
    binary=$copy/build/tb_d5/Vcq_top
    for name in $("$binary" +list); do
      if ! timed "$binary" +test="$name" "${flags[@]}" > "$copy/test_$name.log" 2>&1; then
        echo "killed by $name" > "$copy/test.log"
        exit 1
      fi
    done
    exit 0
    ;;
  *)
    echo "unknown mutant test $test_name" >&2
    exit 3
    ;;
esac
