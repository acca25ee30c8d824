#!/usr/bin/env bash
# ============================================================================
# run.sh : runs table mutants on copies of the design
# ============================================================================

set -uo pipefail
cd "$(dirname "$0")/../.."

BUILD=${BUILD:-build}
out=$BUILD/mutants
table=dv/mutants/table.md
jobs=${MUTANT_JOBS:-3}
limit=${MUTANT_TIMEOUT:-1800}

# table rows as tab-separated id, unit, location, old, new, test, result
rows() {
  sed -n 's/\\|/\x01/g; /^| *[0-9]* | [a-z_]* | rtl\//p' "$table" | awk -F'|' -v OFS='\t' '{
    for (i = 2; i <= 9; i++) { gsub(/^ *`?|`? *$/, "", $i); gsub(/\x01/, "|", $i) }
    print $2, $3, $4, $6, $7, $8, $9 }'
}

# copy of rtl, dv, lint and Makefile under one folder
copy_tree() {
  rm -rf "$1" && mkdir -p "$1" && cp -r rtl dv lint Makefile "$1/"
}

# one unit test in a copy: prints result and evidence
run_test() {
  local src=$1 unit=$2 log=$1/make.log rc
  timeout "$limit" make -C "$src" --no-print-directory test-"$unit" BUILD=build JOBS=1 \
    > "$log" 2>&1
  rc=$?
  local run=$src/build/test/$unit/run.log
  if [ $rc -eq 124 ]; then
    echo "timeout	wall clock past ${limit}s"
  elif [ ! -x "$src/build/test/$unit/obj/Vtb_mme_$unit" ]; then
    echo "no-build	$(grep -m1 '%Error' "$src/build/test/$unit/build.log" 2>/dev/null)"
  elif [ $rc -eq 0 ]; then
    echo "survived	$(grep -m1 '^PASS' "$run")"
  else
    echo "killed	$(grep -m1 -E '^FAIL|%Error|%Fatal|[Ww]atchdog|[Aa]ssertion' "$run" ||
      echo "make exit $rc")"
  fi
  rm -rf "$src/build/test/$unit/obj"
}

# one mutant: copy, check the old text, apply, run
run_row() {
  local id unit location old new test result
  IFS=$'\t' read -r id unit location old new test result < <(rows | awk -F'\t' -v id="$1" '$1 == id') ||
    return 1
  local dir=$out/$id file=${location%:*} line=${location##*:} at
  mkdir -p "$dir"
  if ! grep -q "	pass	" "$out/base-$unit/result" 2>/dev/null; then
    printf '%s\t%s\tnot-run\ttest-%s fails without a mutant\n' "$id" "$unit" "$unit" > "$dir/result"
    return
  fi
  copy_tree "$dir/src"

  # The old text is looked up by content, so a row survives lines moving
  # elsewhere in its file.
  at=$(OLD=$old awk -v want="$line" '
    { s = $0; sub(/\/\/.*/, "", s); gsub(/^[ \t]+|[ \t]+$/, "", s) }
    s == ENVIRON["OLD"] { hits++; last = FNR; if (FNR == want) here = FNR }
    END { print here ? here : (hits == 1 ? last : 0) }' "$file" 2>/dev/null)
  if [ "${at:-0}" -eq 0 ]; then
    printf '%s\t%s\tno-build\told text not found at %s\n' "$id" "$unit" "$location" > "$dir/result"
    return
  fi
  NEW=$new awk -v at="$at" 'FNR == at { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] }
    { print }' "$file" > "$dir/src/$file"
  if [ "$(diff "$file" "$dir/src/$file" | grep -c '^[<>]')" -ne 2 ]; then
    printf '%s\t%s\tno-build\tchange is not one line\n' "$id" "$unit" > "$dir/result"
    return
  fi
  local moved=""
  [ "$at" -eq "$line" ] || moved=" (line now $at)"
  printf '%s\t%s\t%s%s\n' "$id" "$unit" "$(run_test "$dir/src" "${test#test-}")" "$moved" > "$dir/result"
}

# unmutated test of one unit
run_base() {
  local dir=$out/base-$1
  copy_tree "$dir/src"
  printf 'base\t%s\t%s\n' "$1" "$(run_test "$dir/src" "$1" | sed 's/^survived/pass/; s/^killed/fail/')" \
    > "$dir/result"
}

case ${1:-} in
  --row)  run_row "$2"; exit ;;
  --base) run_base "$2"; exit ;;
esac

# ============================================================================
# Selection, base runs and mutant runs
# ============================================================================

mkdir -p "$out"
ids=$(rows | awk -F'\t' -v pick=" $* " \
  'pick == "  " || index(pick, " " $1 " ") || index(pick, " " $2 " ") { print $1 }')
[ -n "$ids" ] || { echo "FAIL mutants: no rows selected"; exit 1; }
units=$(rows | awk -F'\t' -v ids=" $(echo $ids) " 'index(ids, " " $1 " ") { print $2 }' | sort -u)

echo "$units" | xargs -P "$jobs" -I{} "$0" --base {}
echo "$ids" | xargs -P "$jobs" -I{} "$0" --row {}

# ============================================================================
# Results
# ============================================================================

# A survivor listed in the table as equivalent or waived is expected; any
# other row that is not killed fails the run, and so does a failing base test.
{
  for unit in $units; do cat "$out/base-$unit/result" 2>/dev/null || printf 'base\t%s\tmissing\n' "$unit"; done
  for id in $ids; do cat "$out/$id/result" 2>/dev/null || printf '%s\t?\tmissing\n' "$id"; done
} | awk -F'\t' '{ printf "%-5s %-9s %-9s %s\n", $1, $2, $3, $4 }' > "$out/results.txt"
cat "$out/results.txt"

status=0
while read -r id unit result _; do
  expected=$(rows | awk -F'\t' -v id="$id" '$1 == id { print $7 }')
  if [ "$id" = base ] && [ "$result" != pass ]; then
    echo "FAIL mutants: test-$unit fails without a mutant"; status=1
  elif [ "$id" != base ] && [ "$result" != killed ] && [[ ! $expected =~ ^(equivalent|waived) ]]; then
    echo "FAIL mutants: row $id $result"; status=1
  fi
done < "$out/results.txt"
killed=$(awk '$1 != "base" && $3 == "killed"' "$out/results.txt" | wc -l)
echo "mutants: $killed of $(echo $ids | wc -w) killed"
[ $status -eq 0 ] && echo "PASS mutants" || echo "FAIL mutants"
exit $status
