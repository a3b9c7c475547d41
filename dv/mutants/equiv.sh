#!/usr/bin/env bash
# proof settings: both copies start with every flop and RAM word at zero, the
# reset input is free so that a reset can come in any cycle, and every
# partition is proved by abc pdr, which is unbounded and so has no induction
# depth, or a row's own miter by k-induction, also unbounded; a failed,
# undecided or timed-out proof exits 1
set -euo pipefail

build=build/mutants
timeout=900
table=dv/mutants/table.tsv
id=
while [ $# -gt 0 ]; do
  case $1 in
    --build) build=$2; shift 2 ;;
    --timeout) timeout=$2; shift 2 ;;
    --table) table=$2; shift 2 ;;
    -*) echo "unknown option $1" >&2; exit 2 ;;
    *) id=$1; shift ;;
  esac
done
[ -n "$id" ] || { echo "usage: $0 [--build dir] [--timeout seconds] id" >&2; exit 2; }
command -v eqy > /dev/null || { echo "eqy not found"; exit 1; }

IFS=$'\t' read -r _ _ file line old new _ _ < <(awk -F'\t' -v id="$id" '!/^#/ && $1 == id' "$table")
[ -n "${file:-}" ] || { echo "no row $id in $table"; exit 1; }
module=$(basename "$file" .v)
work=$(realpath -m "$build/$id.equiv")
rm -rf "$work"
mkdir -p "$work"
cp -r rtl "$work/rtl"

if ! python3 - "$work/$file" "$line" "$old" "$new" <<'EOF'; then
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split('\n')
if number > len(lines) or lines[number - 1].strip() != old:
    sys.exit(1)
indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
lines[number - 1] = indent + new
open(path, 'w').write('\n'.join(lines))
EOF
  echo "line gone: $file:$line"
  exit 1
fi

# A row with a yosys script of its own under dv/mutants/equiv/ is proved by
# the equivalence passes of yosys: the unchanged and the mutated module are
# matched signal by signal by name, and every match is proved at once or by
# induction over all the others, which suits a change that keeps every
# register's value, such as a different form of the same comparison.
if [ -f "dv/mutants/equiv/$id.ys" ]; then
  proof=$work/proof
  mkdir -p "$proof"
  cp rtl/*.v rtl/*.vh "dv/mutants/equiv/$id.ys" "$proof/"
  sed "s/^module $module\b/module ${module}_gate/" "$work/$file" > "$proof/gate.v"
  status=0
  (cd "$proof" && timeout "$timeout" yosys -q -s "$id.ys" > yosys.log 2>&1) || status=$?
  if [ "$status" -eq 0 ]; then
    echo "proved equivalent: $id ($module, the equivalence passes of yosys, every signal matched by name)"
    exit 0
  fi
  tail -3 "$proof/yosys.log"
  echo "not proved: $id (yosys status $status)"
  exit 1
fi

# A row with a miter of its own under dv/mutants/equiv/ carries invariants
# that a partitioned proof cannot find, such as an arithmetic relation
# between two registers. The miter compares the unchanged module with the
# mutated one, renamed, and is proved by k-induction from the all-zero state
# with the reset free.
if [ -f "dv/mutants/equiv/$id.sby" ]; then
  command -v sby > /dev/null || { echo "sby not found"; exit 1; }
  proof=$work/proof
  mkdir -p "$proof"
  cp rtl/*.v rtl/*.vh "dv/mutants/equiv/$id.sby" "dv/mutants/equiv/${id}_miter.sv" "$proof/"
  sed "s/^module $module\b/module ${module}_gate/" "$work/$file" > "$proof/gate.v"
  status=0
  (cd "$proof" && timeout "$timeout" sby -f "$id.sby" > sby.log 2>&1) || status=$?
  grep -E 'summary|DONE' "$proof/sby.log" || true
  if [ "$status" -eq 0 ] && grep -q 'DONE (PASS' "$proof/sby.log"; then
    echo "proved equivalent: $id ($module, its own miter, k-induction from the all-zero state with the reset free)"
    exit 0
  fi
  echo "not proved: $id (sby status $status)"
  exit 1
fi

# design files of each side; a wrapper under dv/mutants/equiv/ applies the
# rule that the rest of the design keeps at the module's inputs
top=$module
wrapper=dv/mutants/equiv/${module}_env.v
gold_files="$(realpath rtl)/*.v"
gate_files="$work/rtl/*.v"
if [ -f "$wrapper" ]; then
  top=${module}_env
  gold_files="$gold_files $(realpath "$wrapper")"
  gate_files="$gate_files $(realpath "$wrapper")"
fi

# The first attempt also matches every register wider than four bits, so
# that the narrow control state is proved inside small partitions. A mutant
# whose change reaches a wide register fails there, and the second attempt
# then matches only the ports, so that each output is one partition holding
# both whole designs.
ports=$(yosys -p "read_verilog -sv -I$(realpath rtl) $gold_files; prep -top $top -flatten; select -list i:* o:*" |
  awk -F/ -v top="$top" '$1 == top { print $2 }')
wide=$(yosys -p "read_verilog -sv -I$(realpath rtl) $gold_files; prep -top $top -flatten;
  select -list t:*dff* r:WIDTH>4 %i %co:+[Q] w:* %i" | awk -F/ -v top="$top" '$1 == top { print $2 }')
[ -n "$ports" ] || { echo "no ports found for $top"; exit 1; }

write_config() {
  local name=$1
  shift
  echo "[gold]"
  echo "read_verilog -sv -I$(realpath rtl) $gold_files"
  echo "prep -top $top -flatten"
  echo "memory_map"
  echo "setundef -zero -init"
  echo
  echo "[gate]"
  echo "read_verilog -sv -I$work/rtl $gate_files"
  echo "prep -top $top -flatten"
  echo "memory_map"
  echo "setundef -zero -init"
  echo
  echo "[match *]"
  for net in "$@"; do
    echo "gold-match $net"
  done
  echo "gold-nomatch *"
  echo
  echo "[strategy pdr]"
  echo "use sby"
  echo "xprop off"
  echo "engine abc pdr"
  echo "timeout $timeout"
}

cd "$work"
started=$SECONDS
for attempt in registers ports; do
  if [ "$attempt" = registers ]; then
    write_config "$attempt" $ports $wide > "$attempt.eqy"
  else
    write_config "$attempt" $ports > "$attempt.eqy"
  fi
  left=$((timeout - (SECONDS - started)))
  [ "$left" -gt 0 ] || break
  status=0
  timeout "$left" eqy -f "$attempt.eqy" -j 2 > "$attempt.log" 2>&1 || status=$?
  grep -E 'Proved|Could not prove|ERROR|Successfully proved|Failed to prove' "$attempt.log" || true
  if [ "$status" -eq 0 ] && grep -q 'Successfully proved designs equivalent' "$attempt.log"; then
    echo "proved equivalent: $id ($module, $attempt matched, abc pdr from the all-zero state with the reset free)"
    exit 0
  fi
  echo "attempt with $attempt matched: not proved (eqy status $status)"
done
echo "not proved: $id"
exit 1
