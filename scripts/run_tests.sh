#!/usr/bin/env bash
# Run test targets, print a summary and fail on any failure not listed as known
set -u

known_list=${KNOWN_FAILURES:-dv/known_failures.txt}
log_dir=build/infra/test_logs
times_out=build/infra/test_times.txt
times_ref=${TEST_TIMES:-scripts/test_times.txt}
jobs=${TEST_JOBS:-2}
top_jobs=${TOP_TEST_JOBS:-$jobs}
make_cmd=${TEST_MAKE:-make}
cov_data=${COV_DATA:-}

if [ $# -eq 0 ]; then
  echo "FAIL test: no test targets found"
  exit 1
fi

# Known failures: the target, then one failing check as an extended regular expression. A
# target may have several lines, one for each check that fails.
declare -A known known_checks
if [ -f "$known_list" ]; then
  while read -r name check; do
    case "$name" in "" | "#"*) continue ;; esac
    known[$name]=1
    [ -n "$check" ] && known_checks[$name]+="$check"$'\n'
  done <"$known_list"
fi

# A listed target fails as known only when its run ended with the test's own count of findings,
# printed one to a line as "FAIL check: <text>", and the text of every finding is one of the
# target's listed checks. Anything else fails make test: another finding, a crash or a time-out
# (no count), a build error or another FAIL line, or a simulator %Error. The findings that
# match no listed check are printed, and so are listed checks that did not fail.
known_failure() {
  local target=$1 log=$log_dir/$1.log
  local line text pattern regex expected="" findings=0 status=0 listed
  declare -A seen=()
  [ -f "$log" ] || { echo "  $target: no log"; return 1; }
  if grep -q '%Error' "$log"; then
    echo "  $target: the simulator reported an error"
    status=1
  fi
  while IFS= read -r line; do
    case "$line" in
      "FAIL check: "*)
        text=${line#FAIL check: }
        findings=$((findings + 1))
        listed=0
        while IFS= read -r pattern; do
          [ -n "$pattern" ] || continue
          regex="^($pattern)\$"
          if [[ $text =~ $regex ]]; then
            listed=1
            seen[$pattern]=1
          fi
        done <<<"${known_checks[$target]:-}"
        if [ "$listed" -eq 0 ]; then
          echo "  $target: not a listed check: $text"
          status=1
        fi
        ;;
      "FAIL $target") ;;
      "FAIL test-top-"*" findings)")
        if [ -n "$expected" ]; then
          echo "  $target: more than one count of findings"
          status=1
        fi
        expected=${line##* (}
        expected=${expected%% *}
        ;;
      *)
        echo "  $target: $line"
        status=1
        ;;
    esac
  done < <(grep -E '^FAIL' "$log")
  if [ -z "$expected" ]; then
    echo "  $target: the test did not end with its count of findings (crash, time-out or build error)"
    status=1
  elif [ "$expected" != "$findings" ] || [ "$findings" -eq 0 ]; then
    echo "  $target: $findings findings printed against a count of $expected"
    status=1
  fi
  while IFS= read -r pattern; do
    [ -z "$pattern" ] || [ -n "${seen[$pattern]:-}" ] || echo "  $target: the listed check did not fail: $pattern"
  done <<<"${known_checks[$target]:-}"
  return $status
}

# Expected CPU times: the committed list, then this tree's last run where there was one.
# CPU time ranks the runs, because a top-level test's wall time includes its wait for the
# shared build and the load of the machine.
declare -A expected
if [ -f "$times_ref" ]; then
  while read -r name _ cpu _; do
    case "$name" in "" | "#"*) continue ;; esac
    expected[$name]=${cpu%.*}
  done <"$times_ref"
fi
for file in "$log_dir"/*.time; do
  [ -f "$file" ] || continue
  name=$(basename "$file" .time)
  read -r _ user sys _ <"$file"
  [ -n "${sys:-}" ] || continue
  expected[$name]=$(awk -v u="$user" -v s="$sys" 'BEGIN { printf "%.0f", u + s }')
done

rm -rf "$log_dir"
mkdir -p "$log_dir"
started=$SECONDS

# Coverage builds write each run's data to a folder of its own, cleared first so that the
# report never merges an older run
if [ -n "$cov_data" ]; then
  rm -rf "$cov_data"
  for target in "$@"; do mkdir -p "$cov_data/$target"; done
fi

# Two queues, so that the top-level tests waiting for the shared build hold no place of a
# unit test. Each starts its longest runs first, so that no long run starts last, and a
# target with no time on record counts as the longest.
longest_first() {
  for target in "$@"; do
    printf '%s %s\n' "${expected[$target]:-99999}" "$target"
  done | sort -k1,1nr | cut -d' ' -f2
}
unit_targets=()
top_targets=()
for target in "$@"; do
  case "$target" in
    test-top-*) top_targets+=("$target") ;;
    *) unit_targets+=("$target") ;;
  esac
done

# The top-level build is shared by every top-level test, so it starts first,
# with all its jobs, while the unit tests build beside it.
TIMEFORMAT='%R %U %S'
export make_cmd log_dir cov_data TIMEFORMAT
case " $* " in
  *" test-top-"*)
    (
      { time $make_cmd --no-print-directory top-build >"$log_dir/top-build.log" 2>&1; } 2>"$log_dir/top-build.time"
      echo $? >"$log_dir/top-build.rc"
    ) &
    ;;
esac

# Run the targets, each with its own log, exit status and wall and CPU time
run_queue() {
  local slots=$1
  shift
  [ $# -gt 0 ] || return 0
  longest_first "$@" | xargs -P "$slots" -I{} bash -c '
    [ -z "$cov_data" ] || export MW_COV_DIR=$PWD/$cov_data/{}
    { time $make_cmd --no-print-directory {} >"$log_dir/{}.log" 2>&1; } 2>"$log_dir/{}.time"
    echo $? >"$log_dir/{}.rc"
    grep -E "^(PASS|FAIL)" "$log_dir/{}.log" || true
  '
}
run_queue "$jobs" "${unit_targets[@]}" &
run_queue "$top_jobs" "${top_targets[@]}" &

wait

# Summary, longest first: wall time and the CPU time of the target and its children
failed=0
summary=$log_dir/summary.txt
: >"$summary"
for target in top-build "$@"; do
  [ "$target" != top-build ] || [ -f "$log_dir/top-build.rc" ] || continue
  rc=$(cat "$log_dir/$target.rc" 2>/dev/null || echo 1)
  wall="?"
  cpu="?"
  if [ -f "$log_dir/$target.time" ]; then
    read -r real user sys _ <"$log_dir/$target.time"
    wall=$(printf '%.0f' "$real")
    cpu=$(awk -v u="$user" -v s="$sys" 'BEGIN { printf "%.0f", u + s }')
  fi
  if [ "$rc" -eq 0 ]; then
    result=PASS
    [ -n "${known[$target]:-}" ] && result="PASS (listed as a known failure)"
  elif [ -n "${known[$target]:-}" ] && known_failure "$target" >"$log_dir/$target.known"; then
    result=KNOWN-FAIL
    cat "$log_dir/$target.known"
  else
    result=FAIL
    [ -n "${known[$target]:-}" ] && result="FAIL (not the listed failure)"
    failed=$((failed + 1))
    echo "---- last lines of $log_dir/$target.log"
    tail -n 30 "$log_dir/$target.log"
    [ -z "${known[$target]:-}" ] || cat "$log_dir/$target.known"
  fi
  printf '%s\t%s\t%s\t%s\n' "$wall" "$cpu" "$target" "$result" >>"$summary"
done

echo
echo "Test summary, longest first (wall and CPU seconds)"
sort -t$'\t' -k1,1nr "$summary" | while IFS=$'\t' read -r wall cpu target result; do
  printf '  %-26s %-32s %5s s %5s s CPU\n' "$target" "$result" "$wall" "$cpu"
done
total_cpu=$(awk -F'\t' '$2 != "?" { sum += $2 } END { printf "%.0f", sum }' "$summary")
echo "  wall time $((SECONDS - started)) s, CPU time of all targets $total_cpu s"

# Times of this run, in the format of the committed list
{
  echo "# Generated by scripts/run_tests.sh: wall seconds and CPU seconds of each target of one make test"
  sort -t$'\t' -k1,1nr "$summary" | awk -F'\t' '$1 != "?" { print $3, $1, $2 }'
} >"$times_out"

for name in "${!known[@]}"; do
  case " $* " in *" $name "*) ;; *) echo "  $name is listed as a known failure but is not a test target" ;; esac
done

if [ "$failed" -ne 0 ]; then
  echo "FAIL test: $failed of $# targets failed"
  exit 1
fi
echo "PASS test: $# targets, none failed outside the known-failure list"
