#!/usr/bin/env bash
# Run the unit and top-level tests on coverage builds, then merge and report
set -u

units=""
tops=""
while [ $# -gt 0 ]; do
  case "$1" in
    --units) units=$2; shift 2 ;;
    --tops) tops=$2; shift 2 ;;
    *) echo "cov_run.sh: unknown argument $1"; exit 2 ;;
  esac
done

build=${COV_BUILD:-build/cov}
logs=$build/logs
data=$build/data
make_cmd=${COV_MAKE:-make}
verilator_cov=${COV_VERILATOR:-verilator --coverage-line --coverage-user}
start=$(date +%s)

rm -rf "$logs" "$data" "$build/merged"
mkdir -p "$logs" "$data"

export make_cmd logs data build verilator_cov

# One test target on its own coverage build. A unit test gets its unit's build folder
# variable (FLW_BUILD for test-flw-flush), a top-level test the shared top-level build.
run_one() {
  local kind=$1 target=$2
  local begin rc dir
  begin=$(date +%s)
  dir=$data/$target
  mkdir -p "$dir"
  if [ "$kind" = unit ]; then
    local unit
    unit=$(echo "$target" | cut -d- -f2)
    MW_COV_DIR=$dir $make_cmd --no-print-directory "$target" \
      "${unit^^}_BUILD=$build/unit/$target" \
      VERILATOR="$verilator_cov $COV_UNIT_FILES" >"$logs/$target.log" 2>&1
  else
    MW_COV_DIR=$dir $make_cmd --no-print-directory "$target" TOP_BUILD="$build/top" \
      TOP_JOBS="${COV_TOP_JOBS:-2}" VERILATOR="$verilator_cov" \
      TOP_CONFIG="$TOP_CONFIG $COV_TOP_FILES" >"$logs/$target.log" 2>&1
  fi
  rc=$?
  if [ "$rc" -eq 0 ] && ! ls "$dir"/*.dat >/dev/null 2>&1; then
    echo "FAIL $target: the run wrote no coverage data" >>"$logs/$target.log"
    rc=1
  fi
  echo "$rc" >"$logs/$target.rc"
  echo $(($(date +%s) - begin)) >"$logs/$target.time"
  echo "$([ "$rc" -eq 0 ] && echo PASS || echo FAIL) $target ($(cat "$logs/$target.time") s)"
}
export -f run_one

# The top-level coverage build first, alone, while the unit tests run beside it
(
  begin=$(date +%s)
  if [ -n "$tops" ]; then
    $make_cmd --no-print-directory top-build TOP_BUILD="$build/top" TOP_JOBS="${COV_TOP_JOBS:-2}" \
      VERILATOR="$verilator_cov" TOP_CONFIG="$TOP_CONFIG $COV_TOP_FILES" >"$logs/top-build.log" 2>&1
    echo $? >"$logs/top-build.rc"
  else
    echo 0 >"$logs/top-build.rc"
  fi
  echo $(($(date +%s) - begin)) >"$logs/top-build.time"
  echo "$([ "$(cat "$logs/top-build.rc")" -eq 0 ] && echo PASS || echo FAIL) top-build ($(cat "$logs/top-build.time") s)"
) &
top_build=$!

for target in $units; do echo "unit $target"; done | xargs -r -P "${COV_JOBS:-2}" -L 1 bash -c 'run_one "$0" "$1"'
wait "$top_build"

if [ "$(cat "$logs/top-build.rc")" -eq 0 ]; then
  for target in $tops; do echo "top $target"; done | xargs -r -P "${COV_JOBS:-2}" -L 1 bash -c 'run_one "$0" "$1"'
else
  tail -n 30 "$logs/top-build.log"
  for target in $tops; do
    echo "FAIL $target: the top-level coverage build failed" >"$logs/$target.log"
    echo 1 >"$logs/$target.rc"
    echo 0 >"$logs/$target.time"
  done
fi

echo "$(($(date +%s) - start))" >"$build/wall.time"
python3 dv/cov/cov_report.py --build "$build" $units $tops
