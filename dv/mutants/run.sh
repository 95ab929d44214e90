#!/usr/bin/env bash
# ============================================================================
# run.sh : plant each mutant in a copy and run its test
# ============================================================================

set -euo pipefail

table=dv/mutants/mutants.tsv
units=dv/mutants/units.list
build=${BUILD:-build}
out=$build/mutants
jobs=${JOBS:-$(nproc)}
unset MAKEFLAGS MAKELEVEL MFLAGS

[ -s "$table" ] || { echo "mutants: $table is missing or empty"; exit 1; }
[ -f "$units" ] || { echo "mutants: $units is missing"; exit 1; }
mkdir -p "$out"

# ============================================================================
# Rows of enabled units
# ============================================================================

# ROWS, if set, names the rows to run (M33 M34, or M33-M42).
names=$(awk '!/^#/' "$units" | xargs echo)
enabled=" $names "
picked=" $(printf '%s\n' ${ROWS:-} | awk -F- '
  NF == 2 { for (i = substr($1, 2) + 0; i <= substr($2, 2) + 0; i++) printf "M%02d ", i; next }
  NF == 1 { printf "%s ", $0 }') "
rows=$(awk -F'\t' -v enabled="$enabled" -v picked="$picked" '
  !/^#/ && NF && index(enabled, " " $2 " ") && (picked == "  " || index(picked, " " $1 " "))' "$table")
total=$(awk '!/^#/ && NF' "$table" | wc -l)
count=$(printf '%s' "$rows" | awk 'NF' | wc -l)
echo "mutants: $count of $total rows belong to enabled units (${names:-none})${ROWS:+ and to ROWS}"
[ "$count" -gt 0 ] || { echo "mutants: 0 killed, 0 survived, 0 run"; exit 0; }

missing=$(printf '%s\n' "$rows" | awk -F'\t' '$7 == "-" { print $1 }' | xargs echo)
[ -z "$missing" ] || { echo "mutants: rows without a test: $missing"; exit 1; }

# ============================================================================
# Baseline
# ============================================================================

# Every named test must pass on the unchanged RTL, or any fault would look
# killed. Its run time sets the wall-clock limit of the mutant runs, three
# times the baseline and at least 600 s. A mutant that stalls the design runs
# until the testbench watchdog, which on a loaded host took longer than three
# baselines. The rows of a test that fails here are not run, and the other
# rows still are. BASELINE names folders of results from this tree's RTL
# (make ci passes those of make coverage and make test-rest, run just
# before), so that a test already run is not run again.
tests=$(printf '%s\n' "$rows" | cut -f7 | sort -u)
found() {
  local folder
  for folder in ${BASELINE:-}; do
    [ -f "$folder/$1.result" ] && { echo "$folder/$1.result"; return; }
  done
}
results=$(for test in $tests; do [ -n "$(found "$test")" ] || echo "$build/test/$test.result"; done)
[ -z "$results" ] || make --no-print-directory -k -j"$jobs" BUILD="$build" $results || true
: > "$out/limits.tmp"
for test in $tests; do
  verdict="no result"
  seconds=0
  result=$(found "$test")
  result=${result:-$build/test/$test.result}
  [ -f "$result" ] && IFS='|' read -r verdict seconds _ < "$result"
  if [ "$verdict" != pass ]; then
    echo "mutants: $test fails on the unchanged RTL ($verdict), its rows are not run"
    echo "$test -" >> "$out/limits.tmp"
  else
    limit=$((seconds * 3 + 60))
    [ $limit -ge 600 ] || limit=600
    echo "$test $limit" >> "$out/limits.tmp"
  fi
done
mv "$out/limits.tmp" "$out/limits"

# ============================================================================
# Mutant runs
# ============================================================================

run_one() {
  local id unit file line class operator test status old new dir verdict limit found where
  verdict=""
  IFS=$'\t' read -r id unit file line class operator test status old new <<< "$1"
  dir=$out/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl dv tools Makefile "$dir"/
  [ -d include ] && cp -r include "$dir"/

  if ! OLD=$old NEW=$new LINE=$line FOUND=$dir/found awk '
      FNR == NR { if ($0 == ENVIRON["OLD"]) { seen++; only = FNR } next }
      FNR == ENVIRON["LINE"] + 0 && $0 == ENVIRON["OLD"] { target = FNR }
      { lines[FNR] = $0 }
      END {
        if (!target && seen == 1) target = only
        if (!target) exit 1
        for (i = 1; i <= FNR; i++) print (i == target ? ENVIRON["NEW"] : lines[i])
        print target > ENVIRON["FOUND"]
      }' "$file" "$file" > "$dir/$file.tmp"; then
    verdict="line gone"
    found=-
  else
    found=$(cat "$dir/found")
    mv "$dir/$file.tmp" "$dir/$file"
    limit=$(awk -v test="$test" '$1 == test { print $2 }' "$out/limits")
  fi
  if [ "$verdict" = "line gone" ]; then
    :
  elif [ "$limit" = - ]; then
    verdict="no baseline"
  else
    make -C "$dir" --no-print-directory TEST_TIMEOUT="$limit" TEST_PLUSARGS=+stop_on_fail "build/test/$test.result" > "$dir/make.log" 2>&1 || true
    if [ ! -f "$dir/build/test/$test.result" ]; then
      verdict="no result"
    else
      IFS='|' read -r verdict _ < "$dir/build/test/$test.result"
    fi
    case $verdict in
      pass) verdict=survived ;;
      "build error" | timeout | "no result") ;;
      *) verdict=killed ;;
    esac
  fi
  printf '%s\t%s\t%s\n' "$id" "$verdict" "$status" > "$dir/verdict"
  # A row whose text moved is planted at its one match, shown after the arrow
  if [ "$found" = "$line" ] || [ "$found" = - ]; then where=$line; else where="$line->$found"; fi
  printf '  %-4s %-11s %-16s %s:%s %s\n' "$id" "$verdict" "$operator" "$file" "$where" "$test"
}
export -f run_one
export out

printf '%s\n' "$rows" | tr '\n' '\0' | xargs -0 -P "$jobs" -I{} bash -c 'run_one "$1"' _ {}

# ============================================================================
# Summary
# ============================================================================

# With RECORD=1 the verdicts go into the status column, except on rows that
# are waived or proved equivalent.
if [ "${RECORD:-0}" = 1 ]; then
  printf '%s\n' "$rows" | cut -f1 | while read -r id; do cat "$out/$id/verdict"; done > "$out/verdicts"
  awk -F'\t' -v OFS='\t' '
    FNR == NR { verdict[$1] = $2; next }
    !/^#/ && ($1 in verdict) && $8 !~ /^(waived|equivalent)/ && verdict[$1] ~ /^(killed|survived)$/ {
      $8 = verdict[$1]
    }
    { print }' "$out/verdicts" "$table" > "$out/table.tmp"
  mv "$out/table.tmp" "$table"
fi

# A survivor fails the run unless its row is waived (at most two) or proved
# equivalent. A build error, a timeout or a lost line is never a kill.
printf '%s\n' "$rows" | cut -f1 | while read -r id; do cat "$out/$id/verdict"; done |
  awk -F'\t' '
    $2 == "killed" { killed++; next }
    $2 == "survived" && $3 ~ /^waived/ { waived++; next }
    $2 == "survived" && $3 ~ /^equivalent/ { equivalent++; next }
    $2 == "survived" { survived++; bad = bad " " $1; next }
    { other++; bad = bad " " $1 "(" $2 ")" }
    END {
      printf "mutants: %d killed, %d survived, %d waived, %d equivalent, %d not run\n",
        killed, survived, waived, equivalent, other
      if (bad) print "mutants: to act on:" bad
      if (waived > 2) print "mutants: more than two rows are waived"
      exit (bad != "" || waived > 2)
    }'
