#!/usr/bin/env bash
# ============================================================================
# run.sh : runs table mutants on copies of the design
# ============================================================================

set -uo pipefail
cd "$(dirname "$0")/../.."

BUILD=${BUILD:-build}
out=$BUILD/mutants
table=dv/mutants/table.md
jobs=${MUTANT_JOBS:-$(nproc)}
limit=${MUTANT_TIMEOUT:-900}
max_waived=2
TIMEFORMAT='%R %U %S'

# table rows as tab-separated id, unit, location, old, new, test, result
rows() {
  sed -n 's/\\|/\x01/g; /^| *[0-9]* | [a-z_]* | rtl\//p' "$table" | awk -F'|' -v OFS='\t' '{
    for (i = 2; i <= 9; i++) { gsub(/^ *`?|`? *$/, "", $i); gsub(/\x01/, "|", $i) }
    print $2, $3, $4, $6, $7, $8, $9 }'
}

# Lines of the row table that do not parse as a row of eight cells with a
# unit, a location of rtl/<unit>/ and a test named after the unit
unparsed() {
  sed -n '/^## 4 /,/^## 5 /p' "$table" | grep '^|' | grep -v -e '^| Id |' -e '^|----|' |
    sed 's/\\|/\x01/g' | awk -F'|' '
      NF != 10 || $2 !~ /^ [0-9]+ $/ || $3 !~ /^ [a-z_]+ $/ || $5 !~ /^ (control|datapath) $/ { print; next }
      { unit = $3; gsub(/ /, "", unit); loc = $4; gsub(/ /, "", loc); test = $8; gsub(/ /, "", test)
        if (loc !~ "^rtl/" unit "/[A-Za-z_0-9]+\\.sv:[0-9]+$" || test != "test-" unit) print }' |
    tr '\001' '|'
}

# the sources a unit test builds from, under one folder
copy_tree() {
  rm -rf "$1" && mkdir -p "$1/dv" && cp -r rtl lint Makefile "$1/" && cp -r dv/unit "$1/dv/"
}

# One unit test in a copy prints its result, wall and CPU seconds and the
# evidence. Builds run side by side, so each takes one Verilator job and the
# C++ flags of make test.
run_test() {
  local src=$1 unit=$2 log=$1/make.log rc wall user sys
  { time {
    timeout "$limit" make -C "$src" --no-print-directory test-"$unit" BUILD=build UNIT_JOBS=1 \
      > "$log" 2>&1
    echo $? > "$src/rc"
  }; } 2> "$src/time"
  rc=$(cat "$src/rc")
  read -r wall user sys < <(tail -n 1 "$src/time")
  local cost
  cost=$(awk -v w="$wall" -v u="$user" -v s="$sys" 'BEGIN { printf "%.1f\t%.1f", w, u + s }')
  local run=$src/build/test/$unit/run.log
  if [ "$rc" -eq 124 ]; then
    echo "timeout	$cost	wall clock past ${limit}s"
  elif [ ! -x "$src/build/test/$unit/obj/Vtb_mme_$unit" ]; then
    echo "no-build	$cost	$(grep -m1 '%Error' "$src/build/test/$unit/build.log" 2>/dev/null)"
  elif [ "$rc" -eq 0 ]; then
    echo "survived	$cost	$(grep -m1 '^PASS' "$run")"
  else
    echo "killed	$cost	$(grep -m1 -E '^FAIL|%Error|%Fatal|[Ww]atchdog|[Aa]ssertion' "$run" ||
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
  rm -rf "$dir" && mkdir -p "$dir"
  if ! grep -q "	pass	" "$out/base-$unit/result" 2>/dev/null; then
    printf '%s\t%s\tnot-run\t0\t0\ttest-%s fails without a mutant\n' "$id" "$unit" "$unit" > "$dir/result"
    return
  fi
  copy_tree "$dir/src"

  # The old text must sit at the row's line. A row whose line has moved fails
  # and names the lines that now hold the text, so the table is mended by hand.
  at=$(OLD=$old awk -v want="$line" '
    { s = $0; sub(/\/\/.*/, "", s); gsub(/^[ \t]+|[ \t]+$/, "", s) }
    s == ENVIRON["OLD"] { seen = seen " " FNR; if (FNR == want) here = FNR }
    END { print here ? here : "0" seen }' "$file" 2>/dev/null)
  if [ "${at%% *}" = 0 ]; then
    printf '%s\t%s\tmisplaced\t0\t0\told text not at %s, found at line(s):%s\n' "$id" "$unit" \
      "$location" "${at#0}" > "$dir/result"
    return
  fi
  NEW=$new awk -v at="$at" 'FNR == at { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] }
    { print }' "$file" > "$dir/src/$file"
  if [ "$(diff "$file" "$dir/src/$file" | grep -c '^[<>]')" -ne 2 ]; then
    printf '%s\t%s\tno-build\t0\t0\tchange is not one line\n' "$id" "$unit" > "$dir/result"
    return
  fi
  if [[ $result =~ ^equivalent ]]; then
    printf '%s\t%s\t%s\n' "$id" "$unit" "$(run_eqy "$dir" "$file")" > "$dir/result"
  else
    printf '%s\t%s\t%s\n' "$id" "$unit" "$(run_test "$dir/src" "${test#test-}")" > "$dir/result"
  fi
  rm -rf "$dir/src"
}

# A row listed as equivalent is proved so by eqy on the module of its line,
# the original against the mutant, with the module's default parameters.
run_eqy() {
  local dir=$1 file=$2 module wall user sys rc
  module=$(sed -n 's/^module \([A-Za-z_0-9]*\).*/\1/p' "$file" | head -n 1)
  mkdir -p "$dir/eqy"
  cp rtl/common/mme_pkg.sv rtl/common/mme_ctrl_pkg.sv rtl/common/mme_assert.svh "$dir/eqy/"
  cp "$file" "$dir/eqy/gold.sv" && cp "$dir/src/$file" "$dir/eqy/gate.sv"
  for side in gold gate; do
    printf '[%s]\nread_slang -D MME_NO_SVA -I . mme_pkg.sv mme_ctrl_pkg.sv %s.sv --top %s\nprep -top %s\n\n' \
      "$side" "$side" "$module" "$module"
  done > "$dir/eqy/row.eqy"
  printf '[strategy sby]\nuse sby\ndepth 5\nengine smtbmc yices\n' >> "$dir/eqy/row.eqy"
  { time {
    (cd "$dir/eqy" && timeout "$limit" eqy -f row.eqy > eqy.log 2>&1)
    echo $? > "$dir/eqy/rc"
  }; } 2> "$dir/eqy/time"
  rc=$(cat "$dir/eqy/rc")
  read -r wall user sys < <(tail -n 1 "$dir/eqy/time")
  local cost
  cost=$(awk -v w="$wall" -v u="$user" -v s="$sys" 'BEGIN { printf "%.1f\t%.1f", w, u + s }')
  if [ "$rc" -eq 0 ] && grep -q 'DONE (PASS' "$dir/eqy/row/eqy.log" "$dir/eqy/eqy.log" 2>/dev/null; then
    echo "equivalent	$cost	eqy proves $module equivalent"
  elif [ "$rc" -eq 124 ]; then
    echo "timeout	$cost	eqy past ${limit}s"
  else
    echo "survived	$cost	eqy does not prove $module equivalent (exit $rc)"
  fi
}

# Unmutated test of one unit. A pass of make test in this build folder that
# is newer than every source is taken as it is.
run_base() {
  local dir=$out/base-$1 status=$BUILD/status/test-$1.pass
  mkdir -p "$dir"
  if [ -f "$status" ] && [ -z "$(find rtl "dv/unit/$1" Makefile -newer "$status" -print -quit)" ]; then
    printf 'base\t%s\tpass\t0\t0\tfrom make test\n' "$1" > "$dir/result"
    return
  fi
  copy_tree "$dir/src"
  printf 'base\t%s\t%s\n' "$1" "$(run_test "$dir/src" "$1" | sed 's/^survived/pass/; s/^killed/fail/')" \
    > "$dir/result"
  rm -rf "$dir/src"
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

start=$SECONDS
echo "$units" | xargs -P "$jobs" -I{} "$0" --base {}
echo "$ids" | xargs -P "$jobs" -I{} "$0" --row {}
elapsed=$((SECONDS - start))

# ============================================================================
# Results
# ============================================================================

{
  for unit in $units; do
    cat "$out/base-$unit/result" 2>/dev/null || printf 'base\t%s\tmissing\t0\t0\n' "$unit"
  done
  for id in $ids; do cat "$out/$id/result" 2>/dev/null || printf '%s\t?\tmissing\t0\t0\n' "$id"; done
} | awk -F'\t' '{ printf "%-5s %-9s %-9s %7s %7s  %s\n", $1, $2, $3, $4, $5, $6 }' > "$out/results.txt"
echo "id    unit      result       wall     cpu  evidence"
cat "$out/results.txt"

# A row passes when it is killed, proved equivalent while the table lists it
# so, or survives while the table waives it. Every other result fails the
# run, and so does a failing base test, a table line that is not a row, or a
# table with more waivers than allowed.
status=0
while read -r id unit result _; do
  expected=$(rows | awk -F'\t' -v id="$id" '$1 == id { print $7 }')
  if [ "$id" = base ]; then
    [ "$result" = pass ] || { echo "FAIL mutants: test-$unit fails without a mutant"; status=1; }
  elif [ "$result" = killed ] || { [ "$result" = equivalent ] && [[ $expected =~ ^equivalent ]]; } ||
       { [ "$result" = survived ] && [[ $expected =~ ^waived ]]; }; then
    :
  else
    echo "FAIL mutants: row $id $result, table says $expected"; status=1
  fi
done < "$out/results.txt"
bad=$(unparsed)
if [ -n "$bad" ]; then
  echo "FAIL mutants: table lines that are not rows:"; echo "$bad"; status=1
fi
waived=$(rows | awk -F'\t' '$7 ~ /^waived/' | wc -l)
if [ "$waived" -gt "$max_waived" ]; then
  echo "FAIL mutants: $waived rows waived, at most $max_waived allowed"; status=1
fi

# CPU seconds and the wall time they take on 2 and 8 cores, longest first
awk '{ print $5 }' "$out/results.txt" | sort -rn | awk '
  { cpu += $1; m = 1; for (k = 2; k <= 8; k++) if (c8[k] < c8[m]) m = k; c8[m] += $1
    n = (c2[1] <= c2[2]) ? 1 : 2; c2[n] += $1 }
  END { w2 = (c2[1] > c2[2]) ? c2[1] : c2[2]; w8 = 0; for (k = 1; k <= 8; k++) if (c8[k] > w8) w8 = c8[k]
        printf "mutants: %.0f s CPU, packed on 2 cores %.0f s, on 8 cores %.0f s\n", cpu, w2, w8 }'
echo "mutants: $elapsed s wall with $jobs jobs"
killed=$(awk '$1 != "base" && $3 == "killed"' "$out/results.txt" | wc -l)
echo "mutants: $killed of $(echo $ids | wc -w) killed"
[ $status -eq 0 ] && echo "PASS mutants" || echo "FAIL mutants"
exit $status
