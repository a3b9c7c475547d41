#!/usr/bin/env bash
# Equivalence of a gate netlist with the RTL: gatesyn writes the reference,
# eqcheck proves the netlist against it. The Makefile passes its settings as
# EQUIV_* variables. eqcheck refuses inputs in its working folder and paths
# through symbolic links, so the inputs are copied one folder below a real one.
set -euo pipefail

for name in EQUIV_DIR EQUIV_TOP EQUIV_FILE_LIST EQUIV_NETLIST EQUIV_STAGES EQUIV_LIBS EQUIV_CLOCK; do
  if [ -z "${!name:-}" ]; then
    echo "equiv.sh: $name is not set" >&2
    exit 1
  fi
done
for file in "$EQUIV_FILE_LIST" "$EQUIV_NETLIST"; do
  [ -f "$file" ] || { echo "equiv.sh: no $file" >&2; exit 1; }
done
[ -d "$EQUIV_STAGES" ] || { echo "equiv.sh: no stage folder $EQUIV_STAGES" >&2; exit 1; }

root=$(pwd -P)
rm -rf "$EQUIV_DIR"
mkdir -p "$EQUIV_DIR/in"
work=$(cd "$EQUIV_DIR" && pwd -P)

# reference, with the macros as library cells
options=(--top "$EQUIV_TOP" --findings "$work/in/findings.txt" -o "$work/in/ref.v")
for param in ${EQUIV_PARAMS:-}; do
  options+=(-G "$param")
done
for define in ${EQUIV_DEFINES:-}; do
  options+=(-D "$define")
done
for lib in ${EQUIV_MACRO_LIBS:-}; do
  options+=(--lib "$lib")
done
gatesyn ref "${options[@]}" -f "$EQUIV_FILE_LIST" > "$work/ref.log" 2>&1 || {
  tail -20 "$work/ref.log"
  exit 1
}

# netlist and the stage files of its synthesis
cp "$EQUIV_NETLIST" "$work/in/netlist.v"
cp -r "$EQUIV_STAGES" "$work/in/stages"

libraries=()
for lib in $EQUIV_LIBS ${EQUIV_MACRO_LIBS:-}; do
  libraries+=("'$(cd "$root" && realpath "$lib")'")
done
library_list=$(IFS=,; echo "${libraries[*]}")

cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/netlist.v', 'in/ref.v.boxes']
verilog_design1_top: '$EQUIV_TOP'
verilog_design2_top: '$EQUIV_TOP'
liberty_files: [$library_list]
mode: replace
coarse_cells: true
clock: ['$EQUIV_CLOCK']
hints: ['in/stages']
report_json: 'report.json'
log_file: 'eqcheck.log'
threads: ${EQUIV_THREADS:-4}
budget_wall_s: ${EQUIV_WALL:-3600}
JOB

# only exit 0 is a proof
set +e
(cd "$work" && eqcheck --config job.yaml) > "$work/run.log" 2>&1
status=$?
set -e
tail -5 "$work/run.log"
if [ "$status" -ne 0 ]; then
  echo "equiv.sh: no proof of $EQUIV_NETLIST (exit $status, $work/run.log)"
  exit 1
fi
echo "equiv.sh: $EQUIV_NETLIST is equivalent to the RTL"
