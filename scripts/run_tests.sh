#!/usr/bin/env bash
# Run test targets, print a summary and fail on any failure not listed as known
set -u

known_list=${KNOWN_FAILURES:-dv/known_failures.txt}
log_dir=build/infra/test_logs
jobs=${TEST_JOBS:-2}
make_cmd=${TEST_MAKE:-make}

if [ $# -eq 0 ]; then
  echo "FAIL test: no test targets found"
  exit 1
fi

rm -rf "$log_dir"
mkdir -p "$log_dir"

# Known failures: target name first on each line, then the reason
declare -A known
if [ -f "$known_list" ]; then
  while read -r name _; do
    case "$name" in "" | "#"*) continue ;; esac
    known[$name]=1
  done <"$known_list"
fi

# The top-level build is shared by every top-level test, so it starts first,
# with all its jobs, while the unit tests build beside it.
export make_cmd log_dir
case " $* " in
  *" test-top-"*)
    (
      start=$(date +%s)
      $make_cmd --no-print-directory top-build >"$log_dir/top-build.log" 2>&1
      echo $? >"$log_dir/top-build.rc"
      echo $(($(date +%s) - start)) >"$log_dir/top-build.time"
    ) &
    ;;
esac

# Run the targets, each with its own log, exit status and time
printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c '
  start=$(date +%s)
  $make_cmd --no-print-directory {} >"$log_dir/{}.log" 2>&1
  echo $? >"$log_dir/{}.rc"
  echo $(( $(date +%s) - start )) >"$log_dir/{}.time"
  grep -E "^(PASS|FAIL)" "$log_dir/{}.log" || true
'

wait

failed=0
echo
echo "Test summary"
if [ -f "$log_dir/top-build.rc" ]; then
  printf '  %-24s %-32s %5s s\n' top-build "$([ "$(cat "$log_dir/top-build.rc")" -eq 0 ] && echo PASS || echo FAIL)" \
    "$(cat "$log_dir/top-build.time")"
fi
for target in "$@"; do
  rc=$(cat "$log_dir/$target.rc" 2>/dev/null || echo 1)
  seconds=$(cat "$log_dir/$target.time" 2>/dev/null || echo "?")
  if [ "$rc" -eq 0 ]; then
    result=PASS
    [ -n "${known[$target]:-}" ] && result="PASS (listed as a known failure)"
  elif [ -n "${known[$target]:-}" ]; then
    result=KNOWN-FAIL
  else
    result=FAIL
    failed=$((failed + 1))
    echo "---- last lines of $log_dir/$target.log"
    tail -n 30 "$log_dir/$target.log"
  fi
  printf '  %-24s %-32s %5s s\n' "$target" "$result" "$seconds"
done

for name in "${!known[@]}"; do
  case " $* " in *" $name "*) ;; *) echo "  $name is listed as a known failure but is not a test target" ;; esac
done

if [ "$failed" -ne 0 ]; then
  echo "FAIL test: $failed of $# targets failed"
  exit 1
fi
echo "PASS test: $# targets, none failed outside the known-failure list"
