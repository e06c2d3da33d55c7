#!/usr/bin/env bash
# Run the CI targets side by side and report each one's time
#
# lint, elab and the mutant equivalence proofs run beside make test, whose
# top-level build starts first with every core. make test runs coverage
# builds, and make coverage-report reads their data once make test is done.
# make mutants-ci starts once the unit tests are done and takes their passes
# as its baselines, so it overlaps the top-level tests.
set -u

cd "$(dirname "${BASH_SOURCE[0]}")/.."

cores=$(nproc)
[ "$cores" -ge 2 ] || cores=2
[ "$cores" -le 8 ] || cores=8
half=$((cores / 2))
[ "$half" -ge 2 ] || half=2
export TEST_JOBS=${TEST_JOBS:-$half}
export MUTANT_JOBS=${MUTANT_JOBS:-$half}
export TOP_JOBS=${TOP_JOBS:-$cores}
export TOP_TEST_JOBS=${TOP_TEST_JOBS:-$cores}
echo "CI: $cores cores, TEST_JOBS=$TEST_JOBS TOP_TEST_JOBS=$TOP_TEST_JOBS MUTANT_JOBS=$MUTANT_JOBS TOP_JOBS=$TOP_JOBS"

# A compiler cache inside the build folder, so a clean clone starts with an empty one. It pays
# within the run: every mutant row rebuilds a unit whose generated C++ is unchanged but for
# one file, and the unit builds share the Verilator runtime objects.
if command -v ccache >/dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=$PWD/build/infra/ccache CCACHE_BASEDIR=$PWD
  rm -rf "$CCACHE_DIR"
  echo "CI: compiler cache $CCACHE_DIR"
else
  echo "CI: ccache is not installed, builds run without a cache"
fi

log=build/infra/ci
test_logs=build/infra/test_logs
rm -rf "$log" "$test_logs"
mkdir -p "$log"
ci_start=$SECONDS

step() {
  local name=$1
  shift
  (
    start=$SECONDS
    "$@" >"$log/$name.log" 2>&1
    echo $? >"$log/$name.rc"
    echo $((SECONDS - start)) >"$log/$name.time"
    echo "CI: $name finished after $((SECONDS - start)) s at $((SECONDS - ci_start)) s"
  ) &
}

step test make --no-print-directory test TEST_JOBS="$TEST_JOBS" TOP_TEST_JOBS="$TOP_TEST_JOBS" TOP_JOBS="$TOP_JOBS"
step lint make --no-print-directory lint
step elab make --no-print-directory elab
step formal-mutants make --no-print-directory formal-mutants
step formal make --no-print-directory formal
step mutants-table make --no-print-directory mutants-table
(
  while [ ! -f "$log/test.rc" ]; do sleep 5; done
  step coverage-report make --no-print-directory coverage-report
  wait
) &

# mutants-ci waits for the unit tests of its units, or for make test to end
units=$(sed -e 's/#.*//' dv/mutants/ci_units.txt | xargs)
while [ ! -f "$log/test.rc" ]; do
  missing=0
  for unit in $units; do
    [ -f "$test_logs/test-$unit.rc" ] || missing=1
  done
  [ "$missing" -eq 1 ] || break
  sleep 5
done
step mutants-ci make --no-print-directory mutants-ci MUTANT_JOBS="$MUTANT_JOBS" MUTANT_BASELINE="$test_logs"
wait

failed=()
for name in lint test coverage-report elab mutants-table mutants-ci formal-mutants formal; do
  echo
  echo "==== make $name"
  cat "$log/$name.log"
  if [ "$(cat "$log/$name.rc" 2>/dev/null || echo 1)" -eq 0 ]; then
    echo "CI: make $name passed in $(cat "$log/$name.time") s"
  else
    echo "CI: make $name FAILED after $(cat "$log/$name.time" 2>/dev/null || echo "?") s"
    failed+=("$name")
  fi
done

echo
echo "CI: wall time $((SECONDS - ci_start)) s"
if [ ${#failed[@]} -ne 0 ]; then
  echo "CI: failed targets: ${failed[*]}"
  exit 1
fi
echo "CI: all targets passed"
