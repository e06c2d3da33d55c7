#!/usr/bin/env bash
# Plant one mutant row (or none, for "base-<unit>") in a copy and run its test
#
# usage: scripts/mutants/run_one.sh TABLE WORK ID UNIT
# Writes WORK/ID/result as: status, detail, seconds (tab separated).
set -u

table=$1
work=$2
id=$3
unit=$4
root=$(pwd)
case "$work" in /*) ;; *) work=$root/$work ;; esac
dir=$work/$id
tree=$dir/tree
limit=${MUTANT_TIMEOUT:-600}
real_timeout=$(command -v timeout)
real_verilator=$(command -v "${VERILATOR:-verilator}")
tool="python3 $root/scripts/mutants/mutants.py"

rm -rf "$dir"
mkdir -p "$tree"
start=$(date +%s)
note=""

finish() {
  local detail=$2
  [ -z "$note" ] || detail="$detail, $note"
  printf '%s\t%s\t%s\n' "$1" "$detail" $(($(date +%s) - start)) >"$dir/result"
  printf 'mutant %-10s %-9s %s (%s s)\n' "$id" "$1" "$detail" $(($(date +%s) - start))
  [ -n "${MUTANT_KEEP:-}" ] || rm -rf "$tree"
  exit 0
}

# Copy of the working tree, without build output
tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$tree" -xf -

# Plant the fault
target=test-$unit
case "$id" in
  base-*) ;;
  *)
    target=$($tool field "$table" "$id" test)
    file=$($tool field "$table" "$id" file)
    line=$($tool field "$table" "$id" line)
    where=$($tool apply "$table" "$id" "$tree")
    if [ "$where" = gone ]; then
      finish line-gone "old text no longer in $file"
    fi
    [ "$where" = "$line" ] || note="line moved to $where"
    diff -u "$root/$file" "$tree/$file" >"$dir/fault.diff"
    ;;
esac

# Tool wrappers record every compile and every test run. Lint warnings do not
# stop a mutant build, because the fault is judged by its test, not by lint.
shim=$dir/shim
record=$dir/record
mkdir -p "$shim"
: >"$record"
lint_flag=-Wno-fatal
[ -z "${MUTANT_LINT_FATAL:-}" ] || lint_flag=""
{
  echo '#!/usr/bin/env bash'
  echo "\"$real_verilator\" \"\$@\" $lint_flag"
  echo 'rc=$?'
  echo "echo \"build \$rc\" >>\"$record\""
  echo 'exit $rc'
} >"$shim/verilator"
{
  echo '#!/usr/bin/env bash'
  echo "\"$real_timeout\" \"\$@\""
  echo 'rc=$?'
  echo "echo \"test \$rc\" >>\"$record\""
  echo 'exit $rc'
} >"$shim/timeout"
chmod +x "$shim/verilator" "$shim/timeout"

# Run the row's test in the copy, under a wall-clock limit
(
  cd "$tree" &&
    PATH="$shim:$PATH" "$real_timeout" -k 20 "$limit" \
      make --no-print-directory VERILATOR="$shim/verilator" "$target"
) >"$dir/log" 2>&1
rc=$?

# Outcome: a compile error or a wall-clock limit is never a kill
if [ $rc -eq 124 ] || [ $rc -eq 137 ]; then
  finish timeout "wall clock over $limit s"
fi
if grep -q '^build [1-9]' "$record"; then
  finish no-build "compile failed"
fi
if grep -qE '^test (124|137)$' "$record"; then
  finish timeout "test run hit the wall-clock limit of its make target"
fi
if [ $rc -eq 0 ]; then
  grep -q '^test 0' "$record" || finish error "make passed without running a test binary"
  finish survived "test passed"
fi
failed=$(grep -m1 -E '^test [1-9]' "$record" | cut -d' ' -f2)
[ -n "$failed" ] || finish error "make failed (rc $rc) outside a compile or test run"
if grep -q 'Assertion failed' "$dir/log"; then
  finish killed "assertion"
fi
if [ "$failed" -lt 128 ] || grep -q '^ERROR' "$dir/log"; then
  if grep -qiE '^ *(ERROR|FAIL).*watchdog' "$dir/log"; then
    finish killed "watchdog"
  fi
  finish killed "check"
fi
finish crash "test binary ended by signal $((failed - 128))"
