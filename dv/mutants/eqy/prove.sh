#!/usr/bin/env bash
# ============================================================================
# prove.sh : equivalence proofs of the mutant rows marked equivalent
# ============================================================================

set -euo pipefail

table=dv/mutants/mutants.tsv
out=${BUILD:-build}/mutants/eqy
jobs=${JOBS:-$(nproc)}
limit=${EQY_TIMEOUT:-3600}

proofs=${*:-$(ls dv/mutants/eqy/*.eqy)}
mkdir -p "$out"
status=0

for proof in $proofs; do
  # M26_max.eqy is a further proof of row M26
  id=$(basename "$proof" .eqy)
  row=$(awk -F'\t' -v id="${id%%_*}" '!/^#/ && $1 == id' "$table")
  [ -n "$row" ] || { echo "  $id  FAIL  no row in $table"; status=1; continue; }
  IFS=$'\t' read -r _ _ file line _ _ _ _ old new <<< "$row"

  # Gold is rtl/ as it stands, gate the same with the row's line replaced
  dir=$out/$id
  rm -rf "$dir"
  mkdir -p "$dir/gold" "$dir/gate"
  cp -r rtl "$dir/gold/"
  cp -r rtl "$dir/gate/"
  if ! OLD=$old NEW=$new LINE=$line awk '
      FNR == NR { if ($0 == ENVIRON["OLD"]) { seen++; only = FNR } next }
      FNR == ENVIRON["LINE"] + 0 && $0 == ENVIRON["OLD"] { target = FNR }
      { lines[FNR] = $0 }
      END {
        if (!target && seen == 1) target = only
        if (!target) exit 1
        for (i = 1; i <= FNR; i++) print (i == target ? ENVIRON["NEW"] : lines[i])
      }' "$file" "$file" > "$dir/gate/$file"; then
    echo "  $id  FAIL  line gone from $file"
    status=1
    continue
  fi

  cp "$proof" "$dir/$id.eqy"
  for source in dv/mutants/eqy/"${id%%_*}"_*.sv; do
    [ -f "$source" ] && cp "$source" "$dir/"
  done
  start=$(date +%s)
  rc=0
  (cd "$dir" && timeout -k 10 "$limit" eqy -f -j "$jobs" "$id.eqy" > eqy.log 2>&1) || rc=$?
  seconds=$(( $(date +%s) - start ))
  if [ $rc -eq 0 ] && grep -q 'DONE (PASS' "$dir/eqy.log"; then
    printf '  %-4s PASS  %5s s\n' "$id" "$seconds"
  else
    printf '  %-4s FAIL  %5s s  exit %s, see %s/eqy.log\n' "$id" "$seconds" "$rc" "$dir"
    status=1
  fi
done

[ $status -eq 0 ] && echo "mutant proofs: all equivalent" || echo "mutant proofs: FAILED"
exit $status
