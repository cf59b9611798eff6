#!/usr/bin/env bash
# =============================================================================
# run.sh
# Applies each mutant to a copy and runs its test
# =============================================================================
# Usage: dv/mutants/run.sh [unit or id ...]   (none: every row of the table)
#
# The build folder is MUTANT_BUILD (default build), which make mutants sets to
# its BUILD.
#
# Each row of dv/mutants/mutants.tsv is a deliberate test bug. It is applied to
# a copy of the tracked tree under build/mutants, never to the product, and the
# row's test command runs in that copy with COVERAGE=1, as make test runs in CI.
# A row whose disposition is "equivalent" gets an eqy proof against the product
# instead of a test, and a row whose disposition is "miter" gets the SymbiYosys
# proof dv/mutants/<module>_miter.sby of its mutated module, or of a module
# holding it, against the product's.
#
# The copies share the object cache build/objcache with make test, so a row
# compiles only the files that its mutation changed. Verilator groups the files
# of a model by its job count, so JOBS must be the same in both for this.
#
# Row results:
#   killed       the test failed on a check, an assertion or the cycle watchdog
#   survived     the test passed
#   waived       the test passed and the row carries a written waiver
#   proved       eqy or the miter proved the mutant equivalent to the product
#   unproved     eqy or the miter ended without a proof
#   timeout      the wall-clock limit ended the test, which is no kill
#   build-error  the copy did not build
#   no-result    the test ended without a failure or a result line
#   no-baseline  the same test command failed on an unmutated copy
#   line-gone    no line of the file holds the row's old text
# The run fails unless every baseline passes and every row is killed, waived
# or proved. A test command whose runs make test COVERAGE=1 passed on this
# tree, with the same arguments, needs no baseline of its own.
set -uo pipefail

table=dv/mutants/mutants.tsv
build=${MUTANT_BUILD:-build}
root=$build/mutants
limit=${MUTANT_TIMEOUT:-1200}
build_jobs=${MUTANT_BUILD_JOBS:-1}
jobs=${MUTANT_JOBS:-$(($(nproc) / build_jobs))}
[ "$jobs" -ge 1 ] || jobs=1
waiver_limit=2
selection=" $* "

# -----------------------------------------------------------------------------
# Tools and settings
# -----------------------------------------------------------------------------
for tool in git python3 make verilator timeout; do
  if ! command -v "$tool" >/dev/null; then
    echo "mutants: required tool $tool is missing" >&2
    exit 1
  fi
done
if grep -qP '\tequivalent$' "$table" && ! command -v eqy >/dev/null; then
  echo "mutants: the table has equivalence rows and eqy is missing" >&2
  exit 1
fi
if grep -qP '\tmiter$' "$table" && ! command -v sby >/dev/null; then
  echo "mutants: the table has miter rows and sby is missing" >&2
  exit 1
fi

export OBJCACHE_DIR="$(realpath -m "$build/objcache")"
export TMPDIR=/tmp
product=$PWD

mkdir -p "$root"
rm -rf "$root"/*.result "$root"/base-*
rows=$(python3 dv/mutants/mutate.py rows --table "$table") || exit 1

# -----------------------------------------------------------------------------
# Equivalence proof of one mutated file
# -----------------------------------------------------------------------------
# Every RTL file is read on both sides and the modules below the mutated one
# are black boxes, so eqy partitions only the mutated module.
prove() {
  local copy=$1 file=$2
  local top sources gold="" gate="" name
  top=$(basename "$file" .sv)
  sources=$(grep -vE '^[[:space:]]*(//|$)' rtl/dbs_top.f)
  for name in $sources; do
    gold+=" $product/$name"
    gate+=" $product/$copy/$name"
  done
  cat >"$copy/mutant.eqy" <<EOF
[gold]
read_slang --best-effort-hierarchy --top $top$gold
hierarchy -top $top
blackbox A:top %n
prep -top $top

[gate]
read_slang --best-effort-hierarchy --top $top$gate
hierarchy -top $top
blackbox A:top %n
prep -top $top

[strategy sat]
use sat
depth 5
EOF
  (cd "$copy" && timeout "$limit" eqy -f -j "$build_jobs" mutant.eqy)
}

# -----------------------------------------------------------------------------
# Miter proof of one mutated file
# -----------------------------------------------------------------------------
# The product's file and the mutated one, renamed to <module>_mutant, go to
# build/miter of the copy, where the harness reads both. Every task of the
# harness must end in PASS.
miter() {
  local copy=$1 file=$2
  local top harness tasks task status fail=0
  top=$(basename "$file" .sv)
  harness=dv/mutants/${top}_miter.sby
  if [ ! -f "$copy/$harness" ]; then
    echo "mutants: no miter harness $harness"
    return 1
  fi

  mkdir -p "$copy/build/miter"
  cp "$product/$file" "$copy/build/miter/$top.sv"
  sed -E "s/^module $top\$/module ${top}_mutant/" "$copy/$file" >"$copy/build/miter/${top}_mutant.sv"
  if [ "$(grep -cE "^module ${top}_mutant\$" "$copy/build/miter/${top}_mutant.sv")" -ne 1 ]; then
    echo "mutants: $file has no line that opens module $top"
    return 1
  fi

  (cd "$copy" && timeout "$limit" sby -f -j "$build_jobs" --prefix build/miter/proof "$harness") ||
    fail=1
  tasks=$(awk '/^\[tasks\]/ {t = 1; next} /^\[/ {t = 0} t && NF {print $1}' "$copy/$harness")
  for task in ${tasks:-.}; do
    if [ "$task" = . ]; then
      status=$(cut -d ' ' -f 1 "$copy/build/miter/proof/status" 2>/dev/null)
    else
      status=$(cut -d ' ' -f 1 "$copy/build/miter/proof_$task/status" 2>/dev/null)
    fi
    echo "miter: task $task ${status:-without status}"
    [ "$status" = PASS ] || fail=1
  done
  return "$fail"
}

# -----------------------------------------------------------------------------
# Test result of one mutant
# -----------------------------------------------------------------------------
# Build errors are told apart by the messages of Verilator's front end, the C++
# compiler and make, none of which a simulation prints.
classify() {
  local log=$1 status=$2
  if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
    echo timeout
  elif grep -qE "%Error: Exiting due to|: error:|No rule to make target|%Error: Cannot find" "$log"; then
    echo build-error
  elif [ "$status" -eq 0 ]; then
    echo survived
  elif grep -qE "Assertion failed|watchdog|^(FAIL|  FAIL)|[^0-9][1-9][0-9]* failed|ERROR" "$log"; then
    echo killed
  else
    echo no-result
  fi
}

# -----------------------------------------------------------------------------
# Copy and timed test
# -----------------------------------------------------------------------------
# A baseline or a row runs in its own copy, with its log, time and status files
# beside the copy.
copy_tree() {
  local copy=$1
  rm -rf "$copy" "$copy.time"
  mkdir -p "$copy"
  git ls-files -z | xargs -0 cp --parents -t "$copy"
}

# Prints the exit status of the test command. Its user and system seconds go
# to the time file.
run_test() {
  local copy=$1 test=$2 log=$3
  # shellcheck disable=SC2086
  {
    TIMEFORMAT='%U %S'
    time {
      timeout "$limit" make -C "$copy" $test COVERAGE=1 >"$log" 2>&1
      echo $? >"$copy.status"
    }
  } 2>"$copy.time"
  cat "$copy.status"
}

# -----------------------------------------------------------------------------
# Runs that make test passed
# -----------------------------------------------------------------------------
# Every unit bench and top-level run that make test passed with its default
# seed and arguments leaves a pass file in build/passed, holding its COVERAGE
# setting. It counts only when dv/scripts/fresh.sh lists it. A command with
# other arguments than make test's gets a baseline of its own.
fresh=$(dv/scripts/fresh.sh "$build"/passed/*)

passed_in_test() {
  local test=$1 name
  case "$test" in
    *_ARGS=* | *_SEED=*) return 1 ;;
    test-sched | test-mem) name=${test#test-} ;;
    test-common-*) name=common_${test#test-common-} ;;
    "test-sort SORT_GROUPS="*) name=sort_g${test#*=} ;;
    "test-code CODE_TESTS="*) name=code_${test#*=} ;;
    "test-top TB_TESTS="*" TB_TESTS_TWO=")
      name=${test#*TB_TESTS=}
      name=top_${name%% *}
      ;;
    *) return 1 ;;
  esac
  grep -qxF "$build/passed/$name" <<<"$fresh"
}

# -----------------------------------------------------------------------------
# Baseline of one test command
# -----------------------------------------------------------------------------
# Every test command first runs on an unmutated copy, unless make test passed
# it. A row counts as killed only when the same command passed there.
base_key() {
  md5sum <<<"$1" | cut -c1-12
}

run_base() {
  local test=$1
  local key copy status result start wall cpu
  key=$(base_key "$test")
  copy="$root/base-$key"

  if passed_in_test "$test"; then
    printf '%s\t%s\t%s\t%s\t%s\t%s\n' "base-$key" 0 base-passed 0 0 "$test" >"$copy.result"
    printf '%-4s %-12s %10s %5s s wall %5s s CPU  %s\n' base "in make test" "" 0 0 "$test"
    return
  fi
  start=$(date +%s)
  copy_tree "$copy"
  status=$(run_test "$copy" "$test" "$copy.log")
  result=passed
  [ "$status" -eq 0 ] || result=failed
  wall=$(($(date +%s) - start))
  cpu=$(awk '{printf "%.0f", $1 + $2}' "$copy.time" 2>/dev/null)
  rm -rf "$copy"
  printf '%s\t%s\t%s\t%s\t%s\t%s\n' "base-$key" 0 "base-$result" "$wall" "${cpu:-0}" "$test" \
    >"$copy.result"
  printf '%-4s %-12s %10s %5s s wall %5s s CPU  %s\n' base "$result" "" "$wall" "${cpu:-0}" "$test"
}

# -----------------------------------------------------------------------------
# One mutant
# -----------------------------------------------------------------------------
run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6 disposition=$7
  local copy="$root/$id" log="$root/$id.log"
  local used result status start wall cpu

  start=$(date +%s)
  copy_tree "$copy"
  used=$(python3 dv/mutants/mutate.py apply "$copy" "$file" "$line" "$old" "$new")

  if [ "${used:-0}" -eq 0 ]; then
    echo "no line of $file holds: $old" >"$log"
    result=line-gone
  elif [ "$disposition" != equivalent ] && [ "$disposition" != miter ] &&
    ! grep -q $'\tbase-passed\t' "$root/base-$(base_key "$test").result" 2>/dev/null; then
    echo "the test command failed on the unmutated copy: $test" >"$log"
    result=no-baseline
  elif [ "$disposition" = equivalent ]; then
    { TIMEFORMAT='%U %S'; time prove "$copy" "$file" >"$log" 2>&1; } 2>"$copy.time"
    if grep -q "DONE (PASS" "$log"; then
      result=proved
    else
      result=unproved
    fi
  elif [ "$disposition" = miter ]; then
    result=unproved
    { TIMEFORMAT='%U %S'; time miter "$copy" "$file" >"$log" 2>&1; } 2>"$copy.time" && result=proved
  else
    status=$(run_test "$copy" "$test" "$log")
    result=$(classify "$log" "$status")
    if [ "$result" = survived ] && [ "${disposition%%:*}" = waived ]; then
      result=waived
    fi
  fi

  wall=$(($(date +%s) - start))
  cpu=$(awk '{printf "%.0f", $1 + $2}' "$copy.time" 2>/dev/null)
  rm -rf "$copy/build"
  printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$used" "$result" "$wall" "${cpu:-0}" "$test" \
    >"$copy.result"
  printf '%-4s %-12s line %-5s %5s s wall %5s s CPU  %s\n' "$id" "$result" "$used" "$wall" \
    "${cpu:-0}" "$test"
  if [ "$used" -ne 0 ] && [ "$used" -ne "$line" ]; then
    echo "$id: the line moved from $line to $used, see dv/mutants/mutate.py relocate"
  fi
}

# -----------------------------------------------------------------------------
# All selected rows, a few at a time
# -----------------------------------------------------------------------------
# The baselines run first, one per testbench build ahead of the others, so
# that every later build finds the objects it shares in the cache.
campaign_start=$(date +%s)
selected=0
waivers=0
rows_selected=""
base_first=""
base_rest=""
declare -A builds
declare -A commands
while IFS=$'\t' read -r id unit file line kind operator old new test disposition; do
  if [ "$selection" != "  " ] && [[ "$selection" != *" $unit "* ]] &&
    [[ "$selection" != *" $id "* ]]; then
    continue
  fi
  selected=$((selected + 1))
  case "$disposition" in
    waived:*) waivers=$((waivers + 1)) ;;
    - | equivalent | miter) ;;
    *)
      echo "mutants: $id has an unknown disposition: $disposition" >&2
      exit 1
      ;;
  esac
  rows_selected+="$id"$'\t'"$file"$'\t'"$line"$'\t'"$old"$'\t'"$new"$'\t'"$test"$'\t'"$disposition"$'\n'
  if [ "$disposition" != equivalent ] && [ "$disposition" != miter ] &&
    [ -z "${commands[$test]:-}" ]; then
    commands[$test]=1
    bench=$(sed -E 's/ [A-Z_]+_ARGS=[^ ]*//g' <<<"$test")
    if [ -z "${builds[$bench]:-}" ]; then
      builds[$bench]=1
      base_first+="$test"$'\n'
    else
      base_rest+="$test"$'\n'
    fi
  fi
done <<<"$rows"

for phase in "$base_first" "$base_rest"; do
  while read -r test; do
    [ -n "$test" ] || continue
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
      wait -n
    done
    run_base "$test" &
  done <<<"$phase"
  wait
done

while IFS=$'\t' read -r id file line old new test disposition; do
  [ -n "$id" ] || continue
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  run_one "$id" "$file" "$line" "$old" "$new" "$test" "$disposition" &
done <<<"$rows_selected"
wait

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
results=$(cat "$root"/*.result 2>/dev/null | grep -v "^base-")
bases=$(cat "$root"/base-*.result 2>/dev/null)
count() { grep -cP "^\S+\t\S+\t$1\t" <<<"$results"; }
done_rows=$(grep -c . <<<"$results")
wall=$(($(date +%s) - campaign_start))
cpu=$(awk -F'\t' '{sum += $5} END {print sum + 0}' <<<"$results"$'\n'"$bases")

echo "mutants: $(count killed) killed, $(count proved) proved, $(count waived) waived," \
  "$(count survived) survived, $(count timeout) timed out, $(count build-error) build errors," \
  "$(count no-result) without result, $(count no-baseline) without a passing baseline," \
  "$(count unproved) unproved, $(count line-gone) lines gone"
printf 'mutants: %d rows and %d baselines in %d s wall, %d s CPU (%.1f CPU-minutes), %d at once\n' \
  "$done_rows" "$(grep -c . <<<"$bases")" "$wall" "$cpu" "$(awk "BEGIN {print $cpu / 60}")" "$jobs"

failing=$(awk -F'\t' '$3 !~ /^(killed|proved|waived)$/ {print $1 " " $3}' <<<"$results")
fail=0
if grep -q $'\tbase-failed\t' <<<"$bases"; then
  echo "mutants: test commands that failed on the unmutated copy:"
  awk -F'\t' '$3 == "base-failed" {print "  " $6}' <<<"$bases"
  fail=1
fi
if [ "$done_rows" -ne "$selected" ] || [ "$selected" -eq 0 ]; then
  echo "mutants: $selected rows selected, $done_rows results"
  fail=1
fi
if [ "$waivers" -gt "$waiver_limit" ]; then
  echo "mutants: $waivers waivers, at most $waiver_limit allowed"
  fail=1
fi
if [ -n "$failing" ]; then
  echo "mutants: failing rows:" $failing
  fail=1
fi
exit "$fail"
