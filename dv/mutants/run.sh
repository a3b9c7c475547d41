#!/usr/bin/env bash
set -euo pipefail

build=build/mutants
jobs=1
timeout=300
equiv_timeout=900
table=dv/mutants/table.tsv
units=dv/mutants/units.list
one=
ids=()
while [ $# -gt 0 ]; do
  case $1 in
    --build) build=$2; shift 2 ;;
    --jobs) jobs=$2; shift 2 ;;
    --timeout) timeout=$2; shift 2 ;;
    --equiv-timeout) equiv_timeout=$2; shift 2 ;;
    --table) table=$2; shift 2 ;;
    --units) units=$2; shift 2 ;;
    --one) one=$2; shift 2 ;;
    -*) echo "unknown option $1" >&2; exit 2 ;;
    *) ids+=("$1"); shift ;;
  esac
done

rows() {
  awk '!/^#/ && header++' "$table"
}

run_test() {
  python3 dv/run_tests.py --root "$1" --only "$2" --known-issues - --build "$3" \
    --jobs 1 --timeout "$timeout"
}

# one row on its own copy of rtl/
if [ -n "$one" ]; then
  IFS=$'\t' read -r id unit file line old new class test < <(rows | awk -F'\t' -v id="$one" '$1 == id')
  copy=$build/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl "$copy/rtl"
  for entry in *; do
    [ "$entry" = rtl ] || [ "$entry" = build ] || ln -s "$PWD/$entry" "$copy/$entry"
  done

  if ! python3 - "$copy/$file" "$line" "$old" "$new" <<'EOF'; then
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split('\n')
if number > len(lines) or lines[number - 1].strip() != old:
    sys.exit(1)
indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
lines[number - 1] = indent + new
open(path, 'w').write('\n'.join(lines))
EOF
    echo "line gone   $id $unit $file:$line" > "$copy/result"
    exit 0
  fi

  run_test "$copy" "$test" "$copy/run" > "$copy/test.log" 2>&1 || true
  if grep -q '^FAIL ' "$copy/test.log"; then
    verdict=killed
  elif grep -q '^TIMEOUT ' "$copy/test.log"; then
    verdict="no kill (time-out)"
  elif grep -q '^ERROR ' "$copy/test.log"; then
    verdict="no kill (build error or crash)"
  elif grep -q '^PASS ' "$copy/test.log"; then
    verdict=survived
    # a survivor that is not waived gets its equivalence proof, and counts as
    # equivalent only if the proof passes; a waived row keeps its written reason
    if ! awk -F'\t' '!/^#/ { print $1 }' dv/mutants/waivers.tsv | grep -qx "$id" &&
      bash dv/mutants/equiv.sh --build "$build" --table "$table" --timeout "$equiv_timeout" "$id" \
        > "$copy/equiv.log" 2>&1; then
      verdict="proved equivalent"
    fi
  else
    verdict="no kill (no result)"
  fi
  echo "$verdict $id $unit $file:$line $class $test" > "$copy/result"
  exit 0
fi

# rows to run
[ -f "$table" ] && [ -f "$units" ] || { echo "missing $table or $units"; exit 1; }
if [ ${#ids[@]} -eq 0 ]; then
  listed=$(grep -v '^#' "$units" | tr -s ' \t' '\n' | grep . || true)
  for unit in $listed; do
    count=$(rows | awk -F'\t' -v unit="$unit" '$2 == unit { n++ } END { print n + 0 }')
    [ "$count" -gt 0 ] || { echo "no rows for unit $unit in $table"; exit 1; }
  done
  ids=($(rows | awk -F'\t' -v units=" $(echo $listed) " 'index(units, " " $2 " ") { print $1 }'))
fi
if [ ${#ids[@]} -eq 0 ]; then
  echo "no mutant rows selected: $units lists no unit"
  echo "0 passed, 0 failed"
  exit 0
fi

# the unchanged design must pass each test first
mkdir -p "$build"
for test in $(rows | awk -F'\t' -v ids=" ${ids[*]} " 'index(ids, " " $1 " ") { print $8 }' | sort -u); do
  if ! run_test . "$test" "$build/baseline" > "$build/baseline.$test.log" 2>&1; then
    cat "$build/baseline.$test.log"
    echo "$test fails on the unchanged design"
    exit 1
  fi
done

printf '%s\n' "${ids[@]}" | xargs -P "$jobs" -I{} bash "$0" --one {} --build "$build" \
  --timeout "$timeout" --equiv-timeout "$equiv_timeout" --table "$table"

# a survivor may be waived, at most two in all, each with its reason
waivers=dv/mutants/waivers.tsv
waived_ids=$(awk -F'\t' '!/^#/ && NF >= 2 && $2 != "" { print $1 }' "$waivers" 2>/dev/null || true)
if [ "$(echo "$waived_ids" | grep -c .)" -gt 2 ]; then
  echo "$waivers: more than two waivers"
  exit 1
fi

killed=0
missed=0
for id in "${ids[@]}"; do
  result=$(cat "$build/$id/result" 2>/dev/null || echo "no kill (no result) $id")
  case $result in
    killed* | proved*) killed=$((killed + 1)) ;;
    survived*)
      if echo "$waived_ids" | grep -qx "$id"; then
        result="waived $result: $(awk -F'\t' -v id="$id" '$1 == id { print $2 }' "$waivers")"
        killed=$((killed + 1))
      else
        missed=$((missed + 1))
      fi
      ;;
    *) missed=$((missed + 1)) ;;
  esac
  echo "$result"
done
echo "$killed passed, $missed failed"
[ "$missed" -eq 0 ]
