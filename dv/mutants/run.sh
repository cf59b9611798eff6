#!/usr/bin/env bash
# =============================================================================
# run.sh
# Applies each mutant to a copy and runs its test
# =============================================================================
# Usage: dv/mutants/run.sh [unit ...]   (no unit: every row of the table)
# Each row is a deliberate test bug. It is applied to a copy of the tracked
# tree under build/mutants, never to the product. A row is killed when its test
# reports a failure, an assertion or the cycle watchdog. A build error or a
# wall-clock time-out is not a kill, and a row that does not build leaves the
# table.
set -uo pipefail

table=dv/mutants/mutants.tsv
root=build/mutants
limit=${MUTANT_TIMEOUT:-1200}
jobs=${MUTANT_JOBS:-4}
units=" $* "
mkdir -p "$root"

# -----------------------------------------------------------------------------
# One mutant
# -----------------------------------------------------------------------------
run_one() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  local copy="$root/$id" result status log

  rm -rf "$copy"
  mkdir -p "$copy"
  git ls-files -z | xargs -0 cp --parents -t "$copy"

  if ! python3 - "$copy/$file" "$line" "$old" "$new" <<'EOF'; then
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
if old not in lines[number - 1]:
    sys.exit(1)
lines[number - 1] = lines[number - 1].replace(old, new, 1)
open(path, "w").write("\n".join(lines))
EOF
    result="line-gone"
  else
    log="$copy/test.log"
    # shellcheck disable=SC2086
    timeout "$limit" make -C "$copy" $test >"$log" 2>&1
    status=$?
    if grep -qE "%Error: Exiting due to|: error:|No rule to make target" "$log"; then
      result="build-error"
    elif grep -qE "Assertion failed|watchdog|[1-9][0-9]* failed|^FAIL " "$log"; then
      result="killed"
    elif [ "$status" -eq 124 ]; then
      result="timeout"
    elif [ "$status" -ne 0 ] && ! grep -qE "[0-9]+ passed, [0-9]+ failed|^PASS " "$log"; then
      result="build-error"
    elif [ "$status" -ne 0 ]; then
      result="killed"
    else
      result="survived"
    fi
    rm -rf "$copy/build"
  fi
  printf '%s\t%s\t%s\t%s\n' "$id" "$unit" "$test" "$result" >"$root/$id.result"
  printf '%s\t%s\t%s\t%s\n' "$id" "$unit" "$test" "$result"
}

# -----------------------------------------------------------------------------
# All selected rows, a few at a time
# -----------------------------------------------------------------------------
rm -f "$root"/*.result
while IFS=$'\t' read -r id unit file line kind operator old new test; do
  case "$id" in id | "#"* | "") continue ;; esac
  if [ "$units" != "  " ] && [[ "$units" != *" $unit "* ]]; then
    continue
  fi
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  run_one "$id" "$unit" "$file" "$line" "$old" "$new" "$test" &
done <"$table"
wait

killed=$(cat "$root"/*.result 2>/dev/null | grep -c $'\tkilled$')
survived=$(cat "$root"/*.result 2>/dev/null | grep -c $'\tsurvived$')
other=$(cat "$root"/*.result 2>/dev/null | grep -vcE $'\t(killed|survived)$')
echo "mutants: $killed killed, $survived survived, $other not run (build error, time-out or line gone)"

# Survivors and rows that did not run are listed in doc/known_issues.rst. The
# run fails only when no row could be run at all.
[ "$((killed + survived))" -gt 0 ]
