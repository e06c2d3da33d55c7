#!/usr/bin/env bash
# Run mutant rows, each planted alone in a copy of the tree, and summarize
#
# usage: scripts/mutants/run.sh [--table FILE] [--work DIR] [--jobs N] [--timeout S]
#                               [--units "UNIT..."] [--ids "ID..."] [--keep]
#                               [--baseline-from LOGDIR]
# Fails unless every selected row is killed or waived, and when a unit's own
# test fails without a fault (the baseline), since its kills would mean nothing.
# With --baseline-from, a unit whose test passed in that make test log folder
# (LOGDIR/test-UNIT.rc is 0) takes that run as its baseline.
set -u

cd "$(dirname "$0")/../.."
tool="python3 scripts/mutants/mutants.py"
table=dv/mutants/table.tsv
waived=dv/mutants/waived.tsv
work=build/mutants
jobs=4
units=""
ids=""
baseline_from=""

while [ $# -gt 0 ]; do
  case "$1" in
    --table) table=$2; shift 2 ;;
    --waived) waived=$2; shift 2 ;;
    --work) work=$2; shift 2 ;;
    --jobs) jobs=$2; shift 2 ;;
    --timeout) export MUTANT_TIMEOUT=$2; shift 2 ;;
    --units) units=$2; shift 2 ;;
    --ids) ids=$2; shift 2 ;;
    --keep) export MUTANT_KEEP=1; shift ;;
    --baseline-from) baseline_from=$2; shift 2 ;;
    *) echo "run.sh: unknown option $1" >&2; exit 2 ;;
  esac
done

if [ ! -f "$table" ]; then
  echo "FAIL mutants: no mutant table $table"
  exit 1
fi

# Waivers: at most two, each with a reason
declare -A waiver=()
if [ -f "$waived" ]; then
  while IFS=$'\t' read -r id reason; do
    case "$id" in "" | "#"*) continue ;; esac
    if [ -z "${reason// /}" ]; then
      echo "FAIL mutants: waiver of row $id has no reason"
      exit 1
    fi
    waiver[$id]=$reason
  done <"$waived"
fi
# Rows proved equivalent, each with its proof: they are neither kills nor waivers
declare -A equivalent=()
if [ -f dv/mutants/equivalent.tsv ]; then
  while IFS=$'\t' read -r id proof; do
    case "$id" in "" | "#"*) continue ;; esac
    if [ -z "${proof// /}" ]; then
      echo "FAIL mutants: equivalence of row $id names no proof"
      exit 1
    fi
    equivalent[$id]=$proof
  done <dv/mutants/equivalent.tsv
fi
if [ ${#waiver[@]} -gt 2 ]; then
  echo "FAIL mutants: ${#waiver[@]} waivers in $waived, at most two are allowed"
  exit 1
fi

# Selected rows
select_args=()
[ -z "$units" ] || select_args+=(--units $units)
[ -z "$ids" ] || select_args+=(--ids $ids)
mkdir -p "$work"
$tool select "$table" "${select_args[@]}" >"$work/selected.tsv" || exit 1
if [ ! -s "$work/selected.tsv" ]; then
  echo "FAIL mutants: no rows of ${units:-any unit}${ids:+ with ids $ids} in $table"
  exit 1
fi
run_units=$(cut -f2 "$work/selected.tsv" | sort -u)

# Baselines: each unit's test in an unmodified copy, or its pass in make test
declare -A base_ok=()
base_units=""
for unit in $run_units; do
  rc_file=$baseline_from/test-$unit.rc
  if [ -n "$baseline_from" ] && [ -f "$rc_file" ] && [ "$(cat "$rc_file")" = 0 ]; then
    base_ok[$unit]=1
  else
    base_units="$base_units $unit"
  fi
done
[ -z "$baseline_from" ] || echo "Baselines taken from $baseline_from: $(echo ${!base_ok[@]})"
echo "Baselines: $(echo $base_units)"
for unit in $base_units; do
  printf 'base-%s\t%s\n' "$unit" "$unit"
done | xargs -r -P "$jobs" -L 1 scripts/mutants/run_one.sh "$table" "$work"

for unit in $base_units; do
  status=$(cut -f1 "$work/base-$unit/result" 2>/dev/null)
  [ "$status" = survived ] && base_ok[$unit]=1
done

# Mutants of units whose baseline passes
echo "Mutants: $(wc -l <"$work/selected.tsv") rows"
while IFS=$'\t' read -r id unit; do
  [ -n "${base_ok[$unit]:-}" ] && printf '%s\t%s\n' "$id" "$unit"
done <"$work/selected.tsv" | xargs -P "$jobs" -L 1 scripts/mutants/run_one.sh "$table" "$work"

# Results table and summary
results=$work/results.tsv
printf 'id\tunit\tfile\tline\tclass\toperator\tstatus\tdetail\tseconds\n' >"$results"
declare -A count=()
bad=0
while IFS=$'\t' read -r id unit; do
  if [ -z "${base_ok[$unit]:-}" ]; then
    status=not-run
    detail="test-$unit fails without a fault"
    seconds=0
  else
    IFS=$'\t' read -r status detail seconds <"$work/$id/result"
  fi
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$($tool field "$table" "$id" file)" \
    "$($tool field "$table" "$id" line)" "$($tool field "$table" "$id" class)" \
    "$($tool field "$table" "$id" operator)" "$status" "$detail" "$seconds" >>"$results"
  count[$status]=$((${count[$status]:-0} + 1))
  if [ "$status" != killed ]; then
    if [ "$status" = survived ] && [ -n "${equivalent[$id]:-}" ]; then
      echo "  row $id survived, proved equivalent: ${equivalent[$id]}"
    elif [ -n "${waiver[$id]:-}" ]; then
      echo "  row $id $status, waived: ${waiver[$id]}"
    else
      echo "  row $id $status: $detail"
      bad=$((bad + 1))
    fi
  fi
done <"$work/selected.tsv"

echo
echo "Mutant summary ($results)"
for status in killed survived no-build line-gone timeout crash error not-run; do
  [ -z "${count[$status]:-}" ] || printf '  %-10s %3d\n' "$status" "${count[$status]}"
done
for unit in $run_units; do
  [ -n "${base_ok[$unit]:-}" ] || echo "  baseline of $unit failed, see $work/base-$unit/log"
done
total=$(wc -l <"$work/selected.tsv")
if [ "$bad" -ne 0 ]; then
  echo "FAIL mutants: $bad of $total rows neither killed nor waived"
  exit 1
fi
echo "PASS mutants: $total rows, ${count[killed]:-0} killed"
